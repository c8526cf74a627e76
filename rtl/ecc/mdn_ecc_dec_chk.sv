`ifndef SYNTHESIS
module mdn_ecc_dec_chk
  import mdn_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input mdn_ecc_mode_e cfg_ecc_mode,
    input logic          phy_dec_valid,
    input mdn_rtag_t     phy_dec_tag,
    input mdn_coord_t    phy_dec_coord,
    input logic          phy_dec_fatal,
    input logic          dec_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the checker reads only part of the line
    input mdn_rdline_t   dec_line
    // verilator lint_on UNUSEDSIGNAL
);

  logic [1:0] out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= '0;
    else out_of_reset_q <= {out_of_reset_q[0], 1'b1};
  end

  a_dec_two_stages :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q[1] |-> dec_valid == $past(
      phy_dec_valid, 2
  ));

  a_dec_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> dec_line.tag == $past(
      phy_dec_tag, 2
  ) && dec_line.coord == $past(
      phy_dec_coord, 2
  ));

  a_dec_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid |-> (dec_line.status == ECC_FATAL) == $past(
      phy_dec_fatal, 2
  ));

  a_dec_fatal_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && dec_line.status == ECC_FATAL |-> dec_line.data == '0);

  a_dec_off_clean :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && $past(
      cfg_ecc_mode, 2
  ) == ECC_OFF && !$past(
      phy_dec_fatal, 2
  ) |-> dec_line.status == ECC_CLEAN);

  a_dec_detect_no_correction :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && $past(
      cfg_ecc_mode, 2
  ) == ECC_DETECT |-> dec_line.status != ECC_CORRECTED);

  a_dec_device_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_valid && dec_line.status == ECC_CORRECTED |-> dec_line.dev < DEV_W'(NUM_DEV));

  a_dec_known :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid |-> !$isunknown(
      dec_line.status
  ) && !$isunknown(
      dec_line.data
  ));

endmodule

bind mdn_ecc_dec mdn_ecc_dec_chk u_dec_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_ecc_mode (cfg_ecc_mode),
    .phy_dec_valid(phy_dec_valid),
    .phy_dec_tag  (phy_dec_tag),
    .phy_dec_coord(phy_dec_coord),
    .phy_dec_fatal(phy_dec_fatal),
    .dec_valid    (dec_valid),
    .dec_line     (dec_line)
);
`endif
