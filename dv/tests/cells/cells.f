+define+KYL_RAM_TILED
-f rtl/kyl_cells.f
-f dv/macros/macros.f
dv/tests/cells/kyl_cells_tb.sv
