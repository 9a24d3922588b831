rtl/kyl_pkg.sv
rtl/kyl_fifo.sv
rtl/kyl_llr_gen_queue.sv
rtl/kyl_llr_gen_lanes.sv
rtl/kyl_llr_gen.sv
