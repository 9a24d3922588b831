rtl/kyl_pkg.sv
rtl/kyl_rr_arb.sv
rtl/kyl_sched_tree.sv
rtl/kyl_sched_elect.sv
rtl/kyl_sched_credit.sv
rtl/kyl_sched_ctrl.sv
rtl/kyl_sched_soft.sv
rtl/kyl_sched.sv
