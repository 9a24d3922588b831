SUITE_TOPLEVEL := kyl_cells_tb
SUITE_FILELIST := dv/tests/cells/cells.f
SUITE_MODULES := test_fifo test_skid test_rx_slice test_arb test_ram test_drains
