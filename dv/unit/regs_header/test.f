-f rtl/pkg/pkg.f
-f rtl/regs/regs.f
dv/unit/regs_header/mdn_regs_header_dpi.c
dv/unit/regs_header/tb.sv
