module mdn_timing_chk
  import mdn_pkg::*;
(
    input logic                                        clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions sample the asynchronous reset to disable themselves
    input logic                                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input mdn_timing_cfg_t                             cfg_timing,
    input mdn_slot_t                                   sched_tim_row,
    input mdn_slot_t                                   sched_tim_col,
    input logic            [NUM_BANKS-1:0]             tim_sched_act_ok,
    input logic            [NUM_BANKS-1:0]             tim_sched_pre_ok,
    input logic            [NUM_BANKS-1:0]             tim_sched_rd_ok,
    input logic            [NUM_BANKS-1:0]             tim_sched_wr_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_preab_ok,
    input logic            [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_refab_ok,
    input logic            [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_rfmab_ok,
    input logic            [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_mrw_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_mpc_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_pde_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_pdx_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_sre_ok,
    input logic            [NUM_RANKS-1:0]             tim_sched_srx_ok,
    input logic            [NUM_BANKS-1:0]             bank_open_q,
    input logic            [   TIME_W-1:0]             load_trcd,
    input logic            [   TIME_W-1:0]             load_tras,
    input logic            [   TIME_W-1:0]             load_tfaw,
    input logic            [  TLONG_W-1:0]             load_trfc
);

  // rank-wide commands cover the rank, same-bank commands one bank index
  // verilator lint_off UNUSEDSIGNAL
  // rows, columns and payloads of the slots play no part in the overlap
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
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic is_column(mdn_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA) || (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction

  localparam logic [TIME_W-1:0] SHORT_ONE = 1;
  localparam logic [TIME_W-1:0] SHORT_TWO = 2;
  localparam logic [TLONG_W-1:0] LONG_ONE = 1;
  localparam logic [TLONG_W-1:0] LONG_TWO = 2;

  // programmed values
  // The ready bits see every grant but the last one, and the scheduler's
  // mask stands in for that one cycle. A value of 0 or 1 therefore adds
  // nothing beyond the mask, and any larger value loads its counter with
  // exactly two less.
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_timing.trcd <= SHORT_ONE) ? (load_trcd == '0) : (load_trcd + SHORT_TWO == cfg_timing.trcd));

  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_timing.tras <= SHORT_ONE) ? (load_tras == '0) : (load_tras + SHORT_TWO == cfg_timing.tras));

  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_timing.tfaw <= SHORT_ONE) ? (load_tfaw == '0) : (load_tfaw + SHORT_TWO == cfg_timing.tfaw));

  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_timing.trfc <= LONG_ONE) ? (load_trfc == '0) : (load_trfc + LONG_TWO == cfg_timing.trfc));

  // values are written only before init, while no command is granted
  assert property (@(posedge clk) disable iff (!rst_n) ##1 !$stable(
      cfg_timing
  ) |-> ((sched_tim_row.cmd == CMD_NOP) && (sched_tim_col.cmd == CMD_NOP)));

  // one-cycle mask kept by the scheduler
  assert property (@(posedge clk) disable iff (!rst_n) is_column(
      sched_tim_col.cmd
  ) |=> !is_column(
      sched_tim_col.cmd
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_tim_row.cmd != CMD_NOP) |=>
      ((sched_tim_row.cmd == CMD_NOP) || (sched_tim_row.rank != $past(
      sched_tim_row.rank
  ))));

  assert property (@(posedge clk) disable iff (!rst_n) ##1 !overlap(
      $past(sched_tim_row), sched_tim_col
  ));

  assert property (@(posedge clk) disable iff (!rst_n) ##1 !overlap(
      $past(sched_tim_col), sched_tim_row
  ));

  // row and column grants of one cycle share no bank
  assert property (@(posedge clk) disable iff (!rst_n) !overlap(sched_tim_row, sched_tim_col));

  // every grant had its ready bit in the cycle before
  for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
    localparam logic [RANK_W-1:0] RANK_ID = r;

    for (genvar g = 0; g < NUM_BG; g++) begin : g_group
      localparam logic [BG_W-1:0] GROUP_ID = g;

      for (genvar a = 0; a < NUM_BA; a++) begin : g_bank
        localparam logic [BA_W-1:0] BANK_ID = a;
        localparam int unsigned B = r * BANKS_PER_RANK + g * NUM_BA + a;
        logic row_here;
        logic col_here;
        assign row_here = (sched_tim_row.rank == RANK_ID) && (sched_tim_row.bg == GROUP_ID) &&
            (sched_tim_row.bank == BANK_ID);
        assign col_here = (sched_tim_col.rank == RANK_ID) && (sched_tim_col.bg == GROUP_ID) &&
            (sched_tim_col.bank == BANK_ID);

        assert property (@(posedge clk) disable iff (!rst_n)
          ##1 ((sched_tim_row.cmd == CMD_ACT) && row_here) |-> $past(
            tim_sched_act_ok[B]
        ));

        assert property (@(posedge clk) disable iff (!rst_n)
          ##1 ((sched_tim_row.cmd == CMD_PREPB) && row_here) |-> $past(
            tim_sched_pre_ok[B]
        ));

        assert property (@(posedge clk) disable iff (!rst_n)
          ##1 (((sched_tim_col.cmd == CMD_RD) || (sched_tim_col.cmd == CMD_RDA)) && col_here) |->
            $past(
            tim_sched_rd_ok[B]
        ));

        assert property (@(posedge clk) disable iff (!rst_n)
          ##1 (((sched_tim_col.cmd == CMD_WR) || (sched_tim_col.cmd == CMD_WRA)) && col_here) |->
            $past(
            tim_sched_wr_ok[B]
        ));

        // ready bits follow the bank state
        assert property (@(posedge clk) disable iff (!rst_n)
          (tim_sched_rd_ok[B] || tim_sched_wr_ok[B]) |-> bank_open_q[B]);

        assert property (@(posedge clk) disable iff (!rst_n)
          tim_sched_act_ok[B] |-> !bank_open_q[B]);
      end
    end

    for (genvar a = 0; a < NUM_BA; a++) begin : g_index
      localparam logic [BA_W-1:0] INDEX_ID = a;

      assert property (@(posedge clk) disable iff (!rst_n)
        ##1 ((sched_tim_row.cmd == CMD_PRESB) && (sched_tim_row.rank == RANK_ID) &&
             (sched_tim_row.bank == INDEX_ID)) |-> $past(
          tim_sched_presb_ok[r][a]
      ));

      assert property (@(posedge clk) disable iff (!rst_n)
        ##1 ((sched_tim_row.cmd == CMD_REFSB) && (sched_tim_row.rank == RANK_ID) &&
             (sched_tim_row.bank == INDEX_ID)) |-> $past(
          tim_sched_refsb_ok[r][a]
      ));

      assert property (@(posedge clk) disable iff (!rst_n)
        ##1 ((sched_tim_row.cmd == CMD_RFMSB) && (sched_tim_row.rank == RANK_ID) &&
             (sched_tim_row.bank == INDEX_ID)) |-> $past(
          tim_sched_rfmsb_ok[r][a]
      ));
    end

    logic rank_here;
    assign rank_here = sched_tim_row.rank == RANK_ID;

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_PREAB) && rank_here) |-> $past(
        tim_sched_preab_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_REFAB) && rank_here) |-> $past(
        tim_sched_refab_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_RFMAB) && rank_here) |-> $past(
        tim_sched_rfmab_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_MRW) && rank_here) |-> $past(
        tim_sched_mrw_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_MPC) && rank_here) |-> $past(
        tim_sched_mpc_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_PDE) && rank_here) |-> $past(
        tim_sched_pde_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_PDX) && rank_here) |-> $past(
        tim_sched_pdx_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_SRE) && rank_here) |-> $past(
        tim_sched_sre_ok[r]
    ));

    assert property (@(posedge clk) disable iff (!rst_n)
      ##1 ((sched_tim_row.cmd == CMD_SRX) && rank_here) |-> $past(
        tim_sched_srx_ok[r]
    ));

    // power states exclude each other
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {tim_sched_pde_ok[r], tim_sched_pdx_ok[r], tim_sched_srx_ok[r]}
    ));
  end

  // the scheduler never issues MRR, which has no ready bit
  assert property (@(posedge clk) disable iff (!rst_n) sched_tim_row.cmd != CMD_MRR);

  assert property (@(posedge clk) disable iff (!rst_n) (sched_tim_col.cmd == CMD_NOP) || is_column(
      sched_tim_col.cmd
  ));

endmodule

bind mdn_timing mdn_timing_chk timing_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timing        (cfg_timing),
    .sched_tim_row     (sched_tim_row),
    .sched_tim_col     (sched_tim_col),
    .tim_sched_act_ok  (tim_sched_act_ok),
    .tim_sched_pre_ok  (tim_sched_pre_ok),
    .tim_sched_rd_ok   (tim_sched_rd_ok),
    .tim_sched_wr_ok   (tim_sched_wr_ok),
    .tim_sched_preab_ok(tim_sched_preab_ok),
    .tim_sched_presb_ok(tim_sched_presb_ok),
    .tim_sched_refab_ok(tim_sched_refab_ok),
    .tim_sched_refsb_ok(tim_sched_refsb_ok),
    .tim_sched_rfmab_ok(tim_sched_rfmab_ok),
    .tim_sched_rfmsb_ok(tim_sched_rfmsb_ok),
    .tim_sched_mrw_ok  (tim_sched_mrw_ok),
    .tim_sched_mpc_ok  (tim_sched_mpc_ok),
    .tim_sched_pde_ok  (tim_sched_pde_ok),
    .tim_sched_pdx_ok  (tim_sched_pdx_ok),
    .tim_sched_sre_ok  (tim_sched_sre_ok),
    .tim_sched_srx_ok  (tim_sched_srx_ok),
    .bank_open_q       (bank_open_q),
    .load_trcd         (load_trcd),
    .load_tras         (load_tras),
    .load_tfaw         (load_tfaw),
    .load_trfc         (load_trfc)
);
