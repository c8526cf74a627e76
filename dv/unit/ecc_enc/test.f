-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/ecc/ecc.f
dv/unit/ecc_dec_single/mdn_ecc_tb_pkg.sv
dv/unit/ecc_enc/mdn_ecc_enc_tb.sv
