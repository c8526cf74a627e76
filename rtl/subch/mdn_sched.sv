module mdn_sched
  import mdn_pkg::*;
(
    input logic clk,
    // the bound checkers sample rst_n in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // qos thresholds apply before insertion, and the refresh engine picks REFab or REFsb
    // verilator lint_off UNUSEDSIGNAL
    input mdn_sched_cfg_t cfg_sched,
    input logic           cfg_two_ranks,
    input logic           cfg_sb_mode,
    // verilator lint_on UNUSEDSIGNAL

    // insertion from the ordering point
    input  logic                       wbuf_cmdq_rd_ins_valid,
    input  logic        [RQ_IDX_W-1:0] wbuf_cmdq_rd_ins_idx,
    input  mdn_cq_ins_t                wbuf_cmdq_rd_ins,
    input  logic                       wbuf_cmdq_wr_ins_valid,
    input  logic        [WQ_IDX_W-1:0] wbuf_cmdq_wr_ins_idx,
    input  mdn_cq_ins_t                wbuf_cmdq_wr_ins,
    output logic        [RQ_DEPTH-1:0] cmdq_wbuf_rq_free,
    input  logic        [WQ_DEPTH-1:0] wbuf_cmdq_wr_ready,

    // registered grant of a WR or WRA
    output logic                sched_wbuf_wr_pick_valid,
    output logic [WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx,

    // timing checker
    output mdn_slot_t                             sched_tim_row,
    output mdn_slot_t                             sched_tim_col,
    input  logic      [NUM_BANKS-1:0]             tim_sched_act_ok,
    input  logic      [NUM_BANKS-1:0]             tim_sched_pre_ok,
    input  logic      [NUM_BANKS-1:0]             tim_sched_rd_ok,
    input  logic      [NUM_BANKS-1:0]             tim_sched_wr_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_preab_ok,
    input  logic      [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_refab_ok,
    input  logic      [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_rfmab_ok,
    input  logic      [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_mrw_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_mpc_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_pde_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_pdx_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_sre_ok,
    input  logic      [NUM_RANKS-1:0]             tim_sched_srx_ok,

    // issued commands to the PHY port; col tag is the read tag or write entry
    output mdn_slot_t sched_phy_row,
    output mdn_slot_t sched_phy_col,
    output mdn_rtag_t sched_phy_col_tag,

    // row-class command sources
    input  logic                        init_sched_req_valid,
    input  mdn_rowreq_t                 init_sched_req,
    output logic                        sched_init_gnt,
    input  logic                        ref_sched_req_valid,
    input  mdn_rowreq_t                 ref_sched_req,
    input  logic        [NUM_BANKS-1:0] ref_sched_lock,
    output logic                        sched_ref_gnt,
    input  logic                        rh_sched_req_valid,
    input  mdn_rowreq_t                 rh_sched_req,
    input  logic        [NUM_BANKS-1:0] rh_sched_lock,
    output logic                        sched_rh_gnt,
    input  logic                        pwr_sched_req_valid,
    input  mdn_rowreq_t                 pwr_sched_req,
    input  logic        [NUM_BANKS-1:0] pwr_sched_lock,
    output logic                        sched_pwr_gnt,
    input  logic        [NUM_RANKS-1:0] pwr_sched_rank_asleep,
    input  logic                        pwr_sched_quiesce,

    // PHY update handshakes
    input  logic phy_sched_phyupd_req,
    output logic sched_phy_phyupd_ack,

    // status for maintenance and power
    output logic [NUM_RANKS-1:0] sched_pwr_rank_busy,
    output logic                 sched_pwr_empty,
    output logic                 sched_evt_turnaround
);


  logic [NUM_BANKS-1:0] src_lock;

  assign src_lock = ref_sched_lock | rh_sched_lock | pwr_sched_lock;

  // queue
  logic       [ CQ_DEPTH-1:0]               cmdq_entry_valid;
  mdn_coord_t [ CQ_DEPTH-1:0]               cmdq_entry_coord;
  mdn_rtag_t  [ CQ_DEPTH-1:0]               cmdq_entry_tag;
  logic       [ CQ_DEPTH-1:0]               cmdq_entry_hit;
  logic       [ CQ_DEPTH-1:0]               cmdq_entry_open;
  logic       [ CQ_DEPTH-1:0]               cmdq_entry_urgent;
  logic       [ WQ_DEPTH-1:0]               cmdq_wr_aged;
  logic       [ CQ_DEPTH-1:0]               cmdq_entry_issuable;
  logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_order;
  logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_same_bank;
  logic       [NUM_BANKS-1:0]               cmdq_bank_open;
  logic       [NUM_BANKS-1:0]               cmdq_bank_expired;

  // grant
  mdn_slot_t                                grant_row_q;
  mdn_slot_t                                grant_col_q;
  mdn_rtag_t                                grant_col_tag_q;
  logic       [ CQ_DEPTH-1:0]               grant_cas_q;
  logic                                     grant_wr_pick_valid_q;
  logic       [ WQ_IDX_W-1:0]               grant_wr_pick_idx_q;
  logic                                     grant_init_gnt_q;
  logic                                     grant_ref_gnt_q;
  logic                                     grant_rh_gnt_q;
  logic                                     grant_pwr_gnt_q;
  logic                                     grant_phyupd_ack_q;

  mdn_cmdq u_cmdq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_age_limit         (cfg_sched.age_limit),
      .cfg_page_timeout      (cfg_sched.page_timeout),
      .cfg_two_ranks         (cfg_two_ranks),
      .wbuf_cmdq_rd_ins_valid(wbuf_cmdq_rd_ins_valid),
      .wbuf_cmdq_rd_ins_idx  (wbuf_cmdq_rd_ins_idx),
      .wbuf_cmdq_rd_ins      (wbuf_cmdq_rd_ins),
      .wbuf_cmdq_wr_ins_valid(wbuf_cmdq_wr_ins_valid),
      .wbuf_cmdq_wr_ins_idx  (wbuf_cmdq_wr_ins_idx),
      .wbuf_cmdq_wr_ins      (wbuf_cmdq_wr_ins),
      .cmdq_wbuf_rq_free     (cmdq_wbuf_rq_free),
      .wbuf_cmdq_wr_ready    (wbuf_cmdq_wr_ready),
      .grant_cmdq_row_q      (grant_row_q),
      .grant_cmdq_col_q      (grant_col_q),
      .grant_cmdq_cas_q      (grant_cas_q),
      .cmdq_entry_valid      (cmdq_entry_valid),
      .cmdq_entry_coord      (cmdq_entry_coord),
      .cmdq_entry_tag        (cmdq_entry_tag),
      .cmdq_entry_hit        (cmdq_entry_hit),
      .cmdq_entry_open       (cmdq_entry_open),
      .cmdq_entry_urgent     (cmdq_entry_urgent),
      .cmdq_wr_aged          (cmdq_wr_aged),
      .cmdq_entry_issuable   (cmdq_entry_issuable),
      .cmdq_entry_order      (cmdq_entry_order),
      .cmdq_entry_same_bank  (cmdq_entry_same_bank),
      .cmdq_bank_open        (cmdq_bank_open),
      .cmdq_bank_expired     (cmdq_bank_expired)
  );

  // direction
  logic mode_write_q;
  logic mode_turnaround_q;

  mdn_sched_mode u_mode (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_wm_high      (cfg_sched.wm_high),
      .cfg_wm_low       (cfg_sched.wm_low),
      .cfg_batch_min    (cfg_sched.batch_min),
      .pwr_sched_quiesce(pwr_sched_quiesce),
      .cmdq_rd_valid    (cmdq_entry_valid[RQ_DEPTH-1:0]),
      .cmdq_rd_urgent   (cmdq_entry_urgent[RQ_DEPTH-1:0]),
      .cmdq_wr_issuable (cmdq_entry_issuable[CQ_DEPTH-1:RQ_DEPTH]),
      .cmdq_wr_aged     (cmdq_wr_aged),
      .grant_col_valid_q(grant_col_q.cmd != CMD_NOP),
      .mode_write_q     (mode_write_q),
      .mode_turnaround_q(mode_turnaround_q)
  );

  // stage 1
  logic [ CQ_DEPTH-1:0] pick_col_win_s1;
  logic [ CQ_DEPTH-1:0] pick_row_win_s1;
  logic [ CQ_DEPTH-1:0] pick_row_pre_s1;
  logic [ CQ_DEPTH-1:0] pick_autopre_s1;
  logic [ CQ_DEPTH-1:0] pick_urgent_s1;
  logic [NUM_BANKS-1:0] pick_lock_pre_s1;
  logic [NUM_BANKS-1:0] pick_idle_pre_s1;

  mdn_sched_pick u_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_page_policy     (cfg_sched.page_policy),
      .mode_pick_write     (mode_write_q),
      .src_pick_lock       (src_lock),
      .cmdq_entry_valid    (cmdq_entry_valid),
      .cmdq_entry_coord    (cmdq_entry_coord),
      .cmdq_entry_hit      (cmdq_entry_hit),
      .cmdq_entry_open     (cmdq_entry_open),
      .cmdq_entry_urgent   (cmdq_entry_urgent),
      .cmdq_entry_issuable (cmdq_entry_issuable),
      .cmdq_entry_order    (cmdq_entry_order),
      .cmdq_entry_same_bank(cmdq_entry_same_bank),
      .cmdq_bank_open      (cmdq_bank_open),
      .cmdq_bank_expired   (cmdq_bank_expired),
      .pick_col_win_s1     (pick_col_win_s1),
      .pick_row_win_s1     (pick_row_win_s1),
      .pick_row_pre_s1     (pick_row_pre_s1),
      .pick_autopre_s1     (pick_autopre_s1),
      .pick_urgent_s1      (pick_urgent_s1),
      .pick_lock_pre_s1    (pick_lock_pre_s1),
      .pick_idle_pre_s1    (pick_idle_pre_s1)
  );

  // stage 2
  mdn_sched_grant u_grant (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pick_col_win_s1      (pick_col_win_s1),
      .pick_row_win_s1      (pick_row_win_s1),
      .pick_row_pre_s1      (pick_row_pre_s1),
      .pick_autopre_s1      (pick_autopre_s1),
      .pick_urgent_s1       (pick_urgent_s1),
      .pick_lock_pre_s1     (pick_lock_pre_s1),
      .pick_idle_pre_s1     (pick_idle_pre_s1),
      .cmdq_entry_valid     (cmdq_entry_valid),
      .cmdq_entry_coord     (cmdq_entry_coord),
      .cmdq_entry_tag       (cmdq_entry_tag),
      .cmdq_entry_order     (cmdq_entry_order),
      .wbuf_cmdq_wr_ready   (wbuf_cmdq_wr_ready),
      .tim_sched_act_ok     (tim_sched_act_ok),
      .tim_sched_pre_ok     (tim_sched_pre_ok),
      .tim_sched_rd_ok      (tim_sched_rd_ok),
      .tim_sched_wr_ok      (tim_sched_wr_ok),
      .tim_sched_preab_ok   (tim_sched_preab_ok),
      .tim_sched_presb_ok   (tim_sched_presb_ok),
      .tim_sched_refab_ok   (tim_sched_refab_ok),
      .tim_sched_refsb_ok   (tim_sched_refsb_ok),
      .tim_sched_rfmab_ok   (tim_sched_rfmab_ok),
      .tim_sched_rfmsb_ok   (tim_sched_rfmsb_ok),
      .tim_sched_mrw_ok     (tim_sched_mrw_ok),
      .tim_sched_mpc_ok     (tim_sched_mpc_ok),
      .tim_sched_pde_ok     (tim_sched_pde_ok),
      .tim_sched_pdx_ok     (tim_sched_pdx_ok),
      .tim_sched_sre_ok     (tim_sched_sre_ok),
      .tim_sched_srx_ok     (tim_sched_srx_ok),
      .init_sched_req_valid (init_sched_req_valid),
      .init_sched_req       (init_sched_req),
      .ref_sched_req_valid  (ref_sched_req_valid),
      .ref_sched_req        (ref_sched_req),
      .rh_sched_req_valid   (rh_sched_req_valid),
      .rh_sched_req         (rh_sched_req),
      .pwr_sched_req_valid  (pwr_sched_req_valid),
      .pwr_sched_req        (pwr_sched_req),
      .src_grant_lock       (src_lock),
      .pwr_sched_rank_asleep(pwr_sched_rank_asleep),
      .phy_sched_phyupd_req (phy_sched_phyupd_req),
      .grant_row_q          (grant_row_q),
      .grant_col_q          (grant_col_q),
      .grant_col_tag_q      (grant_col_tag_q),
      .grant_cas_q          (grant_cas_q),
      .grant_wr_pick_valid_q(grant_wr_pick_valid_q),
      .grant_wr_pick_idx_q  (grant_wr_pick_idx_q),
      .grant_init_gnt_q     (grant_init_gnt_q),
      .grant_ref_gnt_q      (grant_ref_gnt_q),
      .grant_rh_gnt_q       (grant_rh_gnt_q),
      .grant_pwr_gnt_q      (grant_pwr_gnt_q),
      .grant_phyupd_ack_q   (grant_phyupd_ack_q)
  );

  assign sched_tim_row = grant_row_q;
  assign sched_tim_col = grant_col_q;
  assign sched_phy_row = grant_row_q;
  assign sched_phy_col = grant_col_q;
  assign sched_phy_col_tag = grant_col_tag_q;
  assign sched_wbuf_wr_pick_valid = grant_wr_pick_valid_q;
  assign sched_wbuf_wr_pick_idx = grant_wr_pick_idx_q;
  assign sched_init_gnt = grant_init_gnt_q;
  assign sched_ref_gnt = grant_ref_gnt_q;
  assign sched_rh_gnt = grant_rh_gnt_q;
  assign sched_pwr_gnt = grant_pwr_gnt_q;
  assign sched_phy_phyupd_ack = grant_phyupd_ack_q;
  assign sched_evt_turnaround = mode_turnaround_q;

  // status
  logic [NUM_RANKS-1:0] rank_busy;
  logic [NUM_RANKS-1:0] rank_busy_q;
  logic                 empty_q;

  always_comb begin
    rank_busy = '0;
    for (int unsigned e = 0; e < CQ_DEPTH; e++) begin
      rank_busy[cmdq_entry_coord[e].rank] |= cmdq_entry_valid[e];
    end
    rank_busy[grant_row_q.rank] |= grant_row_q.cmd != CMD_NOP;
    rank_busy[grant_col_q.rank] |= grant_col_q.cmd != CMD_NOP;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_busy_q <= '0;
      empty_q <= 1'b1;
    end else begin
      rank_busy_q <= rank_busy;
      empty_q <= ~|cmdq_entry_valid & (grant_row_q.cmd == CMD_NOP) & (grant_col_q.cmd == CMD_NOP);
    end
  end

  assign sched_pwr_rank_busy = rank_busy_q;
  assign sched_pwr_empty = empty_q;

endmodule
