module tb
  import mdn_pkg::*;
;

  localparam int unsigned PHASES = 12;
  localparam int unsigned PHASE_CYCLES = 6000;
  localparam int unsigned NUM_ROW_KINDS = 14;
  localparam int unsigned NUM_COL_KINDS = 4;

  logic clk = 1'b0;
  logic rst_n;
  mdn_timing_cfg_t cfg;
  mdn_slot_t grant_row;
  mdn_slot_t grant_col;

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
  logic chk_violation;
  logic [63:0] chk_rule;

  int unsigned cycle;
  int unsigned issued[32];
  int unsigned resets;
  int unsigned seed;

  always #5 clk = ~clk;

  mdn_timing dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_timing        (cfg),
      .sched_tim_row     (grant_row),
      .sched_tim_col     (grant_col),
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

  mdn_cmd_checker reference (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_timing   (cfg),
      .cmd_row      (grant_row),
      .cmd_col      (grant_col),
      .chk_violation(chk_violation),
      .chk_rule     (chk_rule)
  );

  always @(negedge clk) begin
    if (rst_n && chk_violation) begin
      $fatal(1, "reference checker rule %h broken at cycle %0d: row %s col %s", chk_rule, cycle,
             grant_row.cmd.name(), grant_col.cmd.name());
    end
  end

  initial begin
    repeat (PHASES * PHASE_CYCLES + 20000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned bank_of(int unsigned r, int unsigned g, int unsigned a);
    return r * BANKS_PER_RANK + g * NUM_BA + a;
  endfunction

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

  function automatic logic row_ready(mdn_slot_t slot);
    int unsigned b;
    b = bank_of(int'(slot.rank), int'(slot.bg), int'(slot.bank));
    case (slot.cmd)
      CMD_ACT:   return act_ok[b];
      CMD_PREPB: return pre_ok[b];
      CMD_PREAB: return preab_ok[slot.rank];
      CMD_PRESB: return presb_ok[slot.rank][slot.bank];
      CMD_REFAB: return refab_ok[slot.rank];
      CMD_REFSB: return refsb_ok[slot.rank][slot.bank];
      CMD_RFMAB: return rfmab_ok[slot.rank];
      CMD_RFMSB: return rfmsb_ok[slot.rank][slot.bank];
      CMD_MRW:   return mrw_ok[slot.rank];
      CMD_MPC:   return mpc_ok[slot.rank];
      CMD_PDE:   return pde_ok[slot.rank];
      CMD_PDX:   return pdx_ok[slot.rank];
      CMD_SRE:   return sre_ok[slot.rank];
      CMD_SRX:   return srx_ok[slot.rank];
      default:   return 1'b0;
    endcase
  endfunction

  function automatic logic col_ready(mdn_slot_t slot);
    int unsigned b;
    b = bank_of(int'(slot.rank), int'(slot.bg), int'(slot.bank));
    case (slot.cmd)
      CMD_RD, CMD_RDA: return rd_ok[b];
      CMD_WR, CMD_WRA: return wr_ok[b];
      default: return 1'b0;
    endcase
  endfunction

  function automatic mdn_cmd_e row_kind(int unsigned pick);
    mdn_cmd_e kinds[NUM_ROW_KINDS];
    kinds = '{
        CMD_ACT,
        CMD_PREPB,
        CMD_PREAB,
        CMD_PRESB,
        CMD_REFAB,
        CMD_REFSB,
        CMD_RFMAB,
        CMD_RFMSB,
        CMD_MRW,
        CMD_MPC,
        CMD_PDE,
        CMD_PDX,
        CMD_SRE,
        CMD_SRX
    };
    return kinds[pick];
  endfunction

  function automatic mdn_cmd_e col_kind(int unsigned pick);
    mdn_cmd_e kinds[NUM_COL_KINDS];
    kinds = '{CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
    return kinds[pick];
  endfunction

  function automatic mdn_slot_t random_slot(mdn_cmd_e cmd);
    mdn_slot_t value;
    value = '0;
    value.cmd = cmd;
    value.rank = RANK_W'($urandom_range(NUM_RANKS - 1));
    value.bg = BG_W'($urandom_range(NUM_BG - 1));
    value.bank = BA_W'($urandom_range(NUM_BA - 1));
    return value;
  endfunction

  // weights of the row kinds, activates and precharges most often
  function automatic mdn_cmd_e weighted_row();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 36) return CMD_ACT;
    if (roll < 58) return CMD_PREPB;
    if (roll < 64) return CMD_PREAB;
    if (roll < 67) return CMD_PRESB;
    if (roll < 72) return CMD_REFAB;
    if (roll < 76) return CMD_REFSB;
    if (roll < 80) return CMD_RFMAB;
    if (roll < 82) return CMD_RFMSB;
    if (roll < 85) return CMD_MRW;
    if (roll < 87) return CMD_MPC;
    if (roll < 89) return CMD_PDE;
    if (roll < 93) return CMD_PDX;
    if (roll < 96) return CMD_SRE;
    return CMD_SRX;
  endfunction

  // random values, short ones mostly near the two-cycle floor
  function automatic mdn_timing_cfg_t random_cfg(int unsigned phase);
    mdn_timing_cfg_t value;
    int unsigned short_max;
    int unsigned long_max;
    short_max = (phase % 3 == 0) ? 4 : ((phase % 3 == 1) ? 12 : 40);
    long_max = (phase % 2 == 0) ? 12 : 120;
    value = '0;
    value.trcd = TIME_W'($urandom_range(short_max));
    value.trp = TIME_W'($urandom_range(short_max));
    value.tras = TIME_W'($urandom_range(short_max));
    value.trc = TIME_W'($urandom_range(short_max));
    value.trtp = TIME_W'($urandom_range(short_max));
    value.twr = TIME_W'($urandom_range(short_max));
    value.tccd_l = TIME_W'($urandom_range(short_max));
    value.tccd_l_wr = TIME_W'($urandom_range(short_max));
    value.tccd_s = TIME_W'($urandom_range(short_max));
    value.trrd_l = TIME_W'($urandom_range(short_max));
    value.trrd_s = TIME_W'($urandom_range(short_max));
    value.twtr_l = TIME_W'($urandom_range(short_max));
    value.twtr_s = TIME_W'($urandom_range(short_max));
    value.tfaw = TIME_W'($urandom_range(short_max));
    value.trtw = TIME_W'($urandom_range(short_max));
    value.trdrd_rank = TIME_W'($urandom_range(short_max));
    value.twrwr_rank = TIME_W'($urandom_range(short_max));
    value.twrrd_rank = TIME_W'($urandom_range(short_max));
    value.trfc = TLONG_W'($urandom_range(long_max));
    value.trfcsb = TLONG_W'($urandom_range(long_max));
    value.trfm = TLONG_W'($urandom_range(long_max));
    value.trfmsb = TLONG_W'($urandom_range(long_max));
    value.txp = TIME_W'($urandom_range(short_max));
    value.txs = TLONG_W'($urandom_range(long_max));
    value.tpd = TIME_W'($urandom_range(short_max));
    value.tmrd = TIME_W'($urandom_range(short_max));
    value.tmrw = TIME_W'($urandom_range(short_max));
    value.tzqcal = TLONG_W'($urandom_range(long_max));
    value.tzqlat = TIME_W'($urandom_range(short_max));
    value.trefi = '1;
    value.twl = TIME_W'(4);
    value.trl = TIME_W'(4);
    return value;
  endfunction

  // one scheduler pick: mostly a ready command, sometimes a blind one
  task automatic pick(output mdn_slot_t row, output mdn_slot_t col);
    mdn_slot_t candidate;
    row = '0;
    col = '0;

    for (int unsigned tries = 0; tries < 6; tries++) begin
      candidate = random_slot(weighted_row());
      if (row_ready(
              candidate
          ) && !(grant_row.cmd != CMD_NOP && grant_row.rank == candidate.rank) && !overlap(
              grant_col, candidate
          )) begin
        row = candidate;
        break;
      end
    end

    if ($urandom_range(3) != 0) begin
      for (int unsigned tries = 0; tries < 12; tries++) begin
        candidate = random_slot(col_kind($urandom_range(NUM_COL_KINDS - 1)));
        if (col_ready(
                candidate
            ) && (grant_col.cmd == CMD_NOP) && !overlap(
                grant_row, candidate
            ) && !overlap(
                row, candidate
            )) begin
          col = candidate;
          break;
        end
      end
    end
  endtask

  initial begin
    mdn_slot_t   next_row;
    mdn_slot_t   next_col;
    int unsigned total;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    cycle  = 0;
    resets = 0;
    foreach (issued[i]) issued[i] = 0;
    rst_n = 1'b0;
    grant_row = '0;
    grant_col = '0;
    cfg = random_cfg(0);

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      // values change only in reset
      rst_n = 1'b0;
      grant_row = '0;
      grant_col = '0;
      next_row = '0;
      next_col = '0;
      cfg = random_cfg(phase);
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      resets++;

      for (int unsigned n = 0; n < PHASE_CYCLES; n++) begin
        @(negedge clk);
        // reset in mid-stream now and then, a grant may be in flight
        if ($urandom_range(2999) == 0) begin
          rst_n = 1'b0;
          grant_row = '0;
          grant_col = '0;
          next_row = '0;
          next_col = '0;
          @(negedge clk);
          rst_n = 1'b1;
          resets++;
          continue;
        end
        // the pick of the last cycle is this cycle's registered grant
        grant_row = next_row;
        grant_col = next_col;
        if (grant_row.cmd != CMD_NOP) issued[grant_row.cmd]++;
        if (grant_col.cmd != CMD_NOP) issued[grant_col.cmd]++;
        pick(next_row, next_col);
      end
    end

    @(negedge clk);
    grant_row = '0;
    grant_col = '0;
    repeat (4) @(negedge clk);

    total = 0;
    for (int unsigned k = 1; k <= CMD_PDX; k++) begin
      if (k == CMD_MRR) continue;
      $display("%-6s issued %0d", mdn_cmd_e'(k), issued[k]);
      total += issued[k];
      if (issued[k] < 20) begin
        $fatal(1, "TEST FAILED: too few %s commands issued", mdn_cmd_e'(k));
      end
    end
    $display("%0d commands in %0d cycles, %0d resets, seed %0d", total, cycle, resets, seed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
