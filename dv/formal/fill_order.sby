[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 2
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_rr_arb.sv kyl_ram_1p_free.sv kyl_profile_store.sv kyl_fill_order_formal.sv --top kyl_fill_order_formal
prep -top kyl_fill_order_formal

[files]
../../rtl/kyl_pkg.sv
../../rtl/kyl_rr_arb.sv
kyl_ram_1p_free.sv
../../rtl/kyl_profile_store.sv
kyl_fill_order_formal.sv
