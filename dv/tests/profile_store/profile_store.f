rtl/kyl_pkg.sv
rtl/kyl_ram_pkg.sv
rtl/kyl_rr_arb.sv
rtl/kyl_ram_1p.sv
rtl/kyl_profile_store.sv
