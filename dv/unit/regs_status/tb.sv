module tb;
  import mdn_pkg::*;

  localparam logic [11:0] INT_RAW = 12'h040;
  localparam logic [11:0] INT_ENABLE = 12'h044;
  localparam logic [11:0] INT_STATUS = 12'h048;
  localparam logic [11:0] STATUS = 12'h020;
  localparam logic [11:0] MARK = 12'h030;
  localparam logic [11:0] DEV_THR = 12'h1E0;
  localparam logic [11:0] ERRLOG_HEAD0 = 12'h300;
  localparam logic [11:0] ERRLOG_HEAD1 = 12'h304;
  localparam logic [11:0] ERRLOG_HEAD2 = 12'h308;
  localparam logic [11:0] ERRLOG_POP = 12'h30C;
  localparam logic [11:0] ERRLOG_STATUS = 12'h310;
  localparam logic [11:0] ERRLOG_OVF = 12'h314;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  int unsigned errors = 0;
  int unsigned cycle = 0;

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

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit err;
    apb.read(addr, rdata, err);
    check(!err && (rdata === value), $sformatf(
          "%s: read %03h gave %08h err %0d, expected %08h", what, addr, rdata, err, value));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value, input bit exp_err,
                              input string what);
    bit err;
    apb.write(addr, value, err);
    check(err == exp_err, $sformatf("%s: write %03h = %08h gave err %0d", what, addr, value, err));
  endtask

  function automatic mdn_err_rpt_t make_rpt(mdn_ecc_status_e status, int unsigned rank,
                                            int unsigned dev);
    mdn_err_rpt_t r;
    r = '0;
    r.status = status;
    r.src = mdn_src_e'($urandom % 3);
    r.coord.rank = RANK_W'(rank);
    r.coord.bg = BG_W'($urandom);
    r.coord.bank = BA_W'($urandom);
    r.coord.row = ROW_W'($urandom);
    r.coord.col = COL_W'($urandom);
    r.dev = DEV_W'(dev);
    r.cw = 3'($urandom);
    r.synd = 16'($urandom);
    return r;
  endfunction

  // one cycle of reports, logged in the model as well
  task automatic report(input mdn_err_rpt_t r0, input bit v0, input mdn_err_rpt_t r1, input bit v1);
    h.subch_regs_err_valid  = {v1, v0};
    h.subch_regs_err_rpt[0] = r0;
    h.subch_regs_err_rpt[1] = r1;
    if (v0) log_push(0, r0);
    if (v1) log_push(1, r1);
    @(posedge clk);
    #1;
    h.subch_regs_err_valid = '0;
  endtask

  typedef struct {
    int unsigned  subch;
    mdn_err_rpt_t rpt;
  } log_entry_t;

  log_entry_t log_model[$];
  int unsigned overflow_model = 0;

  task automatic log_push(input int unsigned subch, input mdn_err_rpt_t r);
    log_entry_t e;
    if (r.status == ECC_CLEAN) return;
    if (log_model.size() == 8) begin
      overflow_model++;
      return;
    end
    e.subch = subch;
    e.rpt   = r;
    log_model.push_back(e);
  endtask

  // head registers as the error log table lays them out
  task automatic check_log_head(input string what);
    logic [31:0] head0;
    logic [31:0] head1;
    logic [31:0] head2;
    if (log_model.size() == 0) begin
      head0 = 0;
      head1 = 0;
      head2 = 0;
    end else begin
      log_entry_t e;
      e = log_model[0];
      head0 = (32'd1 << 31) | (32'(e.rpt.cw) << 24) |
              (32'((e.rpt.status == ECC_CORRECTED) ? e.rpt.dev : 4'd15) << 16) |
              (32'(e.rpt.coord.rank) << 12) | (32'(e.subch) << 8) | (32'(e.rpt.src) << 4) |
              32'(e.rpt.status);
      head1 = 32'(e.rpt.coord.row);
      head2 = (32'(e.rpt.synd) << 16) | (32'(e.rpt.coord.bg) << 12) | (32'(e.rpt.coord.bank) << 8) |
              32'(e.rpt.coord.col);
    end
    expect_read(ERRLOG_HEAD0, head0, {what, " head0"});
    expect_read(ERRLOG_HEAD1, head1, {what, " head1"});
    expect_read(ERRLOG_HEAD2, head2, {what, " head2"});
    expect_read(ERRLOG_STATUS, 32'(log_model.size()), {what, " count"});
    expect_read(ERRLOG_OVF, overflow_model, {what, " overflow"});
  endtask

  task automatic log_pop();
    expect_write(ERRLOG_POP, 32'd1, 1'b0, "pop");
    if (log_model.size() != 0) void'(log_model.pop_front());
  endtask

  // stimulus timed to the register commit strobe, to meet a write in the same cycle
  task automatic wait_commit();
    do @(negedge clk); while (!h.dut.commit_q);
  endtask

  int unsigned evt_count[2][13];
  int unsigned port_count[2][4];
  logic [31:0] raw_model;
  int unsigned dev_model[2][2][10];

  initial begin
    logic [31:0] value;
    mdn_err_rpt_t r0;
    mdn_err_rpt_t r1;

    apb.idle();
    h.clear_inputs();
    rst_n = 1'b0;
    preset_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    preset_n = 1'b1;
    @(posedge clk);
    #1;

    // event counters
    for (int unsigned c = 0; c < 600; c++) begin
      logic [12:0] subch_bits[2];
      logic [ 3:0] port_bits [2];
      for (int unsigned s = 0; s < 2; s++) begin
        subch_bits[s] = 13'($urandom & $urandom);
        port_bits[s] = 4'($urandom & $urandom);
        // the struct lists rd_cas first, so field f sits at bit 12 - f
        h.subch_regs_evt[s] = mdn_subch_evt_t'(subch_bits[s]);
        h.host_regs_evt[s] = mdn_port_evt_t'(port_bits[s]);
        for (int unsigned f = 0; f < 13; f++) evt_count[s][f] += 32'(subch_bits[s][12-f]);
        for (int unsigned f = 0; f < 4; f++) port_count[s][f] += 32'(port_bits[s][3-f]);
      end
      @(posedge clk);
      #1;
    end
    h.subch_regs_evt = '0;
    h.host_regs_evt  = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned f = 0; f < 13; f++) begin
        expect_read(12'(12'h400 + 64 * s + 4 * f), evt_count[s][f], $sformatf(
                    "subchannel %0d counter %0d", s, f));
      end
      for (int unsigned f = 0; f < 4; f++) begin
        expect_read(12'(12'h480 + 32 * s + 4 * f), port_count[s][f], $sformatf(
                    "port %0d counter %0d", s, f));
      end
    end

    // protocol interrupts
    raw_model = 0;
    if (port_count[0][3] != 0) raw_model[16] = 1'b1;
    if (port_count[1][3] != 0) raw_model[17] = 1'b1;
    expect_read(INT_RAW, raw_model, "raw after wlast events");
    expect_read(INT_STATUS, 0, "status with enables off");
    check(!h.irq_protocol && !h.irq_error && !h.irq_fatal, "interrupt without enable");
    expect_write(INT_ENABLE, 32'hffff_ffff, 1'b0, "enable all");
    expect_read(INT_ENABLE, 32'h0003_0307, "enable reads its fields");
    expect_read(INT_STATUS, raw_model, "status with enables on");
    check(h.irq_protocol == (raw_model[17:16] != 0), "irq_protocol level");
    expect_write(INT_STATUS, 32'h0001_0000, 1'b0, "clear wlast port 0");
    raw_model[16] = 1'b0;
    expect_read(INT_RAW, raw_model, "raw after clearing port 0");
    expect_write(INT_ENABLE, 32'h0, 1'b0, "enable off");
    expect_write(INT_STATUS, 32'hffff_ffff, 1'b0, "clear all with enables off");
    raw_model = 0;
    expect_read(INT_RAW, 0, "raw cleared whatever the enable");
    expect_write(INT_ENABLE, 32'hffff_ffff, 1'b0, "enable all again");
    check(!h.irq_protocol, "irq_protocol after clear");

    // fatal status and interrupt
    h.subch_regs_fatal = 2'b10;
    repeat (2) @(posedge clk);
    #1;
    expect_read(STATUS, 32'h2, "fatal status");
    raw_model[9] = 1'b1;
    expect_read(INT_RAW, raw_model, "fatal raw");
    check(h.irq_fatal, "irq_fatal not raised");
    expect_write(INT_STATUS, 32'h0000_0200, 1'b0, "clear fatal");
    raw_model[9] = 1'b0;
    expect_read(INT_RAW, raw_model, "fatal clear holds while the level stays");
    check(!h.irq_fatal, "irq_fatal after clear");
    h.subch_regs_fatal = 2'b11;
    @(posedge clk);
    #1;
    raw_model[8] = 1'b1;
    expect_read(INT_RAW, raw_model, "second fatal");
    expect_write(INT_STATUS, 32'h0000_0100, 1'b0, "clear fatal 0");
    raw_model[8] = 1'b0;
    h.subch_regs_fatal = 2'b00;

    // error log order, fields, pop and overflow
    check_log_head("empty log");
    log_pop();
    check_log_head("pop on empty");
    expect_write(DEV_THR, 32'd0, 1'b0, "marking off");
    r0 = make_rpt(ECC_UNCORR, 1, 15);
    report(r0, 1'b1, r0, 1'b0);
    raw_model[0] = 1'b1;
    check_log_head("one entry");
    check(h.irq_error, "irq_error after a log write");
    r0 = make_rpt(ECC_CLEAN, 0, 0);
    report(r0, 1'b1, r0, 1'b1);
    check_log_head("clean lines are not logged");
    for (int unsigned i = 0; i < 6; i++) begin
      r0 = make_rpt(mdn_ecc_status_e'(1 + $urandom % 3), $urandom % 2, $urandom % 10);
      r1 = make_rpt(mdn_ecc_status_e'(1 + $urandom % 3), $urandom % 2, $urandom % 10);
      report(r0, 1'b1, r1, 1'b1);
      if (r0.status == ECC_CORRECTED) dev_model[0][r0.coord.rank][r0.dev]++;
      if (r1.status == ECC_CORRECTED) dev_model[1][r1.coord.rank][r1.dev]++;
    end
    raw_model[1] = 1'b1;
    check_log_head("full log");
    expect_read(INT_RAW, raw_model, "log and overflow raw");
    for (int unsigned i = 0; i < 9; i++) begin
      log_pop();
      check_log_head($sformatf("after pop %0d", i));
    end

    // device counters and marking
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned r = 0; r < 2; r++) begin
        for (int unsigned w = 0; w < 3; w++) begin
          value = 0;
          for (int unsigned b = 0; b < 4; b++) begin
            if (4 * w + b < 10) value |= 32'(dev_model[s][r][4*w+b]) << (8 * b);
          end
          expect_read(12'(12'h200 + 32 * s + 16 * r + 4 * w), value, $sformatf(
                      "device counters %0d %0d %0d", s, r, w));
        end
      end
    end
    expect_write(12'h200, 32'h0, 1'b0, "clear counters s0 r0 word 0");
    expect_write(12'h204, 32'h0, 1'b0, "clear counters s0 r0 word 1");
    expect_write(12'h208, 32'h0, 1'b0, "clear counters s0 r0 word 2");
    expect_write(12'h230, 32'h0000_00fd, 1'b0, "preset counter s1 r1 device 0");
    for (int unsigned i = 0; i < 4; i++) begin
      report(r0, 1'b0, make_rpt(ECC_CORRECTED, 1, 0), 1'b1);
    end
    expect_read(12'h230, 32'h0000_00ff, "counter saturates at 255");
    expect_read(MARK, 32'h0, "no mark while the threshold is zero");

    expect_write(DEV_THR, 32'd5, 1'b0, "threshold 5");
    for (int unsigned i = 0; i < 5; i++) begin
      report(make_rpt(ECC_CORRECTED, 0, 7), 1'b1, r0, 1'b0);
      if (i < 4) check(!h.regs_mark[0].valid[0], "marked before the threshold");
    end
    @(posedge clk);
    #1;
    check(h.regs_mark[0].valid[0] && h.regs_mark[0].dev[0] == 4'd7, "device 7 not marked");
    expect_read(MARK, 32'h0000_0087, "mark register after marking");
    raw_model[2] = 1'b1;
    raw_model[0] = 1'b1;
    raw_model[1] = 1'b1;
    expect_read(INT_RAW, raw_model, "dev_marked raw");
    for (int unsigned i = 0; i < 6; i++) report(make_rpt(ECC_CORRECTED, 0, 2), 1'b1, r0, 1'b0);
    expect_read(MARK, 32'h0000_0087, "one mark per subchannel and rank");
    expect_write(MARK, 32'h8900_0000, 1'b0, "firmware mark s1 r1 device 9");
    check(h.regs_mark[1].valid[1] && h.regs_mark[1].dev[1] == 4'd9, "firmware mark not driven");
    expect_write(MARK, 32'h0000_0000, 1'b0, "firmware clears marks");
    check(h.regs_mark == '0, "marks not cleared");

    // a source firing in the cycle its bit is cleared keeps the bit set
    expect_write(INT_STATUS, 32'hffff_ffff, 1'b0, "clear all");
    raw_model = 0;
    fork
      expect_write(INT_STATUS, 32'h0001_0000, 1'b0, "clear wlast port 0");
      begin
        wait_commit();
        h.host_regs_evt[0].wlast_mismatch = 1'b1;
        @(posedge clk);
        #1;
        h.host_regs_evt[0].wlast_mismatch = 1'b0;
      end
    join
    raw_model[16] = 1'b1;
    expect_read(INT_RAW, raw_model, "set wins over clear");

    // a pop in the cycle of a push to a full log makes room for it
    while (log_model.size() != 0) log_pop();
    expect_write(DEV_THR, 32'd0, 1'b0, "marking off");
    for (int unsigned i = 0; i < 8; i++) begin
      r0 = make_rpt(ECC_UNCORR, i % 2, 15);
      report(r0, 1'b1, r0, 1'b0);
    end
    check_log_head("full before pop and push");
    r1 = make_rpt(ECC_FATAL, 1, 15);
    fork
      expect_write(ERRLOG_POP, 32'd1, 1'b0, "pop with push");
      begin
        wait_commit();
        h.subch_regs_err_valid  = 2'b10;
        h.subch_regs_err_rpt[1] = r1;
        @(posedge clk);
        #1;
        h.subch_regs_err_valid = '0;
      end
    join
    void'(log_model.pop_front());
    log_push(1, r1);
    check_log_head("after pop and push");
    for (int unsigned i = 0; i < 8; i++) begin
      log_pop();
      check_log_head($sformatf("drain pop %0d", i));
    end

    // a counter write wins over an increment in the same cycle
    fork
      expect_write(12'h220, 32'h0000_0042, 1'b0, "counter write with increment");
      begin
        wait_commit();
        h.subch_regs_err_valid  = 2'b10;
        h.subch_regs_err_rpt[1] = make_rpt(ECC_CORRECTED, 0, 0);
        @(posedge clk);
        #1;
        h.subch_regs_err_valid = '0;
      end
    join
    expect_read(12'h220, 32'h0000_0042, "write wins over increment");

    // a mark set by the error counters wins over a firmware mark write
    expect_write(DEV_THR, 32'd1, 1'b0, "threshold 1");
    fork
      expect_write(MARK, 32'h0000_8300, 1'b0, "firmware mark s0 r1 device 3");
      begin
        wait_commit();
        h.subch_regs_err_valid  = 2'b01;
        h.subch_regs_err_rpt[0] = make_rpt(ECC_CORRECTED, 1, 6);
        @(posedge clk);
        #1;
        h.subch_regs_err_valid = '0;
      end
    join
    expect_read(MARK, 32'h0000_8600, "error manager mark kept");

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
