module mdn_drain_progress_fv
  import mdn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input mdn_timing_cfg_t                cfg_pick,
    input mdn_sched_cfg_t                 cfg_sched_pick,
    input logic                           cfg_two_ranks,
    input logic                           rd_ins_valid,
    input logic            [RQ_IDX_W-1:0] rd_ins_idx,
    input mdn_cq_ins_t                    rd_ins,
    input logic                           wr_ins_valid,
    input logic            [WQ_IDX_W-1:0] wr_ins_idx,
    input mdn_cq_ins_t                    wr_ins,
    input logic            [WQ_DEPTH-1:0] wr_complete
);

  localparam int unsigned VALUE_MAX = 8;
  localparam int unsigned DRAIN_BOUND = 48;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_BOUND + 1);

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  reset_once :
  assume property (@(posedge clk) rst_n == started_q);

  // configuration chosen in reset and held
  mdn_timing_cfg_t cfg_q;
  mdn_sched_cfg_t  cfg_sched_q;
  logic            two_ranks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= cfg_pick;
      cfg_sched_q <= cfg_sched_pick;
      two_ranks_q <= cfg_two_ranks;
    end
  end

  cfg_range :
  assume property (@(posedge clk)
      (cfg_q.trcd <= VALUE_MAX) && (cfg_q.trp <= VALUE_MAX) && (cfg_q.tras <= VALUE_MAX) &&
      (cfg_q.trc <= VALUE_MAX) && (cfg_q.trtp <= VALUE_MAX) && (cfg_q.twr <= VALUE_MAX) &&
      (cfg_q.tccd_l <= VALUE_MAX) && (cfg_q.tccd_l_wr <= VALUE_MAX) &&
      (cfg_q.tccd_s <= VALUE_MAX) && (cfg_q.trrd_l <= VALUE_MAX) && (cfg_q.trrd_s <= VALUE_MAX) &&
      (cfg_q.twtr_l <= VALUE_MAX) && (cfg_q.twtr_s <= VALUE_MAX) && (cfg_q.tfaw <= VALUE_MAX) &&
      (cfg_q.trtw <= VALUE_MAX) && (cfg_q.trdrd_rank <= VALUE_MAX) &&
      (cfg_q.twrwr_rank <= VALUE_MAX) && (cfg_q.twrrd_rank <= VALUE_MAX) &&
      (cfg_q.trfc <= VALUE_MAX) && (cfg_q.trfcsb <= VALUE_MAX) && (cfg_q.trfm <= VALUE_MAX) &&
      (cfg_q.trfmsb <= VALUE_MAX) && (cfg_q.txp <= VALUE_MAX) && (cfg_q.txs <= VALUE_MAX) &&
      (cfg_q.tpd <= VALUE_MAX) && (cfg_q.tmrd <= VALUE_MAX) && (cfg_q.tmrw <= VALUE_MAX) &&
      (cfg_q.tzqcal <= VALUE_MAX) && (cfg_q.tzqlat <= VALUE_MAX) &&
      (cfg_q.twl >= TIME_W'(4)) && (cfg_q.trl >= TIME_W'(4)) && (cfg_q.twl <= VALUE_MAX) &&
      (cfg_q.trl <= VALUE_MAX) && (cfg_sched_q.page_policy != 2'd3));

  // ordering point: inserts into free entries, write data never becomes incomplete again
  logic [RQ_DEPTH-1:0] rq_free;
  logic [WQ_DEPTH-1:0] wr_queued_q;
  logic [WQ_DEPTH-1:0] wr_ready_q;
  logic                wr_pick_valid;
  logic [WQ_IDX_W-1:0] wr_pick_idx;

  rd_insert_free :
  assume property (@(posedge clk) !rd_ins_valid || rq_free[rd_ins_idx]);
  wr_insert_free :
  assume property (@(posedge clk) !wr_ins_valid || !wr_queued_q[wr_ins_idx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_queued_q <= '0;
      wr_ready_q  <= '0;
    end else begin
      for (int unsigned w = 0; w < WQ_DEPTH; w++) begin
        if (wr_ins_valid && (wr_ins_idx == WQ_IDX_W'(w))) begin
          wr_queued_q[w] <= 1'b1;
          wr_ready_q[w]  <= wr_complete[w];
        end else if (wr_pick_valid && (wr_pick_idx == WQ_IDX_W'(w))) begin
          wr_queued_q[w] <= 1'b0;
          wr_ready_q[w]  <= 1'b0;
        end else if (wr_queued_q[w] && wr_complete[w]) begin
          wr_ready_q[w] <= 1'b1;
        end
      end
    end
  end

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
  mdn_slot_t tim_row;
  mdn_slot_t tim_col;
  mdn_slot_t phy_row;
  mdn_slot_t phy_col;
  mdn_rtag_t phy_col_tag;
  logic init_gnt;
  logic ref_gnt;
  logic rh_gnt;
  logic pwr_gnt;
  logic upd_ack;
  logic [NUM_RANKS-1:0] rank_busy;
  logic sched_empty;
  logic turnaround;

  // maintenance sources, power-down and PHY updates are idle in this proof
  mdn_sched sched (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_sched               (cfg_sched_q),
      .cfg_two_ranks           (two_ranks_q),
      .cfg_sb_mode             (1'b0),
      .wbuf_cmdq_rd_ins_valid  (rd_ins_valid),
      .wbuf_cmdq_rd_ins_idx    (rd_ins_idx),
      .wbuf_cmdq_rd_ins        (rd_ins),
      .wbuf_cmdq_wr_ins_valid  (wr_ins_valid),
      .wbuf_cmdq_wr_ins_idx    (wr_ins_idx),
      .wbuf_cmdq_wr_ins        (wr_ins),
      .cmdq_wbuf_rq_free       (rq_free),
      .wbuf_cmdq_wr_ready      (wr_ready_q),
      .sched_wbuf_wr_pick_valid(wr_pick_valid),
      .sched_wbuf_wr_pick_idx  (wr_pick_idx),
      .sched_tim_row           (tim_row),
      .sched_tim_col           (tim_col),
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
      .sched_phy_row           (phy_row),
      .sched_phy_col           (phy_col),
      .sched_phy_col_tag       (phy_col_tag),
      .init_sched_req_valid    (1'b0),
      .init_sched_req          ('0),
      .sched_init_gnt          (init_gnt),
      .ref_sched_req_valid     (1'b0),
      .ref_sched_req           ('0),
      .ref_sched_lock          ('0),
      .sched_ref_gnt           (ref_gnt),
      .rh_sched_req_valid      (1'b0),
      .rh_sched_req            ('0),
      .rh_sched_lock           ('0),
      .sched_rh_gnt            (rh_gnt),
      .pwr_sched_req_valid     (1'b0),
      .pwr_sched_req           ('0),
      .pwr_sched_lock          ('0),
      .sched_pwr_gnt           (pwr_gnt),
      .pwr_sched_rank_asleep   ('0),
      .pwr_sched_quiesce       (1'b0),
      .phy_sched_phyupd_req    (1'b0),
      .sched_phy_phyupd_ack    (upd_ack),
      .sched_pwr_rank_busy     (rank_busy),
      .sched_pwr_empty         (sched_empty),
      .sched_evt_turnaround    (turnaround)
  );

  mdn_timing timing (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_timing        (cfg_q),
      .sched_tim_row     (tim_row),
      .sched_tim_col     (tim_col),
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

  // cycles in write mode with a write that can issue and no WR granted
  logic [DRAIN_W-1:0] drain_wait_q;
  logic               drain_waiting;

  assign drain_waiting = sched.mode_write_q & (|(sched.cmdq_entry_issuable[CQ_DEPTH-1:RQ_DEPTH])) &
                         ~wr_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= '0;
    end else if (!drain_waiting) begin
      drain_wait_q <= '0;
    end else if (drain_wait_q != '1) begin
      drain_wait_q <= drain_wait_q + 1'b1;
    end
  end

  drain_progress :
  assert property (@(posedge clk) !rst_n || (drain_wait_q < DRAIN_W'(DRAIN_BOUND)));

  write_mode_seen :
  cover property (@(posedge clk) rst_n && (drain_wait_q == DRAIN_W'(8)));

endmodule
