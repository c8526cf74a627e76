-f rtl/common/common.f
-f rtl/host/host.f
-f rtl/subch/wbuf.f
-f rtl/subch/sched.f
-f rtl/subch/timing.f
-f rtl/subch/phy.f
-f rtl/ecc/ecc.f
-f rtl/regs/regs.f
rtl/subch/mdn_subch.sv
rtl/top/mdn_top.sv
-f rtl/regs/regs_chk.f
rtl/subch/mdn_wbuf_chk.sv
rtl/subch/mdn_timing_chk.sv
