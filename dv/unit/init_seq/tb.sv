module tb;
  import mdn_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam logic [15:0] ZQ_START = 16'h0005;
  localparam logic [15:0] ZQ_LATCH = 16'h0004;

  typedef struct {
    mdn_cmd_e    cmd;
    int unsigned rank;
    logic [15:0] payload;
    int unsigned min_gap;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n;
  mdn_init_cfg_t cfg_init;
  logic cfg_two_ranks;
  logic [TLONG_W-1:0] cfg_tzqcal;
  logic [TIME_W-1:0] cfg_tzqlat;
  logic regs_init_start;
  logic init_regs_busy;
  logic init_regs_done;
  logic [MRW_IDX_W-1:0] init_regs_mrw_idx;
  mdn_mrw_entry_t regs_init_mrw_entry;
  logic [NUM_SUBCH-1:0] init_sched_req_valid;
  mdn_rowreq_t [NUM_SUBCH-1:0] init_sched_req;
  logic [NUM_SUBCH-1:0] sched_init_gnt;
  logic [NUM_SUBCH-1:0] init_phy_dram_rst_n;
  logic [NUM_SUBCH-1:0] init_phy_init_start;
  logic [NUM_SUBCH-1:0] phy_init_complete;
  logic init_host_open;

  mdn_mrw_entry_t mrw_list[MRW_LIST_DEPTH];
  expect_t expected[$];
  expect_t issued[NUM_SUBCH][$];
  int unsigned issued_cycle[NUM_SUBCH][$];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned gnt_prob = 2;
  int unsigned complete_cycle;
  int unsigned release_cycle;
  int unsigned first_valid_cycle;
  bit released;
  bit first_valid_seen;
  int unsigned phy_delay[NUM_SUBCH];

  always #5 clk = ~clk;

  mdn_init_seq dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_init            (cfg_init),
      .cfg_two_ranks       (cfg_two_ranks),
      .cfg_tzqcal          (cfg_tzqcal),
      .cfg_tzqlat          (cfg_tzqlat),
      .regs_init_start     (regs_init_start),
      .init_regs_busy      (init_regs_busy),
      .init_regs_done      (init_regs_done),
      .init_regs_mrw_idx   (init_regs_mrw_idx),
      .regs_init_mrw_entry (regs_init_mrw_entry),
      .init_sched_req_valid(init_sched_req_valid),
      .init_sched_req      (init_sched_req),
      .sched_init_gnt      (sched_init_gnt),
      .init_phy_dram_rst_n (init_phy_dram_rst_n),
      .init_phy_init_start (init_phy_init_start),
      .phy_init_complete   (phy_init_complete),
      .init_host_open      (init_host_open)
  );

  assign regs_init_mrw_entry = mrw_list[init_regs_mrw_idx];

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endtask

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) cycle++;

  // scheduler model: one registered grant per request, after a random delay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_init_gnt <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        sched_init_gnt[s] <= init_sched_req_valid[s] && !sched_init_gnt[s] &&
                             (($urandom % gnt_prob) == 0);
      end
    end
  end

  // phy model: complete is a level some cycles after init start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_init_complete <= '0;
    end else begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (init_phy_init_start[s] && !phy_init_complete[s]) begin
          if (phy_delay[s] == 0) phy_init_complete[s] <= 1'b1;
          else phy_delay[s] <= phy_delay[s] - 1;
        end
      end
    end
  end

  // monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (sched_init_gnt[s]) begin
          expect_t e;
          e.cmd = init_sched_req[s].cmd;
          e.rank = int'(init_sched_req[s].rank);
          e.payload = init_sched_req[s].payload;
          e.min_gap = 0;
          issued[s].push_back(e);
          issued_cycle[s].push_back(cycle);
          check(init_sched_req_valid[s], "grant without request");
        end
        check(init_phy_dram_rst_n[s] == init_phy_dram_rst_n[0],
              "dram reset differs per subchannel");
      end
      if (!released && init_phy_dram_rst_n[0]) begin
        released = 1'b1;
        release_cycle = cycle;
      end
      if (!first_valid_seen && (init_sched_req_valid != '0)) begin
        first_valid_seen  = 1'b1;
        first_valid_cycle = cycle;
      end
      if (phy_init_complete == '1 && complete_cycle == 0) complete_cycle = cycle;
      check(init_host_open == init_regs_done, "host open differs from done");
      if (init_sched_req_valid != '0) begin
        check(init_phy_dram_rst_n == '1, "request while dram reset asserted");
      end
    end
  end

  task automatic core_reset();
    rst_n = 1'b0;
    regs_init_start = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(init_phy_dram_rst_n == '0, "dram reset not asserted in core reset");
    check(init_sched_req_valid == '0, "request in core reset");
    check(!init_regs_busy && !init_regs_done, "busy or done in core reset");
    rst_n = 1'b1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      issued[s].delete();
      issued_cycle[s].delete();
    end
    expected.delete();
    released = 1'b0;
    first_valid_seen = 1'b0;
    complete_cycle = 0;
  endtask

  function automatic mdn_mrw_entry_t make_entry(mdn_mrw_kind_e kind, logic [15:0] payload);
    mdn_mrw_entry_t e;
    e = '0;
    e.kind = kind;
    e.payload = payload;
    return e;
  endfunction

  // expected command order, written from the init sequence description
  task automatic build_expected();
    int unsigned ranks;
    int unsigned gap;
    ranks = cfg_two_ranks ? 2 : 1;
    expected.delete();
    for (int unsigned r = 0; r < ranks; r++) begin
      gap = 0;
      for (int unsigned i = 0; i < MRW_LIST_DEPTH && i < cfg_init.mrw_count; i++) begin
        expect_t e;
        if (mrw_list[i].kind == MRW_KIND_END) break;
        if (mrw_list[i].kind == MRW_KIND_WAIT) begin
          gap += int'(mrw_list[i].payload);
          continue;
        end
        e.cmd = (mrw_list[i].kind == MRW_KIND_MPC) ? CMD_MPC : CMD_MRW;
        e.rank = r;
        e.payload = mrw_list[i].payload;
        e.min_gap = gap;
        gap = 0;
        expected.push_back(e);
      end
    end
    if (cfg_init.zq_en) begin
      for (int unsigned r = 0; r < ranks; r++) begin
        expect_t e;
        e.cmd = CMD_MPC;
        e.rank = r;
        e.payload = ZQ_START;
        e.min_gap = (r == 0) ? 0 : int'(cfg_tzqlat);
        expected.push_back(e);
        e.payload = ZQ_LATCH;
        e.min_gap = int'(cfg_tzqcal);
        expected.push_back(e);
      end
    end
  endtask

  task automatic run_init(input string name);
    int unsigned start_cycle;
    build_expected();
    for (int s = 0; s < NUM_SUBCH; s++) phy_delay[s] = 1 + ($urandom % 20);
    @(negedge clk);
    check(!init_regs_busy && !init_regs_done, {name, ": not in configuration state"});
    check(init_phy_dram_rst_n == '0, {name, ": dram reset released before start"});
    regs_init_start = 1'b1;
    @(negedge clk);
    regs_init_start = 1'b0;
    start_cycle = cycle;
    check(init_regs_busy, {name, ": not busy after start"});
    while (!init_regs_done) begin
      @(negedge clk);
      check(init_regs_busy || init_regs_done, {name, ": neither busy nor done"});
      check(cycle - start_cycle < 100000, {name, ": sequence too long"});
      if (cycle - start_cycle >= 100000) break;
    end
    repeat (5) @(negedge clk);
    check(init_host_open, {name, ": host not open"});
    check(released, {name, ": dram reset not released"});
    check(release_cycle >= complete_cycle + int'(cfg_init.reset_hold), $sformatf(
          "%s: dram reset released %0d cycles after phy init, hold %0d",
          name,
          release_cycle - complete_cycle,
          cfg_init.reset_hold
          ));
    if (expected.size() != 0) begin
      check(first_valid_cycle >= release_cycle + int'(cfg_init.reset_wait), $sformatf(
            "%s: first command %0d cycles after release, wait %0d",
            name,
            first_valid_cycle - release_cycle,
            cfg_init.reset_wait
            ));
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      check(issued[s].size() == expected.size(), $sformatf(
            "%s: subchannel %0d issued %0d commands, expected %0d",
            name,
            s,
            issued[s].size(),
            expected.size()
            ));
      for (int i = 0; i < expected.size() && i < issued[s].size(); i++) begin
        check(
            issued[s][i].cmd == expected[i].cmd && issued[s][i].rank == expected[i].rank &&
              issued[s][i].payload == expected[i].payload,
            $sformatf(
            "%s: subchannel %0d command %0d is %s rank %0d payload %h, expected %s rank %0d payload %h",
            name,
            s,
            i,
            issued[s][i].cmd.name(),
            issued[s][i].rank,
            issued[s][i].payload,
            expected[i].cmd.name(),
            expected[i].rank,
            expected[i].payload
            ));
        if (i > 0) begin
          check(issued_cycle[s][i] - issued_cycle[s][i-1] > expected[i].min_gap, $sformatf(
                "%s: subchannel %0d command %0d gap %0d, wait %0d",
                name,
                s,
                i,
                issued_cycle[s][i] - issued_cycle[s][i-1],
                expected[i].min_gap
                ));
        end
      end
    end
    $display("%s: %0d commands per subchannel", name, expected.size());
  endtask

  initial begin
    cfg_init = '0;
    cfg_two_ranks = 1'b0;
    cfg_tzqcal = '0;
    cfg_tzqlat = TIME_W'(18);
    regs_init_start = 1'b0;
    for (int i = 0; i < MRW_LIST_DEPTH; i++) mrw_list[i] = make_entry(MRW_KIND_END, 16'h0);
    core_reset();

    // short list, one rank
    mrw_list[0] = make_entry(MRW_KIND_MRW, 16'h0d12);
    mrw_list[1] = make_entry(MRW_KIND_MPC, 16'h0081);
    mrw_list[2] = make_entry(MRW_KIND_WAIT, 16'd40);
    mrw_list[3] = make_entry(MRW_KIND_MRW, 16'h0208);
    mrw_list[4] = make_entry(MRW_KIND_MRW, 16'h0300);
    cfg_init.reset_hold = 20'd30;
    cfg_init.reset_wait = 20'd50;
    cfg_init.mrw_count = 7'd5;
    cfg_init.zq_en = 1'b1;
    cfg_tzqcal = TLONG_W'(64);
    run_init("one rank");

    // a start after done is ignored
    regs_init_start = 1'b1;
    @(negedge clk);
    regs_init_start = 1'b0;
    repeat (20) @(negedge clk);
    check(init_regs_done && !init_regs_busy, "start after done restarted the sequence");
    check(init_sched_req_valid == '0, "request after done");

    // two ranks, the end entry stops the list before the count
    core_reset();
    mrw_list[2] = make_entry(MRW_KIND_WAIT, 16'd3);
    mrw_list[5] = make_entry(MRW_KIND_MPC, 16'h001f);
    mrw_list[6] = make_entry(MRW_KIND_END, 16'hffff);
    mrw_list[7] = make_entry(MRW_KIND_MRW, 16'hdead);
    cfg_two_ranks = 1'b1;
    cfg_init.mrw_count = 7'd64;
    cfg_init.reset_hold = 20'd0;
    cfg_init.reset_wait = 20'd1;
    cfg_tzqcal = TLONG_W'(200);
    cfg_tzqlat = TIME_W'(1);
    gnt_prob = 4;
    run_init("two ranks, end entry");

    // empty list without calibration
    core_reset();
    cfg_init.mrw_count = 7'd0;
    cfg_init.zq_en = 1'b0;
    run_init("empty list");

    // full list of random commands, count past the depth
    core_reset();
    for (int i = 0; i < MRW_LIST_DEPTH; i++) begin
      mrw_list[i] = make_entry(($urandom % 3 == 0) ? MRW_KIND_MPC : MRW_KIND_MRW, 16'($urandom));
    end
    mrw_list[10] = make_entry(MRW_KIND_WAIT, 16'd0);
    mrw_list[20] = make_entry(MRW_KIND_WAIT, 16'd17);
    cfg_init.mrw_count = 7'd100;
    cfg_init.zq_en = 1'b1;
    cfg_init.reset_hold = 20'd7;
    cfg_init.reset_wait = 20'd9;
    gnt_prob = 1;
    run_init("full list");

    // count exactly the depth, one rank
    core_reset();
    cfg_two_ranks = 1'b0;
    cfg_init.mrw_count = 7'd64;
    gnt_prob = 3;
    run_init("count of the depth");

    // core reset in mid-sequence, then a clean run
    core_reset();
    cfg_two_ranks = 1'b1;
    cfg_init.mrw_count = 7'd30;
    build_expected();
    for (int s = 0; s < NUM_SUBCH; s++) phy_delay[s] = 3;
    @(negedge clk);
    regs_init_start = 1'b1;
    @(negedge clk);
    regs_init_start = 1'b0;
    while (issued[0].size() < 10) @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    check(init_phy_dram_rst_n == '0, "dram reset not asserted at once by core reset");
    check(init_sched_req_valid == '0, "request survives core reset");
    check(!init_regs_busy && !init_regs_done, "state survives core reset");
    core_reset();
    run_init("after reset in mid-sequence");

    // start in the first cycle after the core reset ends
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    regs_init_start = 1'b1;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      issued[s].delete();
      issued_cycle[s].delete();
    end
    released = 1'b0;
    first_valid_seen = 1'b0;
    complete_cycle = 0;
    build_expected();
    @(negedge clk);
    regs_init_start = 1'b0;
    check(init_regs_busy, "start in the first cycle after reset was lost");
    while (!init_regs_done) @(negedge clk);
    repeat (3) @(negedge clk);
    check(issued[0].size() == expected.size() && issued[1].size() == expected.size(),
          "start in the first cycle after reset: wrong command count");

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
