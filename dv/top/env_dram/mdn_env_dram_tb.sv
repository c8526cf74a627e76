module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_dram_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  mdn_dfi_if dfi (.clk(clk));

  mdn_phy_model phy;

  // command program, indexed by cycle
  mdn_slot_t                  row_at[longint];
  mdn_slot_t                  col_at[longint];
  bit                         col_in_row_slot[longint];
  logic [1:0][PHY_DATA_W-1:0] write_at[longint];
  bit                         skip_data[longint];
  logic [LINE_BITS-1:0]       expected[$];
  int unsigned                lines_checked;

  function automatic mdn_slot_t slot(mdn_cmd_e cmd, int r, int g, int b, int row = 0, int col = 0,
                                     int payload = 0);
    mdn_slot_t s = '0;
    s.cmd = cmd;
    s.rank = RANK_W'(r);
    s.bg = BG_W'(g);
    s.bank = BA_W'(b);
    s.row = ROW_W'(row);
    s.col = DCOL_W'(col << 4);
    s.payload = MR_PAYLOAD_W'(payload);
    return s;
  endfunction

  function automatic logic [LINE_BITS-1:0] pattern(int seed);
    logic [LINE_BITS-1:0] line;
    for (int i = 0; i < LINE_BITS / 32; i++) line[32*i+:32] = 32'(seed * 32'h9e3779b1 + i * 32'h85ebca6b);
    return line;
  endfunction

  function automatic void row_cmd(longint cycle, mdn_slot_t s);
    row_at[cycle] = s;
  endfunction

  function automatic void write(longint cycle, mdn_slot_t s, logic [LINE_BITS-1:0] line, bit poison = 0,
                                bit no_data = 0);
    col_at[cycle] = s;
    if (no_data) begin
      skip_data[cycle] = 1;
      return;
    end
    write_at[cycle + longint'(phy.dram.cfg.twl)] = encode_halves(line, poison);
  endfunction

  function automatic void read(longint cycle, mdn_slot_t s, logic [LINE_BITS-1:0] line);
    col_at[cycle] = s;
    expected.push_back(line);
  endfunction

  // controller stand-in: slots, write data and read enables for the current cycle
  logic [PHY_DATA_W-1:0] second_half;
  bit                    second_pending;
  longint                rd_enable_at[$];
  bit                    drop_enable;

  initial begin
    dfi.cmd = '0;
    dfi.wrdata_en = 1'b0;
    dfi.wrdata = '0;
    dfi.rddata_en = 1'b0;
    dfi.reset_n = 1'b0;
    dfi.init_start = 1'b0;
    dfi.lp_req = 1'b0;
    dfi.ctrlupd_req = 1'b0;
    dfi.phyupd_ack = 1'b0;
    forever begin
      @(negedge clk);
      if (phy != null) drive_cycle(phy.cycle);
    end
  end

  function automatic void drive_cycle(longint cycle);
    dfi.cmd = '0;
    if (row_at.exists(cycle)) dfi.cmd[ROW_SLOT] = row_at[cycle];
    if (col_at.exists(cycle)) begin
      if (col_in_row_slot.exists(cycle)) dfi.cmd[ROW_SLOT] = col_at[cycle];
      else dfi.cmd[COL_SLOT] = col_at[cycle];
      if (col_at[cycle].cmd inside {CMD_RD, CMD_RDA} && !drop_enable) begin
        rd_enable_at.push_back(cycle + longint'(phy.dram.cfg.trl));
      end
    end
    dfi.wrdata_en = 1'b0;
    dfi.wrdata = '0;
    if (second_pending) begin
      dfi.wrdata_en = 1'b1;
      dfi.wrdata = second_half;
      second_pending = 0;
    end else if (write_at.exists(cycle)) begin
      dfi.wrdata_en = 1'b1;
      dfi.wrdata = write_at[cycle][0];
      second_half = write_at[cycle][1];
      second_pending = 1;
    end
    dfi.rddata_en = 1'b0;
    if (rd_enable_at.size() != 0 && rd_enable_at[0] == cycle) begin
      dfi.rddata_en = 1'b1;
    end else if (rd_enable_at.size() != 0 && rd_enable_at[0] + 1 == cycle) begin
      dfi.rddata_en = 1'b1;
      void'(rd_enable_at.pop_front());
    end
  endfunction

  // read data monitor
  logic [1:0][PHY_DATA_W-1:0] returned;
  int                         half;
  initial begin
    half = 0;
    forever begin
      @(posedge clk);
      if (dfi.rddata_valid === 1'b1) begin
        returned[half] = dfi.rddata;
        if (half == 1) begin
          if (expected.size() == 0) begin
            $fatal(1, "read data with no read expected");
          end else begin
            logic [LINE_BITS-1:0] want;
            want = expected.pop_front();
            if (data_of_halves(returned) !== want) begin
              $fatal(1, "read data %0h, expected %0h", data_of_halves(returned), want);
            end
            lines_checked++;
          end
        end
        half ^= 1;
      end
    end
  end

  task automatic wait_until(longint cycle);
    while (phy.cycle < cycle) @(posedge clk);
  endtask

  task automatic expect_error(string pattern);
    int unsigned count = take_captured(pattern);
    if (count == 0) $fatal(1, "expected a model error containing \"%s\"", pattern);
    foreach (captured[i]) $display("also reported: %s", captured[i]);
    captured.delete();
    $display("caught: %s", pattern);
  endtask

  task automatic expect_none(string step);
    if (captured.size() != 0) begin
      foreach (captured[i]) $display("unexpected: %s", captured[i]);
      $fatal(1, "%s: model reported errors", step);
    end
  endtask

  longint start;
  longint c;
  logic [LINE_BITS-1:0] line_a;
  logic [LINE_BITS-1:0] line_b;
  logic [1:0][PHY_DATA_W-1:0] halves;
  line_key_t key;

  initial begin
    phy = new(dfi, 0);
    phy.rd_delay = 3;
    phy.gap_percent = 50;
    phy.run();

    // watchdog
    fork
      begin
        repeat (20000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_none

    // encoder against the syndrome check
    for (int i = 0; i < 200; i++) begin
      logic [NUM_DEV-1:0][7:0] symbols;
      logic [NUM_DATA_DEV-1:0][7:0] message;
      int position;
      for (int d = 0; d < NUM_DATA_DEV; d++) message[d] = 8'($urandom);
      for (int d = 0; d < NUM_DATA_DEV; d++) symbols[d] = message[d];
      {symbols[8], symbols[9]} = check_symbols(message);
      if (syndromes(symbols) != '0) $fatal(1, "encoder output is not a codeword");
      position = $urandom % NUM_DEV;
      symbols[position] = symbols[position] ^ 8'(1 + $urandom % 255);
      if (syndromes(symbols) == '0) $fatal(1, "single symbol error not detected");
    end

    // DRAM reset and PHY init
    repeat (5) @(negedge clk);
    dfi.reset_n = 1'b1;
    dfi.init_start = 1'b1;
    while (dfi.init_complete !== 1'b1) @(posedge clk);
    @(negedge clk);
    dfi.init_start = 1'b0;

    // legal sequence at the programmed limits
    line_a = pattern(1);
    line_b = pattern(2);
    start = phy.cycle + 4;
    c = start;
    row_cmd(c, slot(CMD_ACT, 0, 0, 0, 'h12));
    row_cmd(c + 2, slot(CMD_ACT, 0, 1, 0, 'h34));
    row_cmd(c + 4, slot(CMD_ACT, 0, 2, 1, 'h50));
    row_cmd(c + 5, slot(CMD_MRW, 1, 0, 0, 0, 0, 'h0102));
    row_cmd(c + 8, slot(CMD_MRW, 1, 0, 0, 0, 0, 'h0304));
    row_cmd(c + 17, slot(CMD_MPC, 1, 0, 0, 0, 0, 'h0005));
    write(c + 10, slot(CMD_WR, 0, 0, 0, 'h12, 1), line_a);
    write(c + 12, slot(CMD_WR, 0, 1, 0, 'h34, 2), line_b);
    read(c + 30, slot(CMD_RD, 0, 0, 0, 'h12, 1), line_a);
    read(c + 33, slot(CMD_RD, 0, 1, 0, 'h34, 2), line_b);
    row_cmd(c + 40, slot(CMD_PREPB, 0, 0, 0));
    read(c + 45, slot(CMD_RDA, 0, 1, 0, 'h34, 2), line_b);
    read(c + 47, slot(CMD_RD, 0, 2, 1, 'h50, 3), '0);
    row_cmd(c + 50, slot(CMD_ACT, 0, 0, 0, 'h13));
    row_cmd(c + 60, slot(CMD_ACT, 0, 1, 0, 'h35));
    row_cmd(c + 80, slot(CMD_PREAB, 0, 0, 0));
    row_cmd(c + 90, slot(CMD_REFAB, 0, 0, 0));
    row_cmd(c + 267, slot(CMD_ACT, 0, 0, 0, 'h12));
    read(c + 277, slot(CMD_RD, 0, 0, 0, 'h12, 1), line_a);
    row_cmd(c + 617, slot(CMD_MPC, 1, 0, 0, 0, 0, 'h0004));
    row_cmd(c + 635, slot(CMD_ACT, 1, 0, 0, 'h7));
    wait_until(c + 700);
    if (lines_checked != 5) $fatal(1, "legal sequence returned %0d lines, expected 5", lines_checked);
    if (phy.dram.mode_log[1].size() != 4 || phy.dram.mode_log[1][0].payload != 'h0102 ||
        phy.dram.mode_log[1][1].payload != 'h0304) $fatal(1, "mode-register log is wrong");
    $display("legal sequence: %0d lines read back, no model errors", lines_checked);

    // every check below must fire
    capture_errors = 1;

    // bank state
    c = phy.cycle + 4;
    row_cmd(c + 40, slot(CMD_ACT, 1, 0, 0, 'h8));
    wait_until(c + 42);
    expect_error("ACT at cycle");
    read(c + 44, slot(CMD_RD, 1, 2, 1, 0, 0), '0);
    wait_until(c + 46);
    expect_error("to closed");
    row_cmd(c + 48, slot(CMD_ACT, 1, 3, 2, 'h9));
    read(c + 53, slot(CMD_RD, 1, 3, 2, 'h9, 0), '0);
    wait_until(c + 55);
    expect_error("tRCD violated");
    row_cmd(c + 56, slot(CMD_PREPB, 1, 3, 2));
    wait_until(c + 58);
    expect_error("tRAS violated");
    wait_until(c + 80);
    expect_none("settle");
    if (expected.size() != 0) $fatal(1, "early read not returned");

    // four-activate window with a wider programmed value
    phy.dram.cfg.tfaw = 10;
    c = phy.cycle + 4;
    for (int i = 0; i < 4; i++) row_cmd(c + 2 * i, slot(CMD_ACT, 1, 4 + i % 4, 0, 'h10));
    row_cmd(c + 8, slot(CMD_ACT, 1, 4, 1, 'h10));
    wait_until(c + 10);
    expect_error("tFAW violated");
    phy.dram.cfg.tfaw = 8;

    // column command in the row slot
    c = phy.cycle + 40;
    col_at[c] = slot(CMD_RD, 1, 4, 0, 'h10, 0);
    col_in_row_slot[c] = 1;
    drop_enable = 1;
    wait_until(c + 2);
    drop_enable = 0;
    expect_error("column command RD in slot 0");

    // slot rule: RD in slot 2 to PRE in slot 0 is two tCK short of the cycle distance
    phy.dram.cfg.trtp = 5;
    phy.dram.dev_tck.trtp = 20;
    c = phy.cycle + 30;
    read(c, slot(CMD_RD, 1, 5, 0, 'h10, 0), '0);
    row_cmd(c + 5, slot(CMD_PREPB, 1, 5, 0));
    wait_until(c + 20);
    expect_error("device needs 20");
    phy.dram.dev_tck.trtp = 18;

    // refresh with banks open, then write without data
    c = phy.cycle + 40;
    row_cmd(c, slot(CMD_REFAB, 1, 0, 0));
    wait_until(c + 2);
    expect_error("REFAB at cycle");
    c = phy.cycle + 200;
    write(c, slot(CMD_WR, 1, 6, 0, 'h10, 3), '0, 0, 1);
    wait_until(c + 20);
    expect_error("wrdata_en low");

    // read without enable
    c = phy.cycle + 20;
    drop_enable = 1;
    read(c, slot(CMD_RD, 1, 6, 0, 'h10, 4), '0);
    wait_until(c + 1);
    drop_enable = 0;
    wait_until(c + 30);
    expect_error("rddata_en low");

    // poisoned write is accepted and recorded
    c = phy.cycle + 20;
    write(c, slot(CMD_WR, 1, 7, 0, 'h10, 5), line_a, 1);
    wait_until(c + 20);
    expect_none("poison write");
    key = phy.dram.key_of(1, 7, 0, 'h10, 5);
    if (!phy.dram.poisoned.exists(key)) $fatal(1, "poison pattern not recognised");

    // faults: one whole device, then stuck-at bits
    key = phy.dram.key_of(0, 2, 2, 'h20, 6);
    phy.dram.poke_line(key, line_b);
    phy.dram.inject(0, 3, FAULT_WHOLE, phy.cycle);
    halves = phy.dram.read_line(phy.cycle, key);
    if (phy.dram.last_read_bad_devices != 1) $fatal(1, "whole-device fault corrupted %0d devices",
                                                    phy.dram.last_read_bad_devices);
    for (int beat = 0; beat < 16; beat++) begin
      if (halves[beat/8][40*(beat%8)+12+:4] == line_b[32*beat+12+:4]) $fatal(1, "beat %0d not corrupted", beat);
    end
    if (((data_of_halves(halves) ^ line_b) & ~{16{32'h0000f000}}) != 0) $fatal(1, "other devices corrupted");
    phy.dram.clear_faults();
    phy.dram.inject(0, 5, FAULT_STUCK, phy.cycle, '1, '1);
    phy.dram.inject(0, 6, FAULT_STUCK, phy.cycle + 1000, '1, '1);
    halves = phy.dram.read_line(phy.cycle, key);
    for (int beat = 0; beat < 16; beat++) begin
      if (halves[beat/8][40*(beat%8)+20+:4] != 4'hf) $fatal(1, "stuck-at fault not applied");
      if (halves[beat/8][40*(beat%8)+24+:4] != line_b[32*beat+24+:4]) $fatal(1, "fault applied early");
    end
    phy.dram.clear_faults();

    // refresh postponed past the limit
    phy.dram.cfg.trefi = 50;
    phy.dram.start_refresh_check(phy.cycle, 0, 1);
    wait_until(phy.cycle + 200);
    expect_error("postponed beyond the limit");
    phy.dram.refresh_check = 0;

    // auto-precharge takes effect at the ACT plus tRAS here, so tRP runs from there
    c = phy.cycle + 300;
    row_cmd(c, slot(CMD_ACT, 0, 3, 0, 'h44));
    read(c + 10, slot(CMD_RDA, 0, 3, 0, 'h44, 2), '0);
    row_cmd(c + 28, slot(CMD_ACT, 0, 3, 0, 'h45));
    wait_until(c + 40);
    expect_error("tRP after auto-precharge");
    row_cmd(c + 60, slot(CMD_PREPB, 0, 3, 0));
    wait_until(c + 70);
    expect_none("close");

    // no command while the update acknowledge is high
    c = phy.cycle + 4;
    row_cmd(c + 1, slot(CMD_ACT, 0, 4, 3, 'h46));
    @(negedge clk);
    dfi.phyupd_ack = 1'b1;
    wait_until(c + 3);
    @(negedge clk);
    dfi.phyupd_ack = 1'b0;
    expect_error("dfi_phyupd_ack high");

    // init list order, payloads and WAIT spacing after a DRAM reset
    begin
      mdn_mrw_entry_t list[$];
      list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0a01});
      list.push_back('{kind: MRW_KIND_WAIT, rsvd: '0, payload: 16'd10});
      list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0b02});
      list.push_back('{kind: MRW_KIND_END, rsvd: '0, payload: '0});
      list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0c03});
      @(negedge clk);
      dfi.reset_n = 1'b0;
      repeat (4) @(negedge clk);
      dfi.reset_n = 1'b1;
      repeat (2) @(negedge clk);
      phy.dram.refresh_check = 0;
      phy.dram.set_mode_list(list, 5, 1, 2);
      c = phy.cycle + 4;
      row_cmd(c, slot(CMD_MRW, 0, 0, 0, 0, 0, 'h0a01));
      row_cmd(c + 12, slot(CMD_MRW, 0, 0, 0, 0, 0, 'h0b02));
      row_cmd(c + 22, slot(CMD_MRW, 1, 0, 0, 0, 0, 'h0a01));
      row_cmd(c + 27, slot(CMD_MRW, 1, 0, 0, 0, 0, 'h0b02));
      wait_until(c + 30);
      expect_error("only 5 cycles after the previous one");
      row_cmd(c + 40, slot(CMD_MPC, 1, 0, 0, 0, 0, 'h0005));
      wait_until(c + 42);
      expect_error("expected CMD_MPC 0005 to rank 0");
      row_cmd(c + 50, slot(CMD_ACT, 0, 0, 0, 1));
      wait_until(c + 52);
      expect_error("during the init sequence");
    end

    // command during DRAM reset
    c = phy.cycle + 10;
    row_cmd(c, slot(CMD_ACT, 0, 0, 0, 1));
    wait_until(c - 2);
    @(negedge clk);
    dfi.reset_n = 1'b0;
    wait_until(c + 3);
    expect_error("while the DRAM reset is asserted");

    capture_errors = 0;
    if (error_count != 0) $fatal(1, "%0d model errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
