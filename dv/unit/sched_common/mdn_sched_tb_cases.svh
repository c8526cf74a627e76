  function automatic int find_read(mdn_coord_t c);
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rd_tab[i].valid && rd_tab[i].coord == c) return i;
    end
    return -1;
  endfunction

  function automatic int find_write(mdn_coord_t c);
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wr_tab[i].queued && wr_tab[i].coord == c) return i;
    end
    return -1;
  endfunction

  // wait until nothing of line c is queued
  task automatic wait_served(mdn_coord_t c, longint limit, string what);
    longint start;
    start = cycle;
    @(posedge clk);
    while (find_read(c) >= 0 || find_write(c) >= 0 || req_q.size() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "%s not served within %0d cycles", what, limit);
    end
    $display("%s served after %0d cycles", what, cycle - start);
  endtask

  task automatic run_traffic(longint n);
    traffic_on = 1;
    wait_cycles(n);
    traffic_on = 0;
  endtask

  // keep a few row hits to one bank queued
  bit     stream_on;
  mdn_coord_t stream_base;
  int     stream_prio;

  always @(negedge clk) begin
    if (rst_n && stream_on && req_q.size() == 0 && pending() < RQ_DEPTH / 2) begin
      mdn_coord_t c;
      c = stream_base;
      c.col = COL_W'($urandom_range((1 << COL_W) - 1));
      push(0, 0, c, stream_prio);
    end
  end

  initial stream_on = 0;

  task automatic case_random();
    int resets;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    begin
      int policy;
      if ($value$plusargs("policy=%d", policy)) cfg_sched.page_policy = mdn_page_e'(policy);
    end
    for (int i = 0; i < resets; i++) begin
      run_traffic(traffic_cycles / (resets + 1) + $urandom_range(500));
      do_reset($urandom_range(1, 4));
      // an access in the first cycle after reset
      push(0, 0, rand_coord(), 0);
      push(1, 1, rand_coord(), 0);
    end
    run_traffic(traffic_cycles / (resets + 1));
    wait_drained(20000);
  endtask

  task automatic case_review();
    mdn_coord_t line_x0;
    mdn_coord_t line_x1;
    mdn_coord_t line_y;
    cfg_sched.page_policy = PAGE_OPEN;
    cfg_sched.wm_high = (WQ_IDX_W + 1)'(WQ_DEPTH * 3 / 4);
    cfg_sched.wm_low = (WQ_IDX_W + 1)'(WQ_DEPTH / 4);
    cfg_sched.age_limit = '1;
    snipe_pct = 0;
    merge_pct = 0;
    line_x0 = at(0, 0, 0, 1, 0);
    line_x1 = at(0, 0, 0, 1, 1);
    line_y = at(0, 0, 0, 2, 2);

    // row X of bank 0 open, then W to X and a younger R to Y
    push(0, 0, line_x0, 0);
    wait_drained(500);
    push(1, 0, line_x1, 0);
    push(0, 0, line_y, 0);
    wait_served(line_y, 200, "read to another row behind a write hit");
    wait_drained(500);

    // again with reads to other banks pending all the time and refresh running
    ref_period = 400;
    cfg_sched.age_limit = 1000;
    push(0, 0, line_x0, 0);
    wait_drained(500);
    stream_base = at(0, 1, 1, 3, 0);
    stream_prio = 0;
    stream_on = 1;
    wait_cycles(50);
    push(1, 0, line_x1, 0);
    push(0, 0, line_y, 0);
    wait_served(line_y, 300, "read behind a write hit, with traffic and refresh");
    wait_served(line_x1, 2000, "write below the watermark, by aging");
    stream_on = 0;
    wait_drained(2000);
  endtask

  task automatic case_dr5();
    int policy;
    snipe_pct = 100;
    merge_pct = 0;
    rows = 3;
    cols = 4;
    bank_span = 2;
    for (int round = 0; round < 3; round++) begin
      cfg_sched.page_policy = mdn_page_e'(round);
      for (int i = 0; i < 40; i++) begin
        push(0, 0, rand_coord(), 0);
        if (i % 3 == 0) push(1, 0, rand_coord(), 0);
        wait_cycles($urandom_range(5, 40));
      end
      wait_drained(5000);
    end
    policy = 0;
    run_traffic(traffic_cycles);
    wait_drained(20000);
    $display("same-cycle inserts behind PRE %0d, ACT %0d, RDA or WRA %0d", n_snipe_pre,
             n_snipe_act, n_snipe_auto);
    if (n_snipe_pre == 0 || n_snipe_act == 0 || n_snipe_auto == 0)
      $fatal(1, "a same-cycle insert kind never happened");
  endtask

  task automatic case_dr4();
    cfg_sched.wm_high = (WQ_IDX_W + 1)'(WQ_DEPTH / 2);
    cfg_sched.wm_low = (WQ_IDX_W + 1)'(WQ_DEPTH / 8);
    cfg_sched.age_limit = '1;
    partial_pct = 100;
    rd_pct = 30;
    wr_pct = 100;
    run_traffic(traffic_cycles);
    wait_drained(20000);

    // writes only, all partial, then a quiesce with the fills still queued
    rd_pct = 0;
    run_traffic(300);
    quiesce = 1'b1;
    wait_drained(5000);
    if (!sched_empty) $fatal(1, "queue not empty after the quiesce drain");
    quiesce = 1'b0;
  endtask

  task automatic case_page();
    // no inserts behind closes, so the idle checks see no new traffic
    snipe_pct = 0;

    // open: rows stay open after the traffic
    cfg_sched.page_policy = PAGE_OPEN;
    run_traffic(3000);
    wait_drained(20000);
    wait_cycles(200);
    $display("open policy: %0d banks open when idle", model_open_banks);
    if (model_open_banks == 0) $fatal(1, "open policy closed every bank");

    // closed: auto-precharge, nothing left open
    cfg_sched.page_policy = PAGE_CLOSED;
    n_rda = 0;
    n_wra = 0;
    run_traffic(3000);
    wait_drained(20000);
    wait_cycles(60);
    $display("closed policy: RDA %0d WRA %0d, %0d banks open when idle", n_rda, n_wra,
             model_open_banks);
    if (model_open_banks != 0) $fatal(1, "closed policy left banks open");
    if (n_rda == 0 || n_wra == 0) $fatal(1, "closed policy issued no auto-precharge");

    // timeout: banks close after the idle time, not before
    cfg_sched.page_policy = PAGE_OPEN;
    cfg_sched.page_timeout = 60;
    run_traffic(2000);
    wait_drained(20000);
    cfg_sched.page_policy = PAGE_TIMEOUT;
    wait_cycles(20);
    $display("timeout policy: %0d banks open 20 cycles after idle", model_open_banks);
    if (model_open_banks == 0) $fatal(1, "timeout policy closed banks early");
    wait_cycles(120);
    $display("timeout policy: %0d banks open 140 cycles after idle", model_open_banks);
    if (model_open_banks != 0) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_dram.bank_open[b])
          $display("bank %0d open: scheduler open %0b idle %0d idle close %0b pre_ok %0b", b,
                   u_dut.cmdq_bank_open[b], u_dut.u_cmdq.bank_idle_q[b],
                   u_dut.pick_idle_pre_s1[b], pre_ok[b]);
      end
      $fatal(1, "timeout policy left banks open");
    end

    // switched at run time under traffic
    policy_switch = 300;
    run_traffic(traffic_cycles);
    policy_switch = 0;
    wait_drained(20000);
  endtask

  task automatic case_aging();
    mdn_coord_t late;
    cfg_sched.age_limit = 200;
    snipe_pct = 0;
    stream_base = at(0, 0, 0, 1, 0);
    stream_prio = 3;
    stream_on = 1;
    wait_cycles(100);
    // low priority read to another bank
    late = at(0, 0, 1, 2, 5);
    push(0, 0, late, 0);
    wait_served(late, 500, "low priority read to another bank");
    // and one to another row of the streamed bank
    late = at(0, 0, 0, 2, 6);
    push(0, 0, late, 0);
    wait_served(late, 500, "low priority read to another row of the streamed bank");
    // a write under the watermark while reads keep coming
    late = at(0, 1, 0, 2, 7);
    push(1, 0, late, 0);
    wait_served(late, 800, "write below the watermark");
    stream_on = 0;
    wait_drained(5000);
  endtask

  task automatic case_quiesce();
    mdn_coord_t w[3];
    cfg_sched.age_limit = '1;
    cfg_sched.wm_high = (WQ_IDX_W + 1)'(WQ_DEPTH * 3 / 4);
    cfg_sched.wm_low = (WQ_IDX_W + 1)'(WQ_DEPTH / 4);
    snipe_pct = 0;
    stream_base = at(0, 0, 0, 1, 0);
    stream_prio = 0;
    stream_on = 1;
    for (int i = 0; i < 3; i++) begin
      w[i] = at(0, 1, 1, 2, i);
      push(1, i == 0, w[i], 0);
    end
    wait_cycles(1000);
    if (find_write(w[1]) < 0) $fatal(1, "a write below the low watermark issued without cause");
    quiesce = 1'b1;
    for (int i = 0; i < 3; i++) wait_served(w[i], 300, "write under quiesce");
    stream_on = 0;
    wait_drained(2000);
    if (!sched_empty) $fatal(1, "queue not empty after the quiesce drain");
    quiesce = 1'b0;
  endtask

  task automatic case_perf_seq();
    real per_cycle;
    cfg_sched.page_policy = PAGE_OPEN;
    snipe_pct = 0;
    merge_pct = 0;
    ref_period = 0;
    seq_mode = 1;
    traffic_on = 1;
    wait_cycles(500);
    win_cols = 0;
    measuring = 1;
    win_start = cycle;
    wait_cycles(5000);
    measuring = 0;
    traffic_on = 0;
    per_cycle = real'(win_cols) / real'(cycle - win_start);
    $display("RESULT sequential reads: %0d column commands in %0d cycles, %0.3f per cycle, %0.1f%% of the data bus",
             win_cols, cycle - win_start, per_cycle, 200.0 * per_cycle);
    wait_drained(5000);
  endtask

  task automatic case_perf_rand();
    real acts;
    real bound;
    real rank_rate;
    cfg_sched.page_policy = PAGE_CLOSED;
    snipe_pct = 0;
    merge_pct = 0;
    ref_period = 0;
    rd_pct = 100;
    rows = 1 << (ROW_W > 12 ? 12 : ROW_W);
    cols = 1 << COL_W;
    prio_rand = 0;
    traffic_on = 1;
    wait_cycles(500);
    win_acts = 0;
    win_rows = 0;
    win_cols = 0;
    measuring = 1;
    win_start = cycle;
    wait_cycles(5000);
    measuring = 0;
    traffic_on = 0;
    acts = real'(win_acts) / real'(cycle - win_start);
    // bound: activate spacing and window per rank, one row slot, one line per two cycles
    rank_rate = 1.0 / real'(cfg_timing.trrd_s);
    if (4.0 / real'(cfg_timing.tfaw) < rank_rate) rank_rate = 4.0 / real'(cfg_timing.tfaw);
    bound = rank_rate * (cfg_two_ranks ? 2.0 : 1.0);
    if (bound > 1.0) bound = 1.0;
    if (bound > 0.5) bound = 0.5;
    $display("RESULT random reads: %0d ACT, %0d row commands, %0d reads in %0d cycles",
             win_acts, win_rows, win_cols, cycle - win_start);
    $display("RESULT random reads: %0.3f ACT per cycle against a bound of %0.3f, %0.1f%%",
             acts, bound, 100.0 * acts / bound);
    wait_drained(5000);
  endtask

  task automatic run_case(string name);
    case (name)
      "random": case_random();
      "review": case_review();
      "dr5": case_dr5();
      "dr4": case_dr4();
      "page": case_page();
      "aging": case_aging();
      "quiesce": case_quiesce();
      "perf_seq": case_perf_seq();
      "perf_rand": case_perf_rand();
      default: $fatal(1, "unknown case %s", name);
    endcase
  endtask
