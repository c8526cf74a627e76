module mdn_cmd_timing_fv
  import mdn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  mdn_timing_cfg_t cfg_pick,
  input  mdn_slot_t       row_pick,
  input  mdn_slot_t       col_pick
);

  localparam int unsigned VALUE_MAX = 8;

  // reset in the first cycle, and in any later one the solver chooses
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
        (cfg_q.tzqcal <= VALUE_MAX) && (cfg_q.tzqlat <= VALUE_MAX);
  end

  cfg_range: assume property (@(posedge clk) cfg_small);

  // ready bits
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

  // generator: any command the ready bits and the one-cycle mask allow
  mdn_slot_t grant_row_q;
  mdn_slot_t grant_col_q;
  mdn_slot_t pick_row;
  mdn_slot_t pick_col;
  mdn_slot_t issue_row;
  mdn_slot_t issue_col;

  // rank-wide commands cover the rank, same-bank commands one bank index
  function automatic logic overlap(mdn_slot_t first, mdn_slot_t second);
    logic first_wide;
    logic second_wide;
    logic first_index;
    logic second_index;
    first_wide = !(first.cmd inside {CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA,
                                     CMD_PRESB, CMD_REFSB, CMD_RFMSB});
    second_wide = !(second.cmd inside {CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA,
                                       CMD_PRESB, CMD_REFSB, CMD_RFMSB});
    first_index = first.cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB};
    second_index = second.cmd inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB};
    return (first.cmd != CMD_NOP) && (second.cmd != CMD_NOP) && (first.rank == second.rank) &&
        (first_wide || second_wide ||
         ((first.bank == second.bank) && (first_index || second_index || (first.bg == second.bg))));
  endfunction

  logic row_ready;
  logic col_ready;
  logic row_masked;
  logic col_masked;

  always_comb begin
    int unsigned idx;

    pick_row = '0;
    pick_row.cmd = row_pick.cmd;
    pick_row.rank = row_pick.rank;
    pick_row.bg = row_pick.bg;
    pick_row.bank = row_pick.bank;
    pick_col = '0;
    pick_col.cmd = col_pick.cmd;
    pick_col.rank = col_pick.rank;
    pick_col.bg = col_pick.bg;
    pick_col.bank = col_pick.bank;

    idx = int'(pick_row.rank) * BANKS_PER_RANK + int'(pick_row.bg) * NUM_BA + int'(pick_row.bank);
    case (pick_row.cmd)
      CMD_ACT: row_ready = act_ok[idx];
      CMD_PREPB: row_ready = pre_ok[idx];
      CMD_PREAB: row_ready = preab_ok[pick_row.rank];
      CMD_PRESB: row_ready = presb_ok[pick_row.rank][pick_row.bank];
      CMD_REFAB: row_ready = refab_ok[pick_row.rank];
      CMD_REFSB: row_ready = refsb_ok[pick_row.rank][pick_row.bank];
      CMD_RFMAB: row_ready = rfmab_ok[pick_row.rank];
      CMD_RFMSB: row_ready = rfmsb_ok[pick_row.rank][pick_row.bank];
      CMD_MRW: row_ready = mrw_ok[pick_row.rank];
      CMD_MPC: row_ready = mpc_ok[pick_row.rank];
      CMD_PDE: row_ready = pde_ok[pick_row.rank];
      CMD_PDX: row_ready = pdx_ok[pick_row.rank];
      CMD_SRE: row_ready = sre_ok[pick_row.rank];
      CMD_SRX: row_ready = srx_ok[pick_row.rank];
      default: row_ready = 1'b0;
    endcase

    idx = int'(pick_col.rank) * BANKS_PER_RANK + int'(pick_col.bg) * NUM_BA + int'(pick_col.bank);
    case (pick_col.cmd)
      CMD_RD, CMD_RDA: col_ready = rd_ok[idx];
      CMD_WR, CMD_WRA: col_ready = wr_ok[idx];
      default: col_ready = 1'b0;
    endcase

    // one-cycle mask against the previous grant
    row_masked = ((grant_row_q.cmd != CMD_NOP) && (grant_row_q.rank == pick_row.rank)) ||
        overlap(grant_col_q, pick_row);
    col_masked = (grant_col_q.cmd != CMD_NOP) || overlap(grant_row_q, pick_col);

    issue_row = (row_ready && !row_masked) ? pick_row : '0;
    // the row and column picks of one cycle never share a bank
    issue_col = (col_ready && !col_masked && !overlap(issue_row, pick_col)) ? pick_col : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_row_q <= '0;
      grant_col_q <= '0;
    end else begin
      grant_row_q <= issue_row;
      grant_col_q <= issue_col;
    end
  end

  mdn_timing timing (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timing        (cfg_q),
    .sched_tim_row     (grant_row_q),
    .sched_tim_col     (grant_col_q),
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

  logic        chk_violation;
  logic [63:0] chk_rule;

  mdn_cmd_checker reference (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_timing   (cfg_q),
    .cmd_row      (grant_row_q),
    .cmd_col      (grant_col_q),
    .chk_violation(chk_violation),
    .chk_rule     (chk_rule)
  );

`ifdef MDN_TIMING_INDUCTION
  mdn_cmd_timing_inv invariants (
    .clk  (clk),
    .rst_n(rst_n)
  );
`endif

  no_violation: assert property (@(posedge clk) disable iff (!rst_n) !chk_violation);

  // reachability
  cover_faw: cover property (@(posedge clk) disable iff (!rst_n)
      (grant_row_q.cmd == CMD_ACT) && (reference.rank_act_age_q[grant_row_q.rank][3] != '1));
  cover_auto_act: cover property (@(posedge clk) disable iff (!rst_n)
      (grant_row_q.cmd == CMD_ACT) && (reference.bank_pre_age_q[0] != '1) && (reference.bank_rd_age_q[0] != '1));
  cover_refsb: cover property (@(posedge clk) disable iff (!rst_n) grant_row_q.cmd == CMD_REFSB);
  cover_srx: cover property (@(posedge clk) disable iff (!rst_n) grant_row_q.cmd == CMD_SRX);
  cover_rank_switch: cover property (@(posedge clk) disable iff (!rst_n)
      (grant_col_q.cmd == CMD_WR) && (reference.rank_rd_age_q[~grant_col_q.rank] < 4'd5));

endmodule
