[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 3
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_sched_credit.sv kyl_credit_progress_formal.sv --top kyl_credit_progress_formal
prep -top kyl_credit_progress_formal

[files]
../../rtl/kyl_pkg.sv
../../rtl/kyl_sched_credit.sv
kyl_credit_progress_formal.sv
