[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 2
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DKYL_PROVE_COMPLETION kyl_pkg.sv kyl_job_pkg.sv kyl_ram_pkg.sv kyl_fifo.sv kyl_rx_slice.sv kyl_rr_arb.sv kyl_ram_2p_free.sv kyl_job_state.sv kyl_job_step.sv kyl_job_source.sv kyl_job_outq.sv kyl_job_commit.sv kyl_job_table.sv kyl_cpl.sv kyl_fifo_jobs.sv kyl_job_env.sv kyl_job_table_formal.sv --top kyl_job_table_formal
prep -top kyl_job_table_formal

[files]
kyl_pkg.sv ../../build/formal/kyl_pkg.sv
../../rtl/kyl_job_pkg.sv
../../rtl/kyl_ram_pkg.sv
../../rtl/kyl_fifo.sv
../../rtl/kyl_rx_slice.sv
../../rtl/kyl_rr_arb.sv
kyl_ram_2p_free.sv
../../rtl/kyl_job_state.sv
../../rtl/kyl_job_step.sv
../../rtl/kyl_job_source.sv
../../rtl/kyl_job_outq.sv
../../rtl/kyl_job_commit.sv
../../rtl/kyl_job_table.sv
../../rtl/kyl_cpl.sv
kyl_fifo_jobs.sv
kyl_job_env.sv
kyl_job_table_formal.sv
