-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common_sync/tb.sv
