module mdn_ecc_loop_chk
  import mdn_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input mdn_ecc_mode_e                            cfg_ecc_mode,
    input mdn_mark_t                                err_dec_mark,
    input logic                                     src_enc_valid,
    input logic          [LINE_BITS-1:0]            src_enc_data,
    input logic          [   RANK_W-1:0]            src_rank_q,
    input logic          [    DEV_W-1:0]            src_error_dev_q,
    input logic          [   NUM_CW-1:0][SYM_W-1:0] src_error_value_q,
    input logic                                     enc_phy_valid,
    input logic                                     dec_valid,
    input mdn_rdline_t                              dec_line
);

  typedef struct packed {
    logic                 valid;
    logic [LINE_BITS-1:0] data;
    mdn_ecc_status_e      status;
    logic [DEV_W-1:0]     dev;
    logic [2:0]           cw;
  } expect_t;

  logic                    checking_q;
  logic    [LINE_BITS-1:0] src_data_q1;
  expect_t                 expect_d;
  expect_t                 expect_q2;
  expect_t                 expect_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking_q <= 1'b0;
    else checking_q <= 1'b1;
  end

  // reference outcome, with the mark the decoder samples at stage 1
  always_ff @(posedge clk) begin
    if (src_enc_valid) src_data_q1 <= src_enc_data;
  end

  always_comb begin
    expect_d.valid = enc_phy_valid;
    expect_d.data = src_data_q1;
    expect_d.dev = src_error_dev_q;
    expect_d.cw = '0;
    for (int k = NUM_CW - 1; k >= 0; k--) begin
      if (src_error_value_q[k] != '0) expect_d.cw = 3'(k);
    end
    if (src_error_value_q == '0) expect_d.status = ECC_CLEAN;
    else if (err_dec_mark.valid[src_rank_q] && err_dec_mark.dev[src_rank_q] != src_error_dev_q)
      expect_d.status = ECC_UNCORR;
    else expect_d.status = ECC_CORRECTED;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q2 <= '0;
      expect_q3 <= '0;
    end else begin
      expect_q2 <= expect_d;
      expect_q3 <= expect_q2;
    end
  end

  a_loop_valid :
  assert property (@(posedge clk) disable iff (!checking_q) dec_valid == expect_q3.valid);

  a_loop_status :
  assert property (@(posedge clk) disable iff (!checking_q)
    dec_valid && cfg_ecc_mode == ECC_CORRECT |-> dec_line.status == expect_q3.status);

  a_loop_data :
  assert property (@(posedge clk) disable iff (!checking_q)
    dec_valid && cfg_ecc_mode == ECC_CORRECT && expect_q3.status != ECC_UNCORR
    |-> dec_line.data == expect_q3.data);

  a_loop_report :
  assert property (@(posedge clk) disable iff (!checking_q)
    dec_valid && cfg_ecc_mode == ECC_CORRECT && expect_q3.status == ECC_CORRECTED
    |-> dec_line.dev == expect_q3.dev && dec_line.cw == expect_q3.cw);

endmodule

bind mdn_ecc_loop mdn_ecc_loop_chk u_loop_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_ecc_mode     (cfg_ecc_mode),
    .err_dec_mark     (err_dec_mark),
    .src_enc_valid    (src_enc_valid),
    .src_enc_data     (src_enc_data),
    .src_rank_q       (src_rank_q),
    .src_error_dev_q  (src_error_dev_q),
    .src_error_value_q(src_error_value_q),
    .enc_phy_valid    (enc_phy_valid),
    .dec_valid        (dec_valid),
    .dec_line         (dec_line)
);
