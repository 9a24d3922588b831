rtl/kyl_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_fifo.sv
rtl/kyl_rx_slice.sv
rtl/kyl_ram_2p.sv
rtl/kyl_hard_pkg.sv
rtl/kyl_hard_rotate.sv
rtl/kyl_hard_syndrome.sv
rtl/kyl_hard_engine.sv
rtl/kyl_hard_cache.sv
rtl/kyl_hard_cwbuf.sv
rtl/kyl_hard_core.sv
