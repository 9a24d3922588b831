+define+KYL_RAM_TILED
-f rtl/kyl_cells.f
-f dv/macros/macros.f
rtl/kyl_pkg.sv
rtl/kyl_cfg_mgr.sv
dv/tests/cells/kyl_cells_tb.sv
