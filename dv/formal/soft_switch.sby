[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 4
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang kyl_pkg.sv kyl_rr_arb.sv kyl_sched_tree.sv kyl_sched_elect.sv kyl_sched_credit.sv kyl_sched_ctrl.sv kyl_sched_soft.sv kyl_sched_switch_formal.sv --top kyl_sched_switch_formal
prep -top kyl_sched_switch_formal

[files]
../../rtl/kyl_pkg.sv
../../rtl/kyl_rr_arb.sv
../../rtl/kyl_sched_tree.sv
../../rtl/kyl_sched_elect.sv
../../rtl/kyl_sched_credit.sv
../../rtl/kyl_sched_ctrl.sv
../../rtl/kyl_sched_soft.sv
kyl_sched_switch_formal.sv
