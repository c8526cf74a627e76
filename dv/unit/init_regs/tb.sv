module tb;
  import mdn_pkg::*;

  localparam logic [11:0] INIT_CTRL = 12'h010;
  localparam logic [11:0] INIT_STATUS = 12'h014;
  localparam logic [11:0] TIM_LAT = 12'h118;
  localparam logic [11:0] TIM_LONG = 12'h124;
  localparam logic [11:0] MAP_CTRL = 12'h164;
  localparam logic [11:0] INIT_CFG = 12'h188;
  localparam logic [11:0] INIT_HOLD = 12'h18C;
  localparam logic [11:0] INIT_WAIT = 12'h190;
  localparam logic [11:0] MRW_LIST = 12'h800;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned release_cycle;
  int unsigned complete_cycle;
  int unsigned first_cmd_cycle;

  logic [31:0] list[64];

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  mdn_apb_if apb (.clk(clk));

  mdn_regs_tb_harness h (
      .clk     (clk),
      .rst_n   (rst_n),
      .preset_n(preset_n),
      .apb     (apb)
  );

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("check failed at cycle %0d: %s", cycle, what);
      if (errors > 30) $fatal(1, "too many errors");
    end
  endtask

  // phy handshake and dram reset as seen on the port
  always @(posedge clk) begin
    if (!rst_n) begin
      release_cycle   = 0;
      complete_cycle  = 0;
      first_cmd_cycle = 0;
    end else begin
      if (complete_cycle == 0 && h.phy_init_complete == '1) complete_cycle = cycle;
      if (release_cycle == 0 && h.init_phy_dram_rst_n == '1) release_cycle = cycle;
      if (first_cmd_cycle == 0 && h.init_sched_req_valid != '0) first_cmd_cycle = cycle;
      if (h.init_sched_req_valid != '0) begin
        check(h.init_phy_dram_rst_n == '1, "command while the dram is in reset");
      end
      check(h.init_phy_dram_rst_n[0] == h.init_phy_dram_rst_n[1], "dram resets differ");
      check(h.init_host_open == (h.init_regs_done), "host open before done");
    end
  end

  task automatic write(input logic [11:0] addr, input logic [31:0] value, input bit exp_err,
                       input string what);
    bit err;
    apb.write(addr, value, err);
    check(err == exp_err, $sformatf("%s: write %03h = %08h err %0d", what, addr, value, err));
  endtask

  task automatic core_reset();
    apb.idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned s = 0; s < 2; s++) h.issued[s].delete();
  endtask

  function automatic logic [31:0] entry(mdn_mrw_kind_e kind, logic [15:0] payload);
    return (32'(kind) << 30) | (32'($urandom % 16384) << 16) | 32'(payload);
  endfunction

  task automatic run(input string name, input bit two_ranks, input bit zq_en,
                     input int unsigned count, input int unsigned hold,
                     input int unsigned wait_cycles, input int unsigned tzqcal,
                     input int unsigned tzqlat);
    logic [31:0] rdata;
    bit err;
    mdn_rowreq_t expected[$];
    int unsigned ranks;

    // program through the bus in the configuration state
    write(MAP_CTRL, 32'(two_ranks), 1'b0, name);
    write(INIT_HOLD, hold, 1'b0, name);
    write(INIT_WAIT, wait_cycles, 1'b0, name);
    write(TIM_LONG, (tzqcal << 16) | 32'd183, 1'b0, name);
    write(TIM_LAT, (tzqlat << 16) | 32'h0A0A, 1'b0, name);
    write(INIT_CFG, (32'(zq_en) << 8) | count, 1'b0, name);
    foreach (list[i]) write(MRW_LIST + 12'(4 * i), list[i], 1'b0, name);
    apb.read(INIT_STATUS, rdata, err);
    check(rdata == 0, {name, ": not in CONFIG"});
    check(h.init_phy_dram_rst_n == '0, {name, ": dram reset released before start"});

    // expected commands, from the list as written
    ranks = two_ranks ? 2 : 1;
    for (int unsigned r = 0; r < ranks; r++) begin
      for (int unsigned i = 0; i < count; i++) begin
        mdn_rowreq_t q;
        if (list[i][31:30] == 2'd3) break;
        if (list[i][31:30] == 2'd2) continue;
        q = '0;
        q.cmd = (list[i][31:30] == 2'd1) ? CMD_MPC : CMD_MRW;
        q.rank = RANK_W'(r);
        q.payload = list[i][15:0];
        expected.push_back(q);
      end
    end
    for (int unsigned r = 0; r < ranks && zq_en; r++) begin
      mdn_rowreq_t q;
      q = '0;
      q.cmd = CMD_MPC;
      q.rank = RANK_W'(r);
      q.payload = 16'h0005;
      expected.push_back(q);
      q.payload = 16'h0004;
      expected.push_back(q);
    end

    write(INIT_CTRL, 32'd1, 1'b0, name);
    apb.read(INIT_STATUS, rdata, err);
    check(rdata == 1 || (rdata == 2 && expected.size() == 0), {name, ": not RUNNING after start"});
    if (rdata == 1) begin
      write(INIT_HOLD, 32'd9, 1'b1, {name, ": static write while running"});
      write(MRW_LIST, 32'h0, 1'b1, {name, ": list write while running"});
      write(INIT_CTRL, 32'd1, 1'b1, {name, ": start while running"});
      write(12'h1C8, 32'd77, 1'b0, {name, ": dynamic write while running"});
    end
    for (int i = 0; i < 20000; i++) begin
      apb.read(INIT_STATUS, rdata, err);
      if (rdata == 2) break;
    end
    check(rdata == 2, {name, ": init did not finish"});
    check(h.init_host_open, {name, ": host not open"});
    check(release_cycle >= complete_cycle + hold, $sformatf(
          "%s: dram reset released %0d after phy init", name, release_cycle - complete_cycle));
    if (expected.size() != 0) begin
      check(first_cmd_cycle >= release_cycle + wait_cycles, $sformatf(
            "%s: first command %0d after release", name, first_cmd_cycle - release_cycle));
    end
    for (int unsigned s = 0; s < 2; s++) begin
      check(h.issued[s].size() == expected.size(), $sformatf(
            "%s: subchannel %0d issued %0d commands, expected %0d",
            name,
            s,
            h.issued[s].size(),
            expected.size()
            ));
      foreach (expected[i]) begin
        if (i < h.issued[s].size()) begin
          check(h.issued[s][i] == expected[i], $sformatf(
                "%s: subchannel %0d command %0d is %p, expected %p",
                name,
                s,
                i,
                h.issued[s][i],
                expected[i]
                ));
        end
      end
    end
    $display("%s: %0d commands per subchannel", name, expected.size());
  endtask

  initial begin
    apb.idle();
    h.clear_inputs();
    rst_n = 1'b0;
    preset_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    preset_n = 1'b1;

    foreach (list[i]) begin
      int unsigned pick;
      pick = $urandom % 8;
      case (pick)
        0: list[i] = entry(MRW_KIND_WAIT, 16'($urandom % 20));
        1, 2: list[i] = entry(MRW_KIND_MPC, 16'($urandom));
        default: list[i] = entry(MRW_KIND_MRW, 16'($urandom));
      endcase
    end
    if ($test$plusargs("trace")) foreach (list[i]) $display("list %0d %08h", i, list[i]);
    h.gnt_prob = 3;
    run("two ranks, 40 entries", 1'b1, 1'b1, 40, 10, 20, 50, 6);

    core_reset();
    list[5] = entry(MRW_KIND_END, 16'h0);
    h.gnt_prob = 1;
    run("one rank, end entry", 1'b0, 1'b1, 64, 0, 0, 1, 0);

    core_reset();
    run("no list, no calibration", 1'b1, 1'b0, 0, 3, 3, 1, 1);

    core_reset();
    list[5] = entry(MRW_KIND_MRW, 16'h1234);
    h.gnt_prob = 2;
    run("full list", 1'b1, 1'b1, 64, 2, 2, 9, 3);

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
