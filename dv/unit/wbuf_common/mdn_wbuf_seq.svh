// wait until the entry of a line is ready for the scheduler
task automatic wait_ready(int line);
  int start;
  start = cycle;
  while (line_young[line] < 0 || !wbuf_cmdq_wr_ready[line_young[line]] ||
           !ready_hist1[line_young[line]]) begin
    @(posedge clk);
    if (cycle - start > 200) $fatal(1, "entry of line %0d never ready", line);
  end
endtask

task automatic wait_until(int target);
  while (cycle < target) @(posedge clk);
endtask

// quiet environment for directed cases
task automatic directed_setup();
  knob_random_host = 1'b0;
  knob_pick_pct = 0;
  knob_cas_pct = 100;
  knob_sink_pct = 100;
  knob_fault_pct = 0;
  knob_corr_pct = 0;
  knob_lat_min = 4;
  knob_lat_max = 4;
  knob_hold_dec = 1'b0;
  twl = 4;
endtask

// read into a fresh slot and wait until it passed the ordering point
task automatic read_line(int line);
  send_wait(make_read(line));
endtask

// DR1: a merge racing the WR pick, with a fill on the write port
task automatic seq_dr1();
  directed_setup();
  // gap 1 gives back-to-back fills, as a failed subchannel flushes its reads
  for (int gap = 2; gap >= 1; gap--) begin
    knob_dec_gap = gap;
    for (int pick_offset = -2; pick_offset <= 2; pick_offset++) begin
      for (int fill_offset = -1; fill_offset <= 3; fill_offset++) begin
        int entry;
        int start;
        twl = (fill_offset == 3) ? 5 : 4;
        send_wait(make_write(0, '1));
        knob_cas_pct = 0;
        send_wait(make_write(1, 64'h0000_0000_0000_FF0F));
        if (gap == 1) send_wait(make_write(2, 64'h0000_0000_0000_F0FF));
        entry = line_young[0];
        wait_ready(0);
        knob_hold_dec = 1'b1;
        knob_cas_pct  = 100;
        while (ret_q.size() < 3 - gap) @(posedge clk);
        knob_cas_pct = 0;
        wait_cycles(6);
        start = cycle + 1;
        force_pick_idx = entry;
        force_pick_cycle = start + pick_offset;
        dec_release_cycle = start + fill_offset;
        if (pick_offset < 0) wait_until(force_pick_cycle);
        send(make_write(0, 64'hF0F0_0000_0000_00FF));
        wait_cycles(3);
        send(make_write(0, 64'h0F00_0000_FFFF_0000));
        wait_cycles(12);
        read_line(0);
        read_line(1);
        knob_cas_pct = 100;
        drain();
        knob_pick_pct = 0;
      end
    end
  end
  knob_dec_gap = 2;
  if (cover_merge_before_pick == 0 || cover_merge_held_by_fill == 0 || cover_merge_at_pick == 0 ||
      cover_s2_forced == 0)
    $fatal(1, "merge race not covered");
endtask

// DR2: corrected lines against partial writes and later writes
task automatic seq_dr2();
  int count_before;
  directed_setup();
  knob_corr_pct = 100;

  // a fill that comes back corrected never queues a write-back
  count_before  = stat_wb;
  send_wait(make_write(2, 64'h0000_FFFF_0000_FFFF));
  drain();
  if (stat_wb != count_before) $fatal(1, "fill queued a write-back");

  // a partial write after the read: the read's write-back is dropped
  knob_cas_pct = 0;
  read_line(3);
  send_wait(make_write(3, 64'h00FF_0000_0000_0000));
  knob_cas_pct = 100;
  drain();
  if (stat_wb != count_before) $fatal(1, "write-back not dropped after a same-line write");

  // a write to another line also drops it
  knob_cas_pct = 0;
  read_line(4);
  send_wait(make_write(5, '1));
  knob_cas_pct = 100;
  drain();
  if (stat_wb != count_before) $fatal(1, "write-back not dropped after a write");

  // the write passed and retired count_before the corrected line came back
  knob_cas_pct  = 100;
  knob_hold_dec = 1'b1;
  read_line(4);
  while (ret_q.size() == 0) @(posedge clk);
  send_wait(make_write(4, '1));
  knob_pick_pct = 100;
  wait_cycles(30);
  knob_hold_dec = 1'b0;
  drain();
  if (stat_wb != count_before) $fatal(1, "stale write-back after a retired write");

  // no write in between: the write-back happens and carries the read line
  knob_pick_pct = 0;
  read_line(4);
  drain();
  if (stat_wb != count_before + 1) $fatal(1, "write-back missing");

  // a read that finds the write-back entry is forwarded from it
  knob_corr_pct = 0;
  read_line(4);
  read_line(4);
  send_wait(make_write(4, 64'h1));
  drain();
endtask

// DR3: poisoned fill, forward, fill from the poisoned entry, overwrite
task automatic seq_dr3();
  int entry;
  directed_setup();
  knob_fault_pct = 100;
  send_wait(make_write(0, 64'h0000_0000_FFFF_FFFF));
  knob_fault_pct = 0;
  wait_ready(0);
  read_line(0);
  wait_cycles(10);
  if (stat_poison_fwd != 1) $fatal(1, "forward from a poisoned entry not poisoned");

  // merge that leaves strobes clear keeps the poison
  send_wait(make_write(0, 64'h0000_00FF_0000_0000));
  wait_ready(0);
  read_line(0);
  wait_cycles(10);
  if (stat_poison_fwd != 2) $fatal(1, "poison lost on a partial merge");

  // pick the entry, then a partial write fills from it
  entry = line_young[0];
  force_pick_idx = entry;
  force_pick_cycle = cycle + 1;
  wait_cycles(2);
  send_wait(make_write(0, 64'h00FF_0000_0000_0000));
  wait_ready(0);
  read_line(0);
  wait_cycles(10);
  if (stat_poison_fwd != 3) $fatal(1, "fill from a poisoned entry not poisoned");

  // a full overwrite clears it
  send_wait(make_write(0, '1));
  read_line(0);
  wait_cycles(10);
  if (stat_poison_fwd != 3) $fatal(1, "full overwrite did not clear the poison");
  drain();

  // the poisoned line from DRAM poisons the fill, and merges that set every strobe clear it
  knob_fault_pct = 100;
  send_wait(make_write(1, 64'hFFFF_FFFF_FFFF_FF00));
  knob_fault_pct = 0;
  drain();
  read_line(1);
  drain();
  send_wait(make_write(1, 64'h0000_0000_0000_000F));
  send_wait(make_write(1, 64'h0000_0000_0000_00F0));
  wait_ready(1);
  read_line(1);
  drain();
  send_wait(make_write(1, 64'h0000_0000_0000_0001));
  read_line(1);
  drain();
endtask

// fills take the write port while host merges stream
task automatic seq_fill_port();
  directed_setup();
  knob_cas_pct = 0;
  for (int line = 0; line < 4; line++) send_wait(make_write(line, 64'h0F0F_0F0F_0F0F_0F0F));
  knob_lat_min = 1;
  knob_lat_max = 1;
  knob_dec_gap = 1;
  knob_cas_pct = 100;
  for (int i = 0; i < 40; i++) begin
    send(make_write(i % 4, 64'h1 << (i % 64)));
    if (i % 5 == 0) send(make_read(i % 4));
  end
  drain();
  if (stat_wr_stall_fill == 0) $fatal(1, "host writes never stalled behind a fill");
endtask

// a forward that gets the read port late keeps its entry
task automatic seq_late_forward();
  int entry;
  directed_setup();
  send_wait(make_write(2, '1));
  send_wait(make_write(3, '1));
  wait_ready(2);
  knob_sink_pct = 0;
  read_line(3);
  read_line(3);
  read_line(2);
  entry = line_young[2];
  force_pick_idx = entry;
  force_pick_cycle = cycle + 1;
  wait_cycles(20);
  // reuse pressure: the other entries turn over while the forward waits
  knob_pick_pct = 100;
  for (int i = 0; i < 40; i++) send_wait(make_write(4 + i % 2, '1));
  wait_cycles(30);
  knob_sink_pct = 100;
  drain();

  // the fill variant: a partial write fills from an entry that is still incomplete
  knob_pick_pct = 0;
  knob_cas_pct  = 0;
  send_wait(make_write(2, 64'hFF00));
  knob_sink_pct = 0;
  read_line(2);
  send_wait(make_write(2, 64'h00FF));
  knob_cas_pct  = 100;
  knob_pick_pct = 100;
  wait_cycles(40);
  knob_sink_pct = 100;
  drain();
endtask

// model counterexamples
task automatic seq_model();
  int older;
  directed_setup();

  // the youngest entry retires while an older one waits for a forward
  send_wait(make_write(1, '1));
  send_wait(make_write(0, '1));
  wait_ready(0);
  knob_sink_pct = 0;
  read_line(1);
  read_line(1);
  read_line(0);
  older = line_young[0];
  send_wait(make_write(0, '1));
  knob_pick_pct = 100;
  while (line_young[0] >= 0) @(posedge clk);
  wait_cycles(10);
  read_line(0);
  wait_cycles(10);
  knob_sink_pct = 100;
  drain();
  knob_pick_pct = 0;

  // the line's entry index comes back while the older entry is held
  knob_sink_pct = 0;
  send_wait(make_write(5, '1));
  read_line(5);
  read_line(5);
  read_line(5);
  send_wait(make_write(5, '1));
  knob_pick_pct = 100;
  wait_cycles(20);
  send_wait(make_write(5, 64'h3));
  send_wait(make_write(5, '1));
  wait_cycles(20);
  knob_sink_pct = 100;
  drain();
  if (older < 0) $fatal(1, "no older entry");
endtask

// random traffic with backpressure and resets
task automatic seq_random(int phases, bit with_reset);
  for (int p = 0; p < phases; p++) begin
    knob_random_host = 1'b1;
    knob_lines = (p % 3 == 0) ? 2 : NUM_LINES;
    knob_req_pct = $urandom_range(30, 100);
    knob_write_pct = $urandom_range(30, 80);
    knob_pick_pct = $urandom_range(5, 80);
    knob_cas_pct = $urandom_range(20, 100);
    knob_sink_pct = $urandom_range(10, 100);
    knob_fault_pct = $urandom_range(0, 20);
    knob_corr_pct = $urandom_range(0, 40);
    knob_lat_min = $urandom_range(2, 6);
    knob_lat_max = knob_lat_min + $urandom_range(0, 10);
    knob_dec_gap = ($urandom_range(0, 3) == 0) ? 1 : 2;
    wait_cycles($urandom_range(1500, 3000));
    if (with_reset && p % 2 == 1) begin
      int start;
      core_reset($urandom_range(1, 4));
      // an access in the first cycle after reset
      knob_random_host = 1'b0;
      send(make_write($urandom_range(0, NUM_LINES - 1), rand_strb()));
      start = stat_writes;
      wait_cycles(3);
      if (stat_writes == start) $fatal(1, "first access after reset not accepted");
      if (last_accept_cycle - stat_resets < 0) $fatal(1, "bad accept cycle");
    end else begin
      drain();
      check_memory();
    end
  end
endtask

// correction write-backs queued while fills hold the write port and host reads stream
function automatic logic [LINE_BYTES-1:0] partial_strb();
  logic [LINE_BYTES-1:0] s;
  s = {$urandom, $urandom};
  s[0] = 1'b1;
  s[LINE_BYTES-1] = 1'b0;
  return s;
endfunction

task automatic wait_cas_done();
  bit busy;
  do begin
    @(posedge clk);
    busy = pend_valid || req_on_bus || host_q.size() > 0;
    for (int i = 0; i < RQ_DEPTH; i++) busy |= rq[i].valid;
  end while (busy);
endtask

task automatic seq_wb_collide(int rounds);
  int windows;
  int loads_busy;
  int corr_line;
  int stream_line;
  directed_setup();
  knob_dec_gap = 1;
  knob_lat_min = 2;
  knob_lat_max = 2;
  corr_line = 4;
  stream_line = 5;
  windows = 0;
  loads_busy = 0;
  for (int round = 0; round < rounds; round++) begin
    int fills;
    int clean_reads;
    bit shuffle;
    fills = 1 + round % 3;
    clean_reads = (round / 3) % 2;
    shuffle = (round / 6) % 2;

    // the first fill goes out ahead of everything else
    knob_hold_dec = 1'b1;
    knob_corr_pct = 0;
    knob_cas_pct = 100;
    send_wait(make_write(0, partial_strb()));
    wait_cas_done();

    // a waiting forward closes the entry, so the next partial write fills from it
    knob_cas_pct = 0;
    read_line(0);
    send_wait(make_write(0, partial_strb()));
    for (int line = 1; line <= fills; line++) send_wait(make_write(line, partial_strb()));

    // return order: DRAM fills, clean reads, the corrected read, or all shuffled
    if (!shuffle) begin
      knob_cas_pct = 100;
      wait_cas_done();
      for (int i = 0; i < clean_reads; i++) begin
        read_line(stream_line);
        wait_cas_done();
      end
      knob_corr_pct = 100;
      read_line(corr_line);
      wait_cas_done();
    end else begin
      for (int i = 0; i < clean_reads; i++) read_line(stream_line);
      read_line(corr_line);
      knob_corr_pct = 100;
      knob_cas_pct  = 100;
      wait_cas_done();
    end
    knob_corr_pct = 0;

    // host reads keep arriving while the lines come back
    for (int i = 0; i < 16; i++) begin
      int line;
      line = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 3) : stream_line;
      send(make_read(line));
    end
    knob_hold_dec = 1'b0;
    repeat (40) begin
      @(negedge clk);
      #1;
      if (u_dut.wb_valid_q && !u_dut.wb_slot_q && u_dut.req_rd_s1) windows++;
      if (u_dut.wb_load && (u_dut.fill_count_d != '0 || u_dut.fwd_order_fill_pending)) loads_busy++;
    end
    drain();
    check_memory();
  end
  $display("write-back cover: queued with the write port busy %0d, host read in the wait %0d",
           loads_busy, windows);
  if (loads_busy < rounds / 4 || windows < rounds / 4) $fatal(1, "write-back wait not covered");
endtask

task automatic run_test(string test);
  case (test)
    "dr1": seq_dr1();
    "dr2": seq_dr2();
    "dr3": seq_dr3();
    "review": begin
      seq_fill_port();
      seq_late_forward();
      if (cover_held_after_fetch == 0) $fatal(1, "no forward waited past the fetch");
    end
    "model": begin
      seq_model();
      if (cover_stale_older_skipped == 0) $fatal(1, "no read passed over an older entry");
    end
    "random": seq_random(8, 1'b0);
    "reset": seq_random(8, 1'b1);
    "wb_collide": seq_wb_collide(24);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
