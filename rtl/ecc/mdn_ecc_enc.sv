module mdn_ecc_enc
  import mdn_pkg::*;
  import mdn_ecc_pkg::*;
(
    input logic clk,
    // the bound checker samples rst_n in its disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                 wbuf_enc_valid,
    input logic [LINE_BITS-1:0] wbuf_enc_data,
    input logic                 wbuf_enc_poison,

    output logic                 enc_phy_valid,
    output logic [LINE_CW_W-1:0] enc_phy_cw
);

  logic          [LINE_BITS-1:0]                              wbuf_enc_data_iso;
  logic                                                       wbuf_enc_poison_iso;
  logic          [   NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] enc_message;
  mdn_ecc_line_t                                              enc_line_d;
  logic                                                       enc_phy_valid_q;
  mdn_ecc_line_t                                              enc_phy_cw_q;

  // operand isolation
  assign wbuf_enc_data_iso = wbuf_enc_valid ? wbuf_enc_data : '0;
  assign wbuf_enc_poison_iso = wbuf_enc_valid & wbuf_enc_poison;

  assign enc_message = ecc_data_to_symbols(wbuf_enc_data_iso);

  // check symbols, inverted for poison
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      enc_line_d[k] = ecc_encode(enc_message[k]);
      for (int c = NUM_DATA_DEV; c < NUM_DEV; c++) begin
        enc_line_d[k][c] = enc_line_d[k][c] ^ {SYM_W{wbuf_enc_poison_iso}};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enc_phy_valid_q <= 1'b0;
    else enc_phy_valid_q <= wbuf_enc_valid;
  end

  always_ff @(posedge clk) begin
    if (wbuf_enc_valid) enc_phy_cw_q <= enc_line_d;
  end

  assign enc_phy_valid = enc_phy_valid_q;
  assign enc_phy_cw = enc_phy_cw_q;

endmodule
