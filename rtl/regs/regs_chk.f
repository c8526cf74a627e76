rtl/regs/mdn_regs_chk.sv
rtl/regs/mdn_regs_errlog_chk.sv
rtl/regs/mdn_init_seq_chk.sv
