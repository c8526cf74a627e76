module mdn_phy_port
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  mdn_timing_cfg_t           cfg_timing,

  // issued commands from the scheduler's registered grant
  input  mdn_slot_t                 sched_phy_row,
  input  mdn_slot_t                 sched_phy_col,
  input  mdn_rtag_t                 sched_phy_col_tag,

  // write data fetch and encoded write data
  output logic                      phy_wbuf_fetch_valid,
  output logic [WQ_IDX_W-1:0]       phy_wbuf_fetch_idx,
  input  logic                      enc_phy_valid,
  input  logic [LINE_CW_W-1:0]      enc_phy_cw,

  // joined read lines to the decoder
  output logic                      phy_dec_valid,
  output logic [LINE_CW_W-1:0]      phy_dec_cw,
  output mdn_rtag_t                 phy_dec_tag,
  output mdn_coord_t                phy_dec_coord,
  output logic                      phy_dec_fatal,
  output logic                      phy_fatal,

  // init, power and update handshakes
  input  logic                      init_phy_dram_rst_n,
  input  logic                      init_phy_init_start,
  output logic                      phy_init_complete,
  input  logic                      pwr_phy_lp_req,
  output logic                      phy_pwr_lp_ack,
  output logic                      phy_sched_phyupd_req,
  input  logic                      sched_phy_phyupd_ack,

  // DFI-style PHY port
  output mdn_slot_t [NUM_SLOTS-1:0] dfi_cmd,
  output logic                      dfi_wrdata_en,
  output logic [PHY_DATA_W-1:0]     dfi_wrdata,
  output logic                      dfi_rddata_en,
  input  logic                      dfi_rddata_valid,
  input  logic [PHY_DATA_W-1:0]     dfi_rddata,
  output logic                      dfi_reset_n,
  output logic                      dfi_init_start,
  input  logic                      dfi_init_complete,
  output logic                      dfi_lp_req,
  input  logic                      dfi_lp_ack,
  output logic                      dfi_ctrlupd_req,
  input  logic                      dfi_ctrlupd_ack,
  input  logic                      dfi_phyupd_req,
  output logic                      dfi_phyupd_ack
);

endmodule
