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
read_slang -DKYL_PROVE_VALUES -DKYL_PROVE_DECISIONS kyl_pkg.sv kyl_ram_pkg.sv kyl_ram_2p.sv kyl_track_update.sv kyl_track.sv kyl_track_formal.sv --top kyl_track_formal
prep -top kyl_track_formal

[files]
kyl_pkg.sv ../../build/formal/kyl_pkg_track.sv
../../rtl/kyl_ram_pkg.sv
../../rtl/kyl_ram_2p.sv
../../rtl/kyl_track_update.sv
../../rtl/kyl_track.sv
kyl_track_formal.sv
