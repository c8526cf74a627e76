module mdn_ecc_enc_formal
  import mdn_pkg::*;
  import mdn_ecc_pkg::*;
#(
    parameter int unsigned CODEWORD = 0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wbuf_enc_valid,
    input logic [LINE_BITS-1:0] wbuf_enc_data
);

  logic          enc_phy_valid;
  mdn_ecc_line_t enc_phy_cw;
  logic          started_q = 1'b0;

  mdn_ecc_enc u_enc (
      .clk            (clk),
      .rst_n          (rst_n),
      .wbuf_enc_valid (wbuf_enc_valid),
      .wbuf_enc_data  (wbuf_enc_data),
      .wbuf_enc_poison(1'b0),
      .enc_phy_valid  (enc_phy_valid),
      .enc_phy_cw     (enc_phy_cw)
  );

  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // one codeword per task keeps each parity chain small enough for the solver
  always_comb begin
    if (started_q && rst_n) begin
      assert (!enc_phy_valid || (ecc_syndrome(enc_phy_cw[CODEWORD], ROOT1_COEF) == '0 &&
                                 ecc_syndrome(enc_phy_cw[CODEWORD], ROOT2_COEF) == '0));
    end
  end

endmodule
