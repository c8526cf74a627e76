module mdn_ecc_enc
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  logic                      wbuf_enc_valid,
  input  logic [LINE_BITS-1:0]      wbuf_enc_data,
  input  logic                      wbuf_enc_poison,

  output logic                      enc_phy_valid,
  output logic [LINE_CW_W-1:0]      enc_phy_cw
);

endmodule
