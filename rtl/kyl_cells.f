rtl/kyl_ram_pkg.sv
rtl/kyl_fifo.sv
rtl/kyl_skid.sv
rtl/kyl_rx_slice.sv
rtl/kyl_rr_arb.sv
rtl/kyl_ram_1p.sv
rtl/kyl_ram_2p.sv
