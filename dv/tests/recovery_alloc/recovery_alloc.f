rtl/kyl_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_ram_2p.sv
rtl/kyl_fifo.sv
rtl/kyl_recovery_alloc.sv
