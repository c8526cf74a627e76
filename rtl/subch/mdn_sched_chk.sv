module mdn_sched_chk
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
#(
    parameter int unsigned DRAIN_BOUND = 2048
) (
    input logic clk,
    input logic rst_n,

    // verilator lint_off UNUSEDSIGNAL
    input mdn_slot_t                   grant_row_q,
    input mdn_slot_t                   grant_col_q,
    input logic        [ CQ_DEPTH-1:0] grant_cas_q,
    input logic                        sched_wbuf_wr_pick_valid,
    input logic        [ WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx,
    input logic                        sched_init_gnt,
    input logic                        sched_ref_gnt,
    input logic                        sched_rh_gnt,
    input logic                        sched_pwr_gnt,
    input logic                        sched_phy_phyupd_ack,
    input logic                        ref_sched_req_valid,
    input mdn_rowreq_t                 ref_sched_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NUM_RANKS-1:0] pwr_sched_rank_asleep,
    input logic                        pwr_sched_quiesce,
    input logic                        mode_write_q,
    input logic        [ WQ_DEPTH-1:0] cmdq_wr_issuable
);

  logic row_valid;
  logic col_valid;
  logic col_write;

  assign row_valid = grant_row_q.cmd != CMD_NOP;
  assign col_valid = grant_col_q.cmd != CMD_NOP;
  assign col_write = grant_col_q.cmd inside {CMD_WR, CMD_WRA};

  logic [NUM_BANKS-1:0] row_banks;
  logic [NUM_BANKS-1:0] col_banks;
  logic [NUM_BANKS-1:0] touch_prev_q;

  assign row_banks = touch_set(grant_row_q.cmd, grant_row_q.rank, grant_row_q.bg, grant_row_q.bank);
  assign col_banks = touch_set(grant_col_q.cmd, grant_col_q.rank, grant_col_q.bg, grant_col_q.bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) touch_prev_q <= '0;
    else touch_prev_q <= row_banks | col_banks;
  end

  // grant shape
  row_col_banks :
  assert property (@(posedge clk) disable iff (!rst_n) (row_banks & col_banks) == '0);
  col_is_column :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> is_column(grant_col_q.cmd));
  row_not_column :
  assert property (@(posedge clk) disable iff (!rst_n) !is_column(grant_row_q.cmd));
  wr_pick_with_wr :
  assert property (@(posedge clk) disable iff (!rst_n) sched_wbuf_wr_pick_valid == col_write);
  wr_pick_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_wbuf_wr_pick_valid |-> grant_cas_q[CQ_IDX_W'(RQ_DEPTH)+CQ_IDX_W'(sched_wbuf_wr_pick_idx)]);
  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sched_init_gnt, sched_ref_gnt, sched_rh_gnt, sched_pwr_gnt}
  ));
  source_has_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_init_gnt | sched_ref_gnt | sched_rh_gnt | sched_pwr_gnt) |-> row_valid);

  // one-cycle masks
  col_after_col :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |=> !col_valid);
  row_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |=> !(row_valid && grant_row_q.rank == $past(
      grant_row_q.rank
  )));
  bank_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((row_banks | col_banks) & touch_prev_q) == '0);

  // power-down and PHY update
  logic [NUM_RANKS-1:0] asleep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) asleep_q <= '0;
    else asleep_q <= pwr_sched_rank_asleep;
  end

  asleep_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    (row_valid && asleep_q[grant_row_q.rank]) |->
      (grant_row_q.cmd inside {CMD_PDX, CMD_SRX}));
  asleep_col :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> !asleep_q[grant_col_q.rank]);
  update_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_phy_phyupd_ack |-> (!row_valid && !col_valid));
  update_after_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sched_phy_phyupd_ack
  ) |-> $past(
      !(ref_sched_req_valid && ref_sched_req.forced)
  ));

  // write drain progress: in write mode or quiesce, a write issues within the bound
  localparam int unsigned DRAIN_W = $clog2(DRAIN_BOUND + 1);

  logic [DRAIN_W-1:0] drain_wait_q;
  logic               drain_waiting;

  assign drain_waiting = (mode_write_q | pwr_sched_quiesce) & (|cmdq_wr_issuable) & ~col_write;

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
  assert property (@(posedge clk) disable iff (!rst_n) drain_wait_q < DRAIN_W'(DRAIN_BOUND));

endmodule

bind mdn_sched mdn_sched_chk u_sched_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .grant_row_q             (grant_row_q),
    .grant_col_q             (grant_col_q),
    .grant_cas_q             (grant_cas_q),
    .sched_wbuf_wr_pick_valid(sched_wbuf_wr_pick_valid),
    .sched_wbuf_wr_pick_idx  (sched_wbuf_wr_pick_idx),
    .sched_init_gnt          (sched_init_gnt),
    .sched_ref_gnt           (sched_ref_gnt),
    .sched_rh_gnt            (sched_rh_gnt),
    .sched_pwr_gnt           (sched_pwr_gnt),
    .sched_phy_phyupd_ack    (sched_phy_phyupd_ack),
    .ref_sched_req_valid     (ref_sched_req_valid),
    .ref_sched_req           (ref_sched_req),
    .pwr_sched_rank_asleep   (pwr_sched_rank_asleep),
    .pwr_sched_quiesce       (pwr_sched_quiesce),
    .mode_write_q            (mode_write_q),
    .cmdq_wr_issuable        (cmdq_entry_issuable[CQ_DEPTH-1:RQ_DEPTH])
);
