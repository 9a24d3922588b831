[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_soft_pkg.sv kyl_soft_issue.sv kyl_soft_pass_formal.sv --top kyl_soft_pass_formal
prep -top kyl_soft_pass_formal

[files]
kyl_pkg.sv ../../build/formal/kyl_pkg_soft.sv
kyl_soft_pkg.sv ../../build/formal/kyl_soft_pkg.sv
../../rtl/kyl_soft_issue.sv
kyl_soft_pass_formal.sv
