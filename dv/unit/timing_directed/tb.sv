module tb
  import mdn_pkg::*;
;

  typedef enum int unsigned {
    KIND_ACT,
    KIND_PRE,
    KIND_RD,
    KIND_WR,
    KIND_PREAB,
    KIND_PRESB,
    KIND_REFAB,
    KIND_REFSB,
    KIND_RFMAB,
    KIND_RFMSB,
    KIND_MRW,
    KIND_MPC,
    KIND_PDE,
    KIND_PDX,
    KIND_SRE,
    KIND_SRX
  } kind_e;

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
  int unsigned checks;
  int unsigned errors;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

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
      $fatal(1, "reference checker rule %h broken at cycle %0d", chk_rule, cycle);
    end
  end

  initial begin
    repeat (20000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  function automatic int unsigned bank_of(int unsigned r, int unsigned g, int unsigned a);
    return r * BANKS_PER_RANK + g * NUM_BA + a;
  endfunction

  function automatic logic ready(kind_e kind, int unsigned r, int unsigned g, int unsigned a);
    case (kind)
      KIND_ACT: return act_ok[bank_of(r, g, a)];
      KIND_PRE: return pre_ok[bank_of(r, g, a)];
      KIND_RD: return rd_ok[bank_of(r, g, a)];
      KIND_WR: return wr_ok[bank_of(r, g, a)];
      KIND_PREAB: return preab_ok[r];
      KIND_PRESB: return presb_ok[r][a];
      KIND_REFAB: return refab_ok[r];
      KIND_REFSB: return refsb_ok[r][a];
      KIND_RFMAB: return rfmab_ok[r];
      KIND_RFMSB: return rfmsb_ok[r][a];
      KIND_MRW: return mrw_ok[r];
      KIND_MPC: return mpc_ok[r];
      KIND_PDE: return pde_ok[r];
      KIND_PDX: return pdx_ok[r];
      KIND_SRE: return sre_ok[r];
      default: return srx_ok[r];
    endcase
  endfunction

  function automatic mdn_slot_t slot(mdn_cmd_e cmd, int unsigned r, int unsigned g, int unsigned a);
    mdn_slot_t value;
    value = '0;
    value.cmd = cmd;
    value.rank = RANK_W'(r);
    value.bg = BG_W'(g);
    value.bank = BA_W'(a);
    return value;
  endfunction

  function automatic kind_e kind_of(mdn_cmd_e cmd);
    case (cmd)
      CMD_ACT: return KIND_ACT;
      CMD_PREPB: return KIND_PRE;
      CMD_RD, CMD_RDA: return KIND_RD;
      CMD_WR, CMD_WRA: return KIND_WR;
      CMD_PREAB: return KIND_PREAB;
      CMD_PRESB: return KIND_PRESB;
      CMD_REFAB: return KIND_REFAB;
      CMD_REFSB: return KIND_REFSB;
      CMD_RFMAB: return KIND_RFMAB;
      CMD_RFMSB: return KIND_RFMSB;
      CMD_MRW: return KIND_MRW;
      CMD_MPC: return KIND_MPC;
      CMD_PDE: return KIND_PDE;
      CMD_PDX: return KIND_PDX;
      CMD_SRE: return KIND_SRE;
      default: return KIND_SRX;
    endcase
  endfunction

  function automatic logic is_column(mdn_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA) || (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction

  // the bench acts as the scheduler: a pick in cycle t is the grant in t+1
  task automatic step();
    @(negedge clk);
    grant_row = '0;
    grant_col = '0;
  endtask

  // wait until the command is ready (the mask is kept by leaving a gap),
  // then issue it and return its pick cycle
  task automatic issue(input mdn_cmd_e cmd, input int unsigned r, input int unsigned g,
                       input int unsigned a, output int unsigned pick);
    int unsigned waited;
    waited = 0;
    step();
    while (!ready(
        kind_of(cmd), r, g, a
    )) begin
      waited++;
      if (waited > 400) begin
        $fatal(1, "%s to rank %0d bg %0d bank %0d never became ready", cmd.name(), r, g, a);
      end
      step();
    end
    pick = cycle;
    step();
    if (is_column(cmd)) begin
      grant_col = slot(cmd, r, g, a);
    end else begin
      grant_row = slot(cmd, r, g, a);
    end
    step();
  endtask

  // the command picked in cycle first is followed by kind, which must be
  // refused for every pick cycle before first+distance and allowed at it
  task automatic expect_gap(input string name, input int unsigned first,
                            input int unsigned distance, input kind_e kind, input int unsigned r,
                            input int unsigned g, input int unsigned a);
    if (distance < 3) begin
      $fatal(1, "%s: a distance below three is covered by the mask alone", name);
    end
    if (cycle + 1 > first + distance) begin
      $fatal(1, "%s: bench fell behind", name);
    end
    while (cycle < first + distance) begin
      checks++;
      if (ready(kind, r, g, a)) begin
        errors++;
        $display("FAIL %s: %s ready %0d cycles after the first command, limit %0d", name,
                 kind.name(), cycle - first, distance);
      end
      step();
    end
    checks++;
    if (!ready(kind, r, g, a)) begin
      errors++;
      $display("FAIL %s: %s refused exactly %0d cycles after the first command", name, kind.name(),
               distance);
    end else begin
      $display("ok   %s: refused at %0d, allowed at %0d", name, distance - 1, distance);
    end
  endtask

  task automatic expect_state(input string name, input kind_e kind, input int unsigned r,
                              input int unsigned g, input int unsigned a, input logic value);
    checks++;
    if (ready(kind, r, g, a) !== value) begin
      errors++;
      $display("FAIL %s: %s ready is %b, expected %b", name, kind.name(), ready(kind, r, g, a),
               value);
    end else begin
      $display("ok   %s", name);
    end
  endtask

  // every value zero except those a case sets; reset between cases
  task automatic restart();
    rst_n = 1'b0;
    grant_row = '0;
    grant_col = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    step();
  endtask

  function automatic mdn_timing_cfg_t zero_cfg();
    mdn_timing_cfg_t value;
    value = '0;
    value.twl = TIME_W'(4);
    value.trl = TIME_W'(4);
    return value;
  endfunction

  localparam int unsigned B0 = 0;
  localparam int unsigned B1 = 1;
  localparam int unsigned G0 = 0;
  localparam int unsigned G1 = 1;
  localparam int unsigned R0 = 0;
  localparam int unsigned R1 = 1;

  initial begin
    int unsigned t0;
    int unsigned t1;
    int unsigned t2;
    int unsigned t3;
    int unsigned t4;

    cycle = 0;
    checks = 0;
    errors = 0;
    cfg = zero_cfg();
    rst_n = 1'b0;
    grant_row = '0;
    grant_col = '0;
    repeat (3) @(negedge clk);

    // bank constraints
    cfg = zero_cfg();
    cfg.trcd = 6;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    expect_gap("tRCD read", t0, 6, KIND_RD, R0, G0, B0);
    expect_state("tRCD write", KIND_WR, R0, G0, B0, 1'b1);

    cfg = zero_cfg();
    cfg.tras = 7;
    restart();
    issue(CMD_ACT, R0, G1, B1, t0);
    expect_gap("tRAS", t0, 7, KIND_PRE, R0, G1, B1);

    cfg = zero_cfg();
    cfg.trc = 9;
    restart();
    issue(CMD_ACT, R1, G0, B1, t0);
    issue(CMD_PREPB, R1, G0, B1, t1);
    expect_gap("tRC", t0, 9, KIND_ACT, R1, G0, B1);

    cfg = zero_cfg();
    cfg.trp = 5;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_PREPB, R0, G0, B0, t1);
    expect_gap("tRP after PREpb", t1, 5, KIND_ACT, R0, G0, B0);

    cfg = zero_cfg();
    cfg.trp = 6;
    restart();
    issue(CMD_ACT, R0, G1, B0, t0);
    issue(CMD_PREAB, R0, G0, B0, t1);
    expect_gap("tRP after PREab", t1, 6, KIND_ACT, R0, G1, B0);

    cfg = zero_cfg();
    cfg.trp = 4;
    restart();
    issue(CMD_ACT, R0, G1, B1, t0);
    issue(CMD_PRESB, R0, G0, B1, t1);
    expect_gap("tRP after PREsb", t1, 4, KIND_REFAB, R0, G0, B0);

    cfg = zero_cfg();
    cfg.trtp = 5;
    restart();
    issue(CMD_ACT, R0, G0, B1, t0);
    issue(CMD_RD, R0, G0, B1, t1);
    expect_gap("tRTP", t1, 5, KIND_PRE, R0, G0, B1);

    cfg = zero_cfg();
    cfg.twr = 11;
    restart();
    issue(CMD_ACT, R1, G1, B1, t0);
    issue(CMD_WR, R1, G1, B1, t1);
    expect_gap("tWR", t1, 11, KIND_PRE, R1, G1, B1);

    cfg = zero_cfg();
    cfg.twr = 8;
    restart();
    issue(CMD_ACT, R1, G1, B0, t0);
    issue(CMD_WR, R1, G1, B0, t1);
    expect_gap("tWR to PREab", t1, 8, KIND_PREAB, R1, G0, B0);

    // auto-precharge: PRE at the later of tRAS and tRTP, then tRP
    cfg = zero_cfg();
    cfg.tras = 9;
    cfg.trtp = 3;
    cfg.trp = 4;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_RDA, R0, G0, B0, t1);
    expect_state("RDA closes the bank", KIND_RD, R0, G0, B0, 1'b0);
    expect_gap("RDA held by tRAS", t0, 9 + 4, KIND_ACT, R0, G0, B0);

    cfg = zero_cfg();
    cfg.tras = 3;
    cfg.trtp = 6;
    cfg.trp = 5;
    restart();
    issue(CMD_ACT, R0, G0, B1, t0);
    issue(CMD_RDA, R0, G0, B1, t1);
    expect_gap("RDA held by tRTP", t1, 6 + 5, KIND_ACT, R0, G0, B1);

    cfg = zero_cfg();
    cfg.twr = 10;
    cfg.trp = 3;
    restart();
    issue(CMD_ACT, R1, G1, B0, t0);
    issue(CMD_WRA, R1, G1, B0, t1);
    expect_gap("WRA then REFab", t1, 10 + 3, KIND_REFAB, R1, G0, B0);

    // bank group and rank activate spacing
    cfg = zero_cfg();
    cfg.trrd_l = 6;
    restart();
    issue(CMD_ACT, R0, G1, B0, t0);
    expect_gap("tRRD_L", t0, 6, KIND_ACT, R0, G1, B1);

    cfg = zero_cfg();
    cfg.trrd_s = 4;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    expect_gap("tRRD_S", t0, 4, KIND_ACT, R0, G1, B1);
    expect_state("tRRD_S other rank", KIND_ACT, R1, G0, B0, 1'b1);

    cfg = zero_cfg();
    cfg.tfaw = 20;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_ACT, R0, G0, B1, t1);
    issue(CMD_ACT, R0, G1, B0, t2);
    issue(CMD_ACT, R0, G1, B1, t3);
    issue(CMD_PREAB, R0, G0, B0, t4);
    expect_gap("tFAW", t0, 20, KIND_ACT, R0, G0, B0);
    expect_state("tFAW other rank", KIND_ACT, R1, G0, B0, 1'b1);

    // column spacing
    cfg = zero_cfg();
    cfg.tccd_l = 5;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_ACT, R0, G0, B1, t0);
    issue(CMD_ACT, R0, G1, B0, t0);
    issue(CMD_RD, R0, G0, B0, t1);
    expect_gap("tCCD_L", t1, 5, KIND_RD, R0, G0, B1);
    expect_state("tCCD_L other group", KIND_RD, R0, G1, B0, 1'b1);

    cfg = zero_cfg();
    cfg.tccd_s = 3;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_ACT, R0, G1, B0, t0);
    issue(CMD_WR, R0, G0, B0, t1);
    expect_gap("tCCD_S write", t1, 3, KIND_WR, R0, G1, B0);
    issue(CMD_RD, R0, G0, B0, t1);
    expect_gap("tCCD_S read", t1, 3, KIND_RD, R0, G1, B0);

    cfg = zero_cfg();
    cfg.tccd_l_wr = 8;
    restart();
    issue(CMD_ACT, R1, G1, B0, t0);
    issue(CMD_ACT, R1, G1, B1, t0);
    issue(CMD_WR, R1, G1, B1, t1);
    expect_gap("tCCD_L_WR", t1, 8, KIND_WR, R1, G1, B0);

    cfg = zero_cfg();
    cfg.twtr_l = 9;
    restart();
    issue(CMD_ACT, R0, G1, B0, t0);
    issue(CMD_ACT, R0, G1, B1, t0);
    issue(CMD_WR, R0, G1, B0, t1);
    expect_gap("tWTR_L", t1, 9, KIND_RD, R0, G1, B1);

    cfg = zero_cfg();
    cfg.twtr_s = 7;
    restart();
    issue(CMD_ACT, R0, G1, B0, t0);
    issue(CMD_ACT, R0, G0, B1, t0);
    issue(CMD_WR, R0, G1, B0, t1);
    expect_gap("tWTR_S", t1, 7, KIND_RD, R0, G0, B1);

    // data bus
    cfg = zero_cfg();
    cfg.trtw = 6;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_ACT, R1, G0, B0, t0);
    issue(CMD_RD, R0, G0, B0, t1);
    expect_gap("tRTW other rank", t1, 6, KIND_WR, R1, G0, B0);

    cfg = zero_cfg();
    cfg.trdrd_rank = 4;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_ACT, R1, G0, B0, t0);
    issue(CMD_RD, R1, G0, B0, t1);
    expect_gap("tRDRD rank switch", t1, 4, KIND_RD, R0, G0, B0);

    cfg = zero_cfg();
    cfg.twrwr_rank = 5;
    restart();
    issue(CMD_ACT, R0, G1, B1, t0);
    issue(CMD_ACT, R1, G0, B0, t0);
    issue(CMD_WR, R0, G1, B1, t1);
    expect_gap("tWRWR rank switch", t1, 5, KIND_WR, R1, G0, B0);

    cfg = zero_cfg();
    cfg.twrrd_rank = 7;
    restart();
    issue(CMD_ACT, R0, G1, B1, t0);
    issue(CMD_ACT, R1, G0, B0, t0);
    issue(CMD_WR, R0, G1, B1, t1);
    expect_gap("tWRRD rank switch", t1, 7, KIND_RD, R1, G0, B0);
    expect_state("tWRRD same rank", KIND_RD, R0, G1, B1, 1'b1);

    // refresh and RFM
    cfg = zero_cfg();
    cfg.trfc = 40;
    restart();
    issue(CMD_REFAB, R1, G0, B0, t0);
    expect_gap("tRFC", t0, 40, KIND_ACT, R1, G1, B1);
    expect_state("tRFC other rank", KIND_ACT, R0, G1, B1, 1'b1);

    cfg = zero_cfg();
    cfg.trfcsb = 20;
    restart();
    issue(CMD_REFSB, R0, G0, B1, t0);
    expect_state("REFsb leaves other banks", KIND_ACT, R0, G0, B0, 1'b1);
    expect_gap("tRFCsb", t0, 20, KIND_ACT, R0, G1, B1);

    cfg = zero_cfg();
    cfg.trfm = 30;
    restart();
    issue(CMD_RFMAB, R0, G0, B0, t0);
    expect_gap("tRFM", t0, 30, KIND_MRW, R0, G0, B0);

    cfg = zero_cfg();
    cfg.trfmsb = 15;
    restart();
    issue(CMD_RFMSB, R1, G0, B0, t0);
    expect_gap("tRFMsb", t0, 15, KIND_REFSB, R1, G0, B0);

    // power-down and self-refresh
    cfg = zero_cfg();
    cfg.tpd = 5;
    restart();
    issue(CMD_PDE, R0, G0, B0, t0);
    expect_state("power-down blocks ACT", KIND_ACT, R0, G0, B0, 1'b0);
    expect_gap("tPD", t0, 5, KIND_PDX, R0, G0, B0);

    cfg = zero_cfg();
    cfg.txp = 5;
    restart();
    issue(CMD_PDE, R1, G0, B0, t0);
    issue(CMD_PDX, R1, G0, B0, t1);
    expect_gap("tXP", t1, 5, KIND_ACT, R1, G0, B1);

    cfg = zero_cfg();
    cfg.tpd = 6;
    cfg.txs = 50;
    restart();
    issue(CMD_SRE, R0, G0, B0, t0);
    expect_gap("self-refresh minimum", t0, 6, KIND_SRX, R0, G0, B0);
    issue(CMD_SRX, R0, G0, B0, t1);
    expect_gap("tXS", t1, 50, KIND_ACT, R0, G1, B0);

    // mode registers and ZQ
    cfg = zero_cfg();
    cfg.tmrd = 8;
    cfg.tmrw = 4;
    restart();
    issue(CMD_MRW, R0, G0, B0, t0);
    expect_gap("tMRW", t0, 4, KIND_MRW, R0, G0, B0);
    expect_gap("tMRD", t0, 8, KIND_ACT, R0, G0, B0);

    cfg = zero_cfg();
    cfg.tzqcal = 100;
    cfg.tzqlat = 9;
    restart();
    issue(CMD_MPC, R1, G0, B0, t0);
    expect_gap("tZQlat", t0, 9, KIND_REFAB, R1, G0, B0);
    expect_gap("tZQcal", t0, 100, KIND_MPC, R1, G0, B0);

    // bank state
    cfg = zero_cfg();
    restart();
    expect_state("column to a closed bank", KIND_RD, R0, G0, B0, 1'b0);
    issue(CMD_ACT, R0, G0, B0, t0);
    step();
    expect_state("ACT to an open bank", KIND_ACT, R0, G0, B0, 1'b0);
    expect_state("REFab with an open bank", KIND_REFAB, R0, G0, B0, 1'b0);
    expect_state("REFsb with its bank open", KIND_REFSB, R0, G1, B0, 1'b0);
    expect_state("REFsb of another bank", KIND_REFSB, R0, G0, B1, 1'b1);
    expect_state("SRE with an open bank", KIND_SRE, R0, G0, B0, 1'b0);
    expect_state("power-down with an open bank", KIND_PDE, R0, G0, B0, 1'b1);
    issue(CMD_WRA, R0, G0, B0, t1);
    step();
    expect_state("WRA closes the bank", KIND_WR, R0, G0, B0, 1'b0);
    expect_state("REFab after WRA", KIND_REFAB, R0, G0, B0, 1'b1);

    // reset in mid-stream clears the bank state and every counter
    cfg = zero_cfg();
    cfg.trc = 40;
    cfg.trfc = 60;
    restart();
    issue(CMD_ACT, R0, G0, B0, t0);
    issue(CMD_REFAB, R1, G0, B0, t1);
    expect_state("ACT held before reset", KIND_ACT, R0, G0, B0, 1'b0);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_state("nothing ready in the first cycle after reset", KIND_ACT, R1, G1, B1, 1'b0);
    step();
    expect_state("bank closed after reset", KIND_RD, R0, G0, B0, 1'b0);
    expect_state("tRC cleared by reset", KIND_ACT, R0, G0, B0, 1'b1);
    expect_state("tRFC cleared by reset", KIND_ACT, R1, G1, B1, 1'b1);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
