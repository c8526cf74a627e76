rtl/subch/mdn_wbuf_pkg.sv
rtl/subch/mdn_wbuf_fwd.sv
rtl/subch/mdn_wbuf.sv
