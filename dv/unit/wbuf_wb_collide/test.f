-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/subch/wbuf.f
rtl/subch/mdn_wbuf_chk.sv
+incdir+dv/unit/wbuf_common
dv/unit/wbuf_common/mdn_wbuf_tb.sv
