module mdn_ecc_loop
  import mdn_pkg::*;
  import mdn_ecc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mdn_ecc_mode_e cfg_ecc_mode,
    input mdn_mark_t     err_dec_mark,

    input logic                            src_enc_valid,
    input logic [LINE_BITS-1:0]            src_enc_data,
    input logic [   RANK_W-1:0]            src_enc_rank,
    input logic [    DEV_W-1:0]            src_error_dev,
    input logic [   NUM_CW-1:0][SYM_W-1:0] src_error_value,

    output logic        dec_valid,
    output mdn_rdline_t dec_line
);

  logic                                     enc_phy_valid;
  logic          [LINE_CW_W-1:0]            enc_phy_cw;
  logic          [   RANK_W-1:0]            src_rank_q;
  logic          [    DEV_W-1:0]            src_error_dev_q;
  logic          [   NUM_CW-1:0][SYM_W-1:0] src_error_value_q;
  mdn_ecc_line_t                            loop_faulty_cw;
  mdn_coord_t                               loop_coord;

  mdn_ecc_enc u_enc (
      .clk            (clk),
      .rst_n          (rst_n),
      .wbuf_enc_valid (src_enc_valid),
      .wbuf_enc_data  (src_enc_data),
      .wbuf_enc_poison(1'b0),
      .enc_phy_valid  (enc_phy_valid),
      .enc_phy_cw     (enc_phy_cw)
  );

  // fault of one device, applied as the line leaves the encoder
  always_ff @(posedge clk) begin
    if (src_enc_valid) begin
      src_rank_q <= src_enc_rank;
      src_error_dev_q <= src_error_dev;
      src_error_value_q <= src_error_value;
    end
  end

  always_comb begin
    loop_faulty_cw = enc_phy_cw;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DEV; d++) begin
        if (src_error_dev_q == DEV_W'(d)) begin
          loop_faulty_cw[k][d] = loop_faulty_cw[k][d] ^ src_error_value_q[k];
        end
      end
    end
  end

  always_comb begin
    loop_coord = '0;
    loop_coord.rank = src_rank_q;
  end

  mdn_ecc_dec u_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ecc_mode (cfg_ecc_mode),
      .err_dec_mark (err_dec_mark),
      .phy_dec_valid(enc_phy_valid),
      .phy_dec_cw   (loop_faulty_cw),
      .phy_dec_tag  ('0),
      .phy_dec_coord(loop_coord),
      .phy_dec_fatal(1'b0),
      .dec_valid    (dec_valid),
      .dec_line     (dec_line)
  );

endmodule
