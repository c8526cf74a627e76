# The codec proof is split into lemmas, each proved by k-induction and so unbounded.
# encN: every codeword N leaving the encoder has both syndromes zero (depth 3).
# stage1_cwN: for any line whose codewords have zero syndromes, any error value at any one
# device in any subset of codewords, and any failed-device mark, decoder stage 1 of codeword N
# holds the error's syndromes and its device, or none when a mark names another device
# (depth 4).
# stage2: with stage 1 as above, the decoder returns the written data as ECC_CORRECTED with the
# device and first codeword, ECC_CLEAN for no error, and ECC_UNCORR when a mark names another
# device (depth 3).
[tasks]
enc0 encoder
enc1 encoder
enc2 encoder
enc3 encoder
enc4 encoder
enc5 encoder
enc6 encoder
enc7 encoder
stage1_cw0 decoder
stage1_cw1 decoder
stage1_cw2 decoder
stage1_cw3 decoder
stage1_cw4 decoder
stage1_cw5 decoder
stage1_cw6 decoder
stage1_cw7 decoder
stage2 decoder

[options]
encoder: mode prove
encoder: depth 3
decoder: mode prove
decoder: depth 4
stage2: depth 3

[engines]
smtbmc bitwuzla

[script]
enc0: read_slang -G CODEWORD=0 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc1: read_slang -G CODEWORD=1 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc2: read_slang -G CODEWORD=2 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc3: read_slang -G CODEWORD=3 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc4: read_slang -G CODEWORD=4 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc5: read_slang -G CODEWORD=5 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc6: read_slang -G CODEWORD=6 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
enc7: read_slang -G CODEWORD=7 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_enc.sv mdn_ecc_enc_formal.sv --top mdn_ecc_enc_formal
stage1_cw0: read_slang -G PART=1 -G CODEWORD=0 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw1: read_slang -G PART=1 -G CODEWORD=1 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw2: read_slang -G PART=1 -G CODEWORD=2 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw3: read_slang -G PART=1 -G CODEWORD=3 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw4: read_slang -G PART=1 -G CODEWORD=4 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw5: read_slang -G PART=1 -G CODEWORD=5 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw6: read_slang -G PART=1 -G CODEWORD=6 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage1_cw7: read_slang -G PART=1 -G CODEWORD=7 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
stage2: read_slang -G PART=2 mdn_pkg.sv mdn_ecc_pkg.sv mdn_ecc_dec.sv mdn_ecc_dec_formal.sv --top mdn_ecc_dec_formal
encoder: prep -top mdn_ecc_enc_formal
decoder: prep -top mdn_ecc_dec_formal

[files]
../../../rtl/pkg/mdn_pkg.sv
../../../rtl/ecc/mdn_ecc_pkg.sv
../../../rtl/ecc/mdn_ecc_enc.sv
../../../rtl/ecc/mdn_ecc_dec.sv
mdn_ecc_enc_formal.sv
mdn_ecc_dec_formal.sv

