-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/subch/timing.f
rtl/subch/mdn_timing_chk.sv
dv/common/mdn_cmd_checker.sv
dv/unit/timing_directed/tb.sv
