rtl/ecc/mdn_ecc_pkg.sv
rtl/ecc/mdn_ecc_enc.sv
rtl/ecc/mdn_ecc_dec.sv
rtl/ecc/mdn_ecc_enc_chk.sv
rtl/ecc/mdn_ecc_dec_chk.sv
