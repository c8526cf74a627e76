-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/regs/regs_chk.f
dv/unit/regs_common/mdn_regs_tb_map_pkg.sv
dv/unit/regs_common/mdn_apb_if.sv
dv/unit/regs_common/mdn_regs_tb_harness.sv
dv/unit/regs_map/tb.sv
