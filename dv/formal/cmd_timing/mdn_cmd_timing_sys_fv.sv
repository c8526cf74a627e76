module mdn_cmd_timing_sys_fv
  import mdn_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  mdn_timing_cfg_t      cfg_pick,
  input  mdn_sched_cfg_t       cfg_sched,
  input  logic                 cfg_two_ranks,
  input  logic                 cfg_sb_mode,

  // ordering point, sources and PHY, all unconstrained
  input  logic                 wbuf_cmdq_rd_ins_valid,
  input  logic [RQ_IDX_W-1:0]  wbuf_cmdq_rd_ins_idx,
  input  mdn_cq_ins_t          wbuf_cmdq_rd_ins,
  input  logic                 wbuf_cmdq_wr_ins_valid,
  input  logic [WQ_IDX_W-1:0]  wbuf_cmdq_wr_ins_idx,
  input  mdn_cq_ins_t          wbuf_cmdq_wr_ins,
  input  logic [WQ_DEPTH-1:0]  wbuf_cmdq_wr_ready,
  input  logic                 init_sched_req_valid,
  input  mdn_rowreq_t          init_sched_req,
  input  logic                 ref_sched_req_valid,
  input  mdn_rowreq_t          ref_sched_req,
  input  logic [NUM_BANKS-1:0] ref_sched_lock,
  input  logic                 rh_sched_req_valid,
  input  mdn_rowreq_t          rh_sched_req,
  input  logic [NUM_BANKS-1:0] rh_sched_lock,
  input  logic                 pwr_sched_req_valid,
  input  mdn_rowreq_t          pwr_sched_req,
  input  logic [NUM_BANKS-1:0] pwr_sched_lock,
  input  logic [NUM_RANKS-1:0] pwr_sched_rank_asleep,
  input  logic                 pwr_sched_quiesce,
  input  logic                 enc_phy_valid,
  input  logic                 dfi_rddata_valid,
  input  logic                 dfi_init_complete,
  input  logic                 dfi_lp_ack,
  input  logic                 dfi_ctrlupd_ack,
  input  logic                 dfi_phyupd_req,
  input  logic                 init_phy_dram_rst_n,
  input  logic                 init_phy_init_start,
  input  logic                 pwr_phy_lp_req
);

  localparam int unsigned VALUE_MAX = 8;

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  reset_first: assume property (@(posedge clk) started_q || !rst_n);

  // timing values are chosen in reset and held
  mdn_timing_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= cfg_pick;
    end
  end

  logic cfg_small;

  always_comb begin
    cfg_small = (cfg_q.trcd <= VALUE_MAX) && (cfg_q.trp <= VALUE_MAX) &&
        (cfg_q.tras <= VALUE_MAX) && (cfg_q.trc <= VALUE_MAX) && (cfg_q.trtp <= VALUE_MAX) &&
        (cfg_q.twr <= VALUE_MAX) && (cfg_q.tccd_l <= VALUE_MAX) &&
        (cfg_q.tccd_l_wr <= VALUE_MAX) && (cfg_q.tccd_s <= VALUE_MAX) &&
        (cfg_q.trrd_l <= VALUE_MAX) && (cfg_q.trrd_s <= VALUE_MAX) &&
        (cfg_q.twtr_l <= VALUE_MAX) && (cfg_q.twtr_s <= VALUE_MAX) &&
        (cfg_q.tfaw <= VALUE_MAX) && (cfg_q.trtw <= VALUE_MAX) &&
        (cfg_q.trdrd_rank <= VALUE_MAX) && (cfg_q.twrwr_rank <= VALUE_MAX) &&
        (cfg_q.twrrd_rank <= VALUE_MAX) && (cfg_q.trfc <= VALUE_MAX) &&
        (cfg_q.trfcsb <= VALUE_MAX) && (cfg_q.trfm <= VALUE_MAX) &&
        (cfg_q.trfmsb <= VALUE_MAX) && (cfg_q.txp <= VALUE_MAX) && (cfg_q.txs <= VALUE_MAX) &&
        (cfg_q.tpd <= VALUE_MAX) && (cfg_q.tmrd <= VALUE_MAX) && (cfg_q.tmrw <= VALUE_MAX) &&
        (cfg_q.tzqcal <= VALUE_MAX) && (cfg_q.tzqlat <= VALUE_MAX) &&
        (cfg_q.twl >= TIME_W'(4)) && (cfg_q.trl >= TIME_W'(4)) && (cfg_q.twl <= VALUE_MAX) &&
        (cfg_q.trl <= VALUE_MAX);
  end

  cfg_range: assume property (@(posedge clk) cfg_small);

  // sources ask only for row-class commands, and never for MRR, which has no ready bit
  function automatic logic row_class(mdn_cmd_e cmd);
    return cmd inside {CMD_ACT, CMD_PREPB, CMD_PREAB, CMD_PRESB, CMD_REFAB, CMD_REFSB, CMD_RFMAB,
                       CMD_RFMSB, CMD_MRW, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
  endfunction

  source_commands: assume property (@(posedge clk)
      (!init_sched_req_valid || row_class(init_sched_req.cmd)) &&
      (!ref_sched_req_valid || row_class(ref_sched_req.cmd)) &&
      (!rh_sched_req_valid || row_class(rh_sched_req.cmd)) &&
      (!pwr_sched_req_valid || row_class(pwr_sched_req.cmd)));

  logic [NUM_BANKS-1:0] act_ok;
  logic [NUM_BANKS-1:0] pre_ok;
  logic [NUM_BANKS-1:0] rd_ok;
  logic [NUM_BANKS-1:0] wr_ok;
  logic [NUM_RANKS-1:0] preab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] presb_ok;
  logic [NUM_RANKS-1:0] refab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] refsb_ok;
  logic [NUM_RANKS-1:0] rfmab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] rfmsb_ok;
  logic [NUM_RANKS-1:0] mrw_ok;
  logic [NUM_RANKS-1:0] mpc_ok;
  logic [NUM_RANKS-1:0] pde_ok;
  logic [NUM_RANKS-1:0] pdx_ok;
  logic [NUM_RANKS-1:0] sre_ok;
  logic [NUM_RANKS-1:0] srx_ok;

  mdn_slot_t sched_tim_row;
  mdn_slot_t sched_tim_col;
  mdn_slot_t sched_phy_row;
  mdn_slot_t sched_phy_col;
  mdn_rtag_t sched_phy_col_tag;
  logic [RQ_DEPTH-1:0] cmdq_wbuf_rq_free;
  logic sched_wbuf_wr_pick_valid;
  logic [WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx;
  logic sched_init_gnt;
  logic sched_ref_gnt;
  logic sched_rh_gnt;
  logic sched_pwr_gnt;
  logic sched_phy_phyupd_ack;
  logic phy_sched_phyupd_req;
  logic [NUM_RANKS-1:0] sched_pwr_rank_busy;
  logic sched_pwr_empty;
  logic sched_evt_turnaround;

  mdn_sched sched (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg_sched               (cfg_sched),
    .cfg_two_ranks           (cfg_two_ranks),
    .cfg_sb_mode             (cfg_sb_mode),
    .wbuf_cmdq_rd_ins_valid  (wbuf_cmdq_rd_ins_valid),
    .wbuf_cmdq_rd_ins_idx    (wbuf_cmdq_rd_ins_idx),
    .wbuf_cmdq_rd_ins        (wbuf_cmdq_rd_ins),
    .wbuf_cmdq_wr_ins_valid  (wbuf_cmdq_wr_ins_valid),
    .wbuf_cmdq_wr_ins_idx    (wbuf_cmdq_wr_ins_idx),
    .wbuf_cmdq_wr_ins        (wbuf_cmdq_wr_ins),
    .cmdq_wbuf_rq_free       (cmdq_wbuf_rq_free),
    .wbuf_cmdq_wr_ready      (wbuf_cmdq_wr_ready),
    .sched_wbuf_wr_pick_valid(sched_wbuf_wr_pick_valid),
    .sched_wbuf_wr_pick_idx  (sched_wbuf_wr_pick_idx),
    .sched_tim_row           (sched_tim_row),
    .sched_tim_col           (sched_tim_col),
    .tim_sched_act_ok        (act_ok),
    .tim_sched_pre_ok        (pre_ok),
    .tim_sched_rd_ok         (rd_ok),
    .tim_sched_wr_ok         (wr_ok),
    .tim_sched_preab_ok      (preab_ok),
    .tim_sched_presb_ok      (presb_ok),
    .tim_sched_refab_ok      (refab_ok),
    .tim_sched_refsb_ok      (refsb_ok),
    .tim_sched_rfmab_ok      (rfmab_ok),
    .tim_sched_rfmsb_ok      (rfmsb_ok),
    .tim_sched_mrw_ok        (mrw_ok),
    .tim_sched_mpc_ok        (mpc_ok),
    .tim_sched_pde_ok        (pde_ok),
    .tim_sched_pdx_ok        (pdx_ok),
    .tim_sched_sre_ok        (sre_ok),
    .tim_sched_srx_ok        (srx_ok),
    .sched_phy_row           (sched_phy_row),
    .sched_phy_col           (sched_phy_col),
    .sched_phy_col_tag       (sched_phy_col_tag),
    .init_sched_req_valid    (init_sched_req_valid),
    .init_sched_req          (init_sched_req),
    .sched_init_gnt          (sched_init_gnt),
    .ref_sched_req_valid     (ref_sched_req_valid),
    .ref_sched_req           (ref_sched_req),
    .ref_sched_lock          (ref_sched_lock),
    .sched_ref_gnt           (sched_ref_gnt),
    .rh_sched_req_valid      (rh_sched_req_valid),
    .rh_sched_req            (rh_sched_req),
    .rh_sched_lock           (rh_sched_lock),
    .sched_rh_gnt            (sched_rh_gnt),
    .pwr_sched_req_valid     (pwr_sched_req_valid),
    .pwr_sched_req           (pwr_sched_req),
    .pwr_sched_lock          (pwr_sched_lock),
    .sched_pwr_gnt           (sched_pwr_gnt),
    .pwr_sched_rank_asleep   (pwr_sched_rank_asleep),
    .pwr_sched_quiesce       (pwr_sched_quiesce),
    .phy_sched_phyupd_req    (phy_sched_phyupd_req),
    .sched_phy_phyupd_ack    (sched_phy_phyupd_ack),
    .sched_pwr_rank_busy     (sched_pwr_rank_busy),
    .sched_pwr_empty         (sched_pwr_empty),
    .sched_evt_turnaround    (sched_evt_turnaround)
  );

  mdn_timing timing (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timing        (cfg_q),
    .sched_tim_row     (sched_tim_row),
    .sched_tim_col     (sched_tim_col),
    .tim_sched_act_ok  (act_ok),
    .tim_sched_pre_ok  (pre_ok),
    .tim_sched_rd_ok   (rd_ok),
    .tim_sched_wr_ok   (wr_ok),
    .tim_sched_preab_ok(preab_ok),
    .tim_sched_presb_ok(presb_ok),
    .tim_sched_refab_ok(refab_ok),
    .tim_sched_refsb_ok(refsb_ok),
    .tim_sched_rfmab_ok(rfmab_ok),
    .tim_sched_rfmsb_ok(rfmsb_ok),
    .tim_sched_mrw_ok  (mrw_ok),
    .tim_sched_mpc_ok  (mpc_ok),
    .tim_sched_pde_ok  (pde_ok),
    .tim_sched_pdx_ok  (pdx_ok),
    .tim_sched_sre_ok  (sre_ok),
    .tim_sched_srx_ok  (srx_ok)
  );

  // write and read data carry no command timing, so they are held at zero
  mdn_slot_t [NUM_SLOTS-1:0] dfi_cmd;
  logic phy_wbuf_fetch_valid;
  logic [WQ_IDX_W-1:0] phy_wbuf_fetch_idx;
  logic phy_dec_valid;
  logic [LINE_CW_W-1:0] phy_dec_cw;
  mdn_rtag_t phy_dec_tag;
  mdn_coord_t phy_dec_coord;
  logic phy_dec_fatal;
  logic phy_fatal;
  logic phy_init_complete;
  logic phy_pwr_lp_ack;
  logic dfi_wrdata_en;
  logic [PHY_DATA_W-1:0] dfi_wrdata;
  logic dfi_rddata_en;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_lp_req;
  logic dfi_ctrlupd_req;
  logic dfi_phyupd_ack;

  mdn_phy_port phy (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_timing          (cfg_q),
    .sched_phy_row       (sched_phy_row),
    .sched_phy_col       (sched_phy_col),
    .sched_phy_col_tag   (sched_phy_col_tag),
    .phy_wbuf_fetch_valid(phy_wbuf_fetch_valid),
    .phy_wbuf_fetch_idx  (phy_wbuf_fetch_idx),
    .enc_phy_valid       (enc_phy_valid),
    .enc_phy_cw          ('0),
    .phy_dec_valid       (phy_dec_valid),
    .phy_dec_cw          (phy_dec_cw),
    .phy_dec_tag         (phy_dec_tag),
    .phy_dec_coord       (phy_dec_coord),
    .phy_dec_fatal       (phy_dec_fatal),
    .phy_fatal           (phy_fatal),
    .init_phy_dram_rst_n (init_phy_dram_rst_n),
    .init_phy_init_start (init_phy_init_start),
    .phy_init_complete   (phy_init_complete),
    .pwr_phy_lp_req      (pwr_phy_lp_req),
    .phy_pwr_lp_ack      (phy_pwr_lp_ack),
    .phy_sched_phyupd_req(phy_sched_phyupd_req),
    .sched_phy_phyupd_ack(sched_phy_phyupd_ack),
    .dfi_cmd             (dfi_cmd),
    .dfi_wrdata_en       (dfi_wrdata_en),
    .dfi_wrdata          (dfi_wrdata),
    .dfi_rddata_en       (dfi_rddata_en),
    .dfi_rddata_valid    (dfi_rddata_valid),
    .dfi_rddata          ('0),
    .dfi_reset_n         (dfi_reset_n),
    .dfi_init_start      (dfi_init_start),
    .dfi_init_complete   (dfi_init_complete),
    .dfi_lp_req          (dfi_lp_req),
    .dfi_lp_ack          (dfi_lp_ack),
    .dfi_ctrlupd_req     (dfi_ctrlupd_req),
    .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
    .dfi_phyupd_req      (dfi_phyupd_req),
    .dfi_phyupd_ack      (dfi_phyupd_ack)
  );

  // the reference on the PHY slots
  logic        chk_violation;
  logic [63:0] chk_rule;

  mdn_cmd_checker reference (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_timing   (cfg_q),
    .cmd_row      (dfi_cmd[ROW_SLOT]),
    .cmd_col      (dfi_cmd[COL_SLOT]),
    .chk_violation(chk_violation),
    .chk_rule     (chk_rule)
  );

  no_violation: assert property (@(posedge clk) disable iff (!rst_n) !chk_violation);

  cover_act_rd: cover property (@(posedge clk) disable iff (!rst_n)
      (dfi_cmd[COL_SLOT].cmd == CMD_RD) && (reference.bank_act_age_q[0] != '1));

  // the same reference on the registered grant
  logic        grant_violation;
  logic [63:0] grant_rule;

  mdn_cmd_checker grant_reference (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_timing   (cfg_q),
    .cmd_row      (sched_tim_row),
    .cmd_col      (sched_tim_col),
    .chk_violation(grant_violation),
    .chk_rule     (grant_rule)
  );

  grant_no_violation: assert property (@(posedge clk) disable iff (!rst_n) !grant_violation);

  // the PHY port places the grant in slots 0 and 2 one cycle later
  mdn_slot_t grant_row_last_q;
  mdn_slot_t grant_col_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_row_last_q <= '0;
      grant_col_last_q <= '0;
    end else begin
      grant_row_last_q <= (sched_tim_row.cmd == CMD_NOP) ? '0 : sched_tim_row;
      grant_col_last_q <= (sched_tim_col.cmd == CMD_NOP) ? '0 : sched_tim_col;
    end
  end

  slots_follow_grant: assert property (@(posedge clk) disable iff (!rst_n)
      (dfi_cmd[ROW_SLOT] == grant_row_last_q) && (dfi_cmd[COL_SLOT] == grant_col_last_q));


  // slots 1 and 3 stay empty
  odd_slots_empty: assert property (@(posedge clk) disable iff (!rst_n)
      (dfi_cmd[1] == '0) && (dfi_cmd[3] == '0));

endmodule
