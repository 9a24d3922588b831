[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 2
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_soft_pkg.sv kyl_track_ram_free.sv kyl_soft_cache.sv kyl_soft_lines_formal.sv --top kyl_soft_lines_formal
prep -top kyl_soft_lines_formal

[files]
../../rtl/kyl_pkg.sv
../../rtl/kyl_soft_pkg.sv
kyl_track_ram_free.sv
../../rtl/kyl_soft_cache.sv
kyl_soft_lines_formal.sv
