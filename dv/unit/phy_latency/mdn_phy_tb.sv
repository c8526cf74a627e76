module tb;
  import mdn_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MAX_OUTSTANDING = 24;

  typedef logic [NUM_CW-1:0][NUM_DEV-1:0][SYM_W-1:0] line_t;

  typedef struct {
    mdn_rtag_t  tag;
    mdn_coord_t coord;
    line_t      line;
    longint     earliest;
  } read_t;

  typedef struct {
    logic [PHY_DATA_W-1:0] data;
  } beat_half_t;

  logic clk;
  logic rst_n;
  mdn_timing_cfg_t cfg_timing;
  mdn_slot_t sched_phy_row;
  mdn_slot_t sched_phy_col;
  mdn_rtag_t sched_phy_col_tag;
  logic phy_wbuf_fetch_valid;
  logic [WQ_IDX_W-1:0] phy_wbuf_fetch_idx;
  logic enc_phy_valid;
  logic [LINE_CW_W-1:0] enc_phy_cw;
  logic phy_dec_valid;
  logic [LINE_CW_W-1:0] phy_dec_cw;
  mdn_rtag_t phy_dec_tag;
  mdn_coord_t phy_dec_coord;
  logic phy_dec_fatal;
  logic phy_fatal;
  logic init_phy_dram_rst_n;
  logic init_phy_init_start;
  logic phy_init_complete;
  logic pwr_phy_lp_req;
  logic phy_pwr_lp_ack;
  logic phy_sched_phyupd_req;
  logic sched_phy_phyupd_ack;
  mdn_slot_t [NUM_SLOTS-1:0] dfi_cmd;
  logic dfi_wrdata_en;
  logic [PHY_DATA_W-1:0] dfi_wrdata;
  logic dfi_rddata_en;
  logic dfi_rddata_valid;
  logic [PHY_DATA_W-1:0] dfi_rddata;
  logic dfi_reset_n;
  logic dfi_init_start;
  logic dfi_init_complete;
  logic dfi_lp_req;
  logic dfi_lp_ack;
  logic dfi_ctrlupd_req;
  logic dfi_ctrlupd_ack;
  logic dfi_phyupd_req;
  logic dfi_phyupd_ack;

  mdn_phy_port u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_timing          (cfg_timing),
    .sched_phy_row       (sched_phy_row),
    .sched_phy_col       (sched_phy_col),
    .sched_phy_col_tag   (sched_phy_col_tag),
    .phy_wbuf_fetch_valid(phy_wbuf_fetch_valid),
    .phy_wbuf_fetch_idx  (phy_wbuf_fetch_idx),
    .enc_phy_valid       (enc_phy_valid),
    .enc_phy_cw          (enc_phy_cw),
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
    .dfi_rddata          (dfi_rddata),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // cycle n is the time between posedge n and posedge n+1
  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // expectations by cycle
  int unsigned expect_fetch[longint];
  line_t expect_wrdata[longint];
  logic [0:0] expect_wrhalf[longint];
  logic expect_rden[longint];
  line_t wbuf_line[int];
  line_t enc_drive[longint];
  read_t phy_bursts[$];
  read_t decode_expect[$];
  longint decode_due[$];
  mdn_slot_t expect_row;
  mdn_slot_t expect_col;
  logic [6:0] handshake_in_q;
  int outstanding;
  int reads_done;
  int writes_done;
  int fatal_reads;
  int write_count;
  logic phy_half;
  longint phy_half_cycle;
  longint last_col;
  longint wait_count;
  logic expect_fatal;
  int max_delay;
  int max_gap;
  logic phy_stop;
  logic phy_after_fatal;
  longint issue_cycles[$];
  logic expect_fatal_next;

  function automatic line_t random_line();
    line_t line;
    for (int k = 0; k < NUM_CW; k++)
      for (int d = 0; d < NUM_DEV; d++) line[k][d] = SYM_W'($urandom);
    return line;
  endfunction

  // beat b of half h carries nibble b%2 of symbol (8h+b)/2 of every device
  function automatic logic [PHY_DATA_W-1:0] half_beats(line_t line, int half);
    logic [PHY_DATA_W-1:0] data;
    for (int b = 0; b < BEATS_PER_CYCLE; b++) begin
      int burst_beat;
      burst_beat = BEATS_PER_CYCLE * half + b;
      for (int d = 0; d < NUM_DEV; d++) begin
        data[BEAT_W*b+4*d+:4] = (burst_beat % 2) ? line[burst_beat/2][d][7:4] :
                                                   line[burst_beat/2][d][3:0];
      end
    end
    return data;
  endfunction

  function automatic mdn_slot_t random_slot(mdn_cmd_e cmd);
    mdn_slot_t slot;
    slot = mdn_slot_t'({$urandom, $urandom, $urandom});
    slot.cmd = cmd;
    slot.col[DCOL_W-COL_W-1:0] = '0;
    return slot;
  endfunction

  task automatic clear_model();
    expect_fetch.delete();
    expect_wrdata.delete();
    expect_wrhalf.delete();
    expect_rden.delete();
    wbuf_line.delete();
    enc_drive.delete();
    phy_bursts.delete();
    decode_expect.delete();
    decode_due.delete();
    issue_cycles.delete();
    expect_row = '0;
    expect_col = '0;
    outstanding = 0;
    phy_half = 1'b0;
    last_col = -10;
    wait_count = 0;
    expect_fatal = 1'b0;
  endtask

  // output checks for the current cycle
  task automatic check_outputs();
    if (dfi_cmd[ROW_SLOT] != expect_row) $fatal(1, "cycle %0d: row slot differs", cycle);
    if (dfi_cmd[COL_SLOT] != expect_col) $fatal(1, "cycle %0d: column slot differs", cycle);
    if (dfi_cmd[1] != '0 || dfi_cmd[3] != '0) $fatal(1, "cycle %0d: slot 1 or 3 not empty", cycle);
    if (dfi_ctrlupd_req !== 1'b0) $fatal(1, "dfi_ctrlupd_req raised");

    if (phy_wbuf_fetch_valid !== expect_fetch.exists(cycle))
      $fatal(1, "cycle %0d: fetch %b, expected %b", cycle, phy_wbuf_fetch_valid,
             expect_fetch.exists(cycle));
    if (phy_wbuf_fetch_valid) begin
      if (phy_wbuf_fetch_idx != WQ_IDX_W'(expect_fetch[cycle])) $fatal(1, "fetch index differs");
      enc_drive[cycle+2] = wbuf_line[int'(phy_wbuf_fetch_idx)];
    end

    if (dfi_wrdata_en !== expect_wrdata.exists(cycle))
      $fatal(1, "cycle %0d: dfi_wrdata_en %b, expected %b", cycle, dfi_wrdata_en,
             expect_wrdata.exists(cycle));
    if (dfi_wrdata_en) begin
      if (dfi_wrdata != half_beats(expect_wrdata[cycle], int'(expect_wrhalf[cycle])))
        $fatal(1, "cycle %0d: write beats differ", cycle);
      if (expect_wrhalf[cycle]) writes_done++;
    end

    if (dfi_rddata_en !== expect_rden.exists(cycle))
      $fatal(1, "cycle %0d: dfi_rddata_en %b, expected %b", cycle, dfi_rddata_en,
             expect_rden.exists(cycle));

    if (phy_fatal !== expect_fatal) $fatal(1, "cycle %0d: phy_fatal %b, expected %b", cycle,
                                           phy_fatal, expect_fatal);

    if (phy_dec_valid) begin
      read_t item;
      if (decode_expect.size() == 0) $fatal(1, "cycle %0d: line with no read", cycle);
      item = decode_expect.pop_front();
      if (phy_dec_tag != item.tag || phy_dec_coord != item.coord)
        $fatal(1, "cycle %0d: tag or coordinates differ", cycle);
      if (phy_dec_fatal) begin
        if (!expect_fatal) $fatal(1, "cycle %0d: fatal line before the timeout", cycle);
        if (phy_dec_cw != '0) $fatal(1, "fatal line carries data");
        fatal_reads++;
      end else begin
        if (decode_due.size() == 0 || decode_due[0] != cycle)
          $fatal(1, "cycle %0d: line out of its cycle", cycle);
        void'(decode_due.pop_front());
        if (phy_dec_cw != item.line) $fatal(1, "cycle %0d: read line differs", cycle);
      end
      outstanding--;
      void'(issue_cycles.pop_front());
      reads_done++;
    end else if (decode_due.size() > 0 && decode_due[0] <= cycle) begin
      $fatal(1, "cycle %0d: line due at %0d missing", cycle, decode_due[0]);
    end

    if ({dfi_reset_n, dfi_init_start, phy_init_complete, dfi_lp_req, phy_pwr_lp_ack,
         phy_sched_phyupd_req, dfi_phyupd_ack} != handshake_in_q)
      $fatal(1, "cycle %0d: handshake not passed through one register", cycle);
  endtask

  // PHY read return and timeout bookkeeping for this cycle
  task automatic drive_phy();
    dfi_rddata_valid = 1'b0;
    dfi_rddata = PHY_DATA_W'({$urandom, $urandom});
    if (!phy_stop && !(expect_fatal && !phy_after_fatal) && phy_bursts.size() > 0 &&
        cycle >= phy_bursts[0].earliest && (phy_half == 1'b0 || cycle > phy_half_cycle) &&
        $urandom_range(max_gap, 0) == 0) begin
      dfi_rddata_valid = 1'b1;
      dfi_rddata = half_beats(phy_bursts[0].line, int'(phy_half));
      if (!expect_fatal && phy_half) begin
        decode_due.push_back(cycle + 1);
        void'(phy_bursts.pop_front());
      end
      phy_half_cycle = cycle;
      phy_half = !phy_half;
    end else if (expect_fatal && phy_after_fatal) begin
      dfi_rddata_valid = 1'($urandom);
    end

    // the port counts cycles with a read queued and no data
    if (!expect_fatal && issue_cycles.size() > 0 && issue_cycles[0] < cycle && !dfi_rddata_valid) begin
      wait_count++;
      if (cfg_timing.trd_timeout != 0 && wait_count >= cfg_timing.trd_timeout) begin
        expect_fatal_next = 1'b1;
      end
    end else begin
      wait_count = 0;
    end
  endtask

  // scheduler model: one column command at most every two cycles
  task automatic drive_sched(int col_rate, logic allow_reads, logic allow_writes);
    mdn_cmd_e cmd;
    sched_phy_row = '0;
    sched_phy_col = '0;
    sched_phy_col_tag = mdn_rtag_t'($urandom);
    if ($urandom_range(3, 0) == 0) begin
      sched_phy_row = random_slot($urandom_range(1, 0) ? CMD_ACT : CMD_PREPB);
    end
    if (cycle - last_col >= 2 && $urandom_range(col_rate, 1) == 1) begin
      logic read;
      read = allow_reads && (!allow_writes || $urandom_range(1, 0));
      if (read && outstanding < MAX_OUTSTANDING) begin
        read_t item;
        cmd = $urandom_range(1, 0) ? CMD_RD : CMD_RDA;
        sched_phy_col = random_slot(cmd);
        item.tag = sched_phy_col_tag;
        item.coord = '{rank: sched_phy_col.rank, bg: sched_phy_col.bg, bank: sched_phy_col.bank,
                       row: sched_phy_col.row, col: sched_phy_col.col[DCOL_W-1:DCOL_W-COL_W]};
        item.line = random_line();
        item.earliest = cycle + 1 + cfg_timing.trl + $urandom_range(max_delay, 0);
        expect_rden[cycle+1+cfg_timing.trl] = 1'b1;
        expect_rden[cycle+2+cfg_timing.trl] = 1'b1;
        phy_bursts.push_back(item);
        decode_expect.push_back(item);
        outstanding++;
        last_col = cycle;
        issue_cycles.push_back(cycle + 1);
      end else if (!read && allow_writes) begin
        line_t line;
        int idx;
        cmd = $urandom_range(1, 0) ? CMD_WR : CMD_WRA;
        sched_phy_col = random_slot(cmd);
        idx = write_count % WQ_DEPTH;
        write_count++;
        sched_phy_col_tag.idx = TAG_IDX_W'(idx);
        line = random_line();
        wbuf_line[idx] = line;
        expect_fetch[cycle+1+cfg_timing.twl-3] = idx;
        expect_wrdata[cycle+1+cfg_timing.twl] = line;
        expect_wrhalf[cycle+1+cfg_timing.twl] = 1'b0;
        expect_wrdata[cycle+2+cfg_timing.twl] = line;
        expect_wrhalf[cycle+2+cfg_timing.twl] = 1'b1;
        last_col = cycle;
      end
    end
    if (sched_phy_col.cmd == CMD_NOP) sched_phy_col_tag = '0;
  endtask

  task automatic drive_handshakes();
    init_phy_dram_rst_n = 1'($urandom);
    init_phy_init_start = 1'($urandom);
    dfi_init_complete = 1'($urandom);
    pwr_phy_lp_req = 1'($urandom);
    dfi_lp_ack = 1'($urandom);
    dfi_phyupd_req = 1'($urandom);
    sched_phy_phyupd_ack = 1'($urandom);
    dfi_ctrlupd_ack = 1'($urandom);
    handshake_in_q = {init_phy_dram_rst_n, init_phy_init_start, dfi_init_complete, pwr_phy_lp_req,
                      dfi_lp_ack, dfi_phyupd_req, sched_phy_phyupd_ack};
  endtask

  // one cycle: check, then drive the inputs sampled at the next edge
  logic model_on;
  int col_rate;
  logic allow_reads;
  logic allow_writes;

  always @(negedge clk) begin
    if (model_on) begin
      if (expect_fatal_next) expect_fatal = 1'b1;
      expect_fatal_next = 1'b0;
      check_outputs();
      enc_phy_valid = enc_drive.exists(cycle);
      enc_phy_cw = enc_phy_valid ? enc_drive[cycle] : LINE_CW_W'({$urandom, $urandom});
      drive_phy();
      drive_sched(col_rate, allow_reads, allow_writes);
      expect_row = (sched_phy_row.cmd == CMD_NOP) ? '0 : sched_phy_row;
      expect_col = (sched_phy_col.cmd == CMD_NOP) ? '0 : sched_phy_col;
      drive_handshakes();
    end
  end

  task automatic run(int cycles, int rate, logic reads, logic writes);
    col_rate = rate;
    allow_reads = reads;
    allow_writes = writes;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic idle(int cycles);
    run(cycles, 1_000_000, 1'b0, 1'b0);
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    model_on = 1'b0;
    rst_n = 1'b0;
    sched_phy_row = '0;
    sched_phy_col = '0;
    dfi_rddata_valid = 1'b0;
    enc_phy_valid = 1'b0;
    #1;
    if (dfi_cmd != '0 || dfi_wrdata_en || dfi_rddata_en || phy_dec_valid || phy_wbuf_fetch_valid ||
        phy_fatal || dfi_reset_n || dfi_init_start || dfi_lp_req || dfi_phyupd_ack)
      $fatal(1, "outputs not idle in reset");
    repeat (cycles) @(negedge clk);
    clear_model();
    expect_fatal_next = 1'b0;
    // release just after an edge, so commands start in the first cycle out of reset
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    handshake_in_q = '0;
    model_on = 1'b1;
  endtask

  task automatic set_latency(int twl, int trl);
    cfg_timing.twl = TIME_W'(twl);
    cfg_timing.trl = TIME_W'(trl);
  endtask

  // every twl and trl from 4 to 16, isolated commands and back-to-back streams
  task automatic test_latency();
    max_delay = 0;
    max_gap = 0;
    for (int twl = 4; twl <= 16; twl++) begin
      for (int trl = 4; trl <= 16; trl++) begin
        do_reset(2);
        set_latency(twl, trl);
        run(20, 1, 1'b1, 1'b1);
        run(20, 1, 1'b1, 1'b0);
        run(20, 1, 1'b0, 1'b1);
        idle(40);
        if (outstanding != 0) $fatal(1, "reads left at twl %0d trl %0d", twl, trl);
      end
    end
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 12; phase++) begin
      do_reset(2);
      set_latency($urandom_range(16, 4), $urandom_range(16, 4));
      max_delay = $urandom_range(6, 0);
      max_gap = $urandom_range(3, 0);
      run(3000, $urandom_range(3, 1), 1'b1, 1'b1);
      idle(200);
      if (outstanding != 0) $fatal(1, "reads left after phase %0d", phase);
    end
  endtask

  task automatic test_timeout();
    for (int round = 0; round < 6; round++) begin
      do_reset(2);
      set_latency($urandom_range(16, 4), $urandom_range(16, 4));
      cfg_timing.trd_timeout = RD_TIMEOUT_W'($urandom_range(60, 30));
      max_delay = 2;
      max_gap = 1;
      phy_after_fatal = 1'($urandom);
      phy_stop = 1'b0;
      run(400, 2, 1'b1, 1'b1);
      // the PHY goes quiet, possibly between the halves of a burst
      phy_stop = 1'b1;
      fatal_reads = 0;
      run(200, 2, 1'b1, 1'b1);
      if (!expect_fatal) $fatal(1, "no timeout");
      run(50, 2, 1'b1, 1'b1);
      idle(10);
      if (outstanding != 0) $fatal(1, "%0d reads not returned after the timeout", outstanding);
      if (fatal_reads == 0) $fatal(1, "no read returned as fatal");
      $display("timeout round %0d: %0d reads returned as fatal", round, fatal_reads);
      phy_stop = 1'b0;
      // a core reset clears the failure
      do_reset(3);
      set_latency(8, 8);
      run(200, 2, 1'b1, 1'b1);
      idle(40);
      if (outstanding != 0 || expect_fatal) $fatal(1, "no recovery after reset");
    end
    // zero turns the timeout off
    do_reset(2);
    cfg_timing.trd_timeout = '0;
    phy_stop = 1'b1;
    run(20, 2, 1'b1, 1'b0);
    idle(2000);
    if (phy_fatal) $fatal(1, "timeout of zero failed the port");
    phy_stop = 1'b0;
    idle(100);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 20; round++) begin
      set_latency($urandom_range(16, 4), $urandom_range(16, 4));
      max_delay = $urandom_range(4, 0);
      max_gap = $urandom_range(2, 0);
      // commands from the first cycle after reset
      run($urandom_range(400, 1), 1, 1'b1, 1'b1);
      do_reset($urandom_range(3, 1));
    end
    set_latency(6, 6);
    run(300, 1, 1'b1, 1'b1);
    idle(60);
    if (outstanding != 0) $fatal(1, "reads left after the reset test");
  endtask

  string test_name;

  initial begin
    cycle = 0;
    model_on = 1'b0;
    col_rate = 1;
    allow_reads = 1'b0;
    allow_writes = 1'b0;
    reads_done = 0;
    writes_done = 0;
    write_count = 0;
    expect_fatal_next = 1'b0;
    phy_stop = 1'b0;
    phy_after_fatal = 1'b0;
    max_delay = 0;
    max_gap = 0;
    cfg_timing = '0;
    cfg_timing.trd_timeout = RD_TIMEOUT_W'(1000);
    set_latency(8, 8);
    clear_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "latency";
    rst_n = 1'b0;
    sched_phy_row = '0;
    sched_phy_col = '0;
    sched_phy_col_tag = '0;
    enc_phy_valid = 1'b0;
    enc_phy_cw = '0;
    dfi_rddata_valid = 1'b0;
    dfi_rddata = '0;
    drive_handshakes();
    handshake_in_q = '0;
    repeat (3) @(negedge clk);
    do_reset(2);
    case (test_name)
      "latency": test_latency();
      "random": test_random();
      "timeout": test_timeout();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("%0d reads and %0d writes checked", reads_done, writes_done);
    if (reads_done == 0 || writes_done == 0) $fatal(1, "no traffic checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
