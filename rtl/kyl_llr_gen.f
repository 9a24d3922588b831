rtl/kyl_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_ram_2p.sv
rtl/kyl_fifo.sv
rtl/kyl_rx_slice.sv
rtl/kyl_llr_gen_queue.sv
rtl/kyl_llr_gen_lanes.sv
rtl/kyl_llr_gen.sv
