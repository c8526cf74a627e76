rtl/regs/mdn_reg_pkg.sv
rtl/regs/mdn_regs_apb.sv
rtl/regs/mdn_regs_evt.sv
rtl/regs/mdn_regs_errlog.sv
rtl/regs/mdn_regs_dev.sv
rtl/regs/mdn_regs_cfg.sv
rtl/regs/mdn_regs.sv
rtl/regs/mdn_init_seq.sv
