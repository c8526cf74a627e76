`ifndef SYNTHESIS
module mdn_ecc_enc_chk
  import mdn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wbuf_enc_valid,
    input logic                 enc_phy_valid,
    input logic [LINE_CW_W-1:0] enc_phy_cw
);

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  a_enc_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> enc_phy_valid == $past(
      wbuf_enc_valid
  ));

  a_enc_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_phy_valid |-> !$isunknown(enc_phy_cw));

endmodule

bind mdn_ecc_enc mdn_ecc_enc_chk u_enc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .wbuf_enc_valid(wbuf_enc_valid),
    .enc_phy_valid (enc_phy_valid),
    .enc_phy_cw    (enc_phy_cw)
);
`endif
