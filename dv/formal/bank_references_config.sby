[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 3
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_cfg_mgr.sv kyl_cfg_refs_formal.sv --top kyl_cfg_refs_formal
prep -top kyl_cfg_refs_formal

[files]
kyl_pkg.sv ../../build/formal/kyl_pkg.sv
../../rtl/kyl_cfg_mgr.sv
kyl_cfg_refs_formal.sv
