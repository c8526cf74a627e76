-f rtl/pkg/pkg.f
-f rtl/common/common.f
dv/unit/common_ram/tb.sv
