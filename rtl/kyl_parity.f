rtl/kyl_pkg.sv
rtl/kyl_par_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_ram_2p.sv
rtl/kyl_fifo.sv
rtl/kyl_rx_slice.sv
rtl/kyl_parity_verdict.sv
rtl/kyl_parity.sv
