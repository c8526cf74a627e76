module mdn_ecc_dec
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  mdn_ecc_mode_e             cfg_ecc_mode,
  input  mdn_mark_t                 err_dec_mark,

  input  logic                      phy_dec_valid,
  input  logic [LINE_CW_W-1:0]      phy_dec_cw,
  input  mdn_rtag_t                 phy_dec_tag,
  input  mdn_coord_t                phy_dec_coord,
  input  logic                      phy_dec_fatal,

  output logic                      dec_valid,
  output mdn_rdline_t               dec_line
);

endmodule
