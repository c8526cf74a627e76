-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/regs/regs_chk.f
dv/unit/init_seq/tb.sv
