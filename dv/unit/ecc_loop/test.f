-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/ecc/ecc.f
dv/formal/codec/mdn_ecc_loop.sv
dv/formal/codec/mdn_ecc_loop_chk.sv
dv/unit/ecc_loop/mdn_ecc_loop_tb.sv
