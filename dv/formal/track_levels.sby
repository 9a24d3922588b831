[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 10
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -DKYL_PROVE_LEVELS kyl_pkg.sv kyl_track_ram_free.sv kyl_track_update.sv kyl_track.sv kyl_track_formal.sv --top kyl_track_formal
prep -top kyl_track_formal

[files]
../../rtl/kyl_pkg.sv
kyl_track_ram_free.sv
../../rtl/kyl_track_update.sv
../../rtl/kyl_track.sv
kyl_track_formal.sv
