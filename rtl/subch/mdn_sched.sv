module mdn_sched
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  mdn_sched_cfg_t            cfg_sched,
  input  logic                      cfg_two_ranks,
  input  logic                      cfg_sb_mode,

  // insertion from the ordering point
  input  logic                      wbuf_cmdq_rd_ins_valid,
  input  logic [RQ_IDX_W-1:0]       wbuf_cmdq_rd_ins_idx,
  input  mdn_cq_ins_t               wbuf_cmdq_rd_ins,
  input  logic                      wbuf_cmdq_wr_ins_valid,
  input  logic [WQ_IDX_W-1:0]       wbuf_cmdq_wr_ins_idx,
  input  mdn_cq_ins_t               wbuf_cmdq_wr_ins,
  output logic [RQ_DEPTH-1:0]       cmdq_wbuf_rq_free,
  input  logic [WQ_DEPTH-1:0]       wbuf_cmdq_wr_ready,

  // registered grant of a WR or WRA
  output logic                      sched_wbuf_wr_pick_valid,
  output logic [WQ_IDX_W-1:0]       sched_wbuf_wr_pick_idx,

  // timing checker
  output mdn_slot_t                 sched_tim_row,
  output mdn_slot_t                 sched_tim_col,
  input  logic [NUM_BANKS-1:0]      tim_sched_act_ok,
  input  logic [NUM_BANKS-1:0]      tim_sched_pre_ok,
  input  logic [NUM_BANKS-1:0]      tim_sched_rd_ok,
  input  logic [NUM_BANKS-1:0]      tim_sched_wr_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_preab_ok,
  input  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_refab_ok,
  input  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_rfmab_ok,
  input  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_mrw_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_mpc_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_pde_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_pdx_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_sre_ok,
  input  logic [NUM_RANKS-1:0]      tim_sched_srx_ok,

  // issued commands to the PHY port; col tag is the read tag or write entry
  output mdn_slot_t                 sched_phy_row,
  output mdn_slot_t                 sched_phy_col,
  output mdn_rtag_t                 sched_phy_col_tag,

  // row-class command sources
  input  logic                      init_sched_req_valid,
  input  mdn_rowreq_t               init_sched_req,
  output logic                      sched_init_gnt,
  input  logic                      ref_sched_req_valid,
  input  mdn_rowreq_t               ref_sched_req,
  input  logic [NUM_BANKS-1:0]      ref_sched_lock,
  output logic                      sched_ref_gnt,
  input  logic                      rh_sched_req_valid,
  input  mdn_rowreq_t               rh_sched_req,
  input  logic [NUM_BANKS-1:0]      rh_sched_lock,
  output logic                      sched_rh_gnt,
  input  logic                      pwr_sched_req_valid,
  input  mdn_rowreq_t               pwr_sched_req,
  input  logic [NUM_BANKS-1:0]      pwr_sched_lock,
  output logic                      sched_pwr_gnt,
  input  logic [NUM_RANKS-1:0]      pwr_sched_rank_asleep,
  input  logic                      pwr_sched_quiesce,

  // PHY update handshakes
  input  logic                      phy_sched_phyupd_req,
  output logic                      sched_phy_phyupd_ack,

  // status for maintenance and power
  output logic [NUM_RANKS-1:0]      sched_pwr_rank_busy,
  output logic                      sched_pwr_empty,
  output logic                      sched_evt_turnaround
);

endmodule
