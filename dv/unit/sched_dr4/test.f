-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/subch/sched.f
+incdir+dv/unit/sched_common
dv/unit/sched_common/mdn_sched_tb_dram.sv
dv/unit/sched_common/tb.sv
