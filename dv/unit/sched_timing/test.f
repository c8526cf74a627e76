+define+MDN_TB_REAL_TIMING
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/subch/sched.f
-f rtl/subch/timing.f
rtl/subch/mdn_timing_chk.sv
+incdir+dv/unit/sched_common
dv/unit/sched_common/mdn_sched_tb_dram.sv
dv/unit/sched_common/tb.sv
