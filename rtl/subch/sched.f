rtl/subch/mdn_sched_pkg.sv
rtl/subch/mdn_cmdq.sv
rtl/subch/mdn_sched_mode.sv
rtl/subch/mdn_sched_pick.sv
rtl/subch/mdn_sched_grant.sv
rtl/subch/mdn_sched.sv
rtl/subch/mdn_cmdq_chk.sv
rtl/subch/mdn_sched_chk.sv
