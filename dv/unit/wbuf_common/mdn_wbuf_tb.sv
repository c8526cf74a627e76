module tb;
  import mdn_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_LINES = 6;
  localparam int WATCHDOG_CYCLES = 4000;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic                          host_wbuf_req_valid;
  mdn_line_req_t                 host_wbuf_req;
  logic                          wbuf_host_rd_ready;
  logic                          wbuf_host_wr_ready;
  logic                          wbuf_host_wdone_valid;
  logic                          wbuf_host_wdone_port;
  logic          [   BTAG_W-1:0] wbuf_host_wdone_btag;
  logic                          wbuf_host_fwd_valid;
  logic                          host_wbuf_fwd_ready;
  logic          [RB_SLOT_W-1:0] wbuf_host_fwd_slot;
  logic                          wbuf_host_fwd_poison;
  logic          [LINE_BITS-1:0] wbuf_host_fwd_data;
  logic                          wbuf_cmdq_rd_ins_valid;
  logic          [ RQ_IDX_W-1:0] wbuf_cmdq_rd_ins_idx;
  mdn_cq_ins_t                   wbuf_cmdq_rd_ins;
  logic                          wbuf_cmdq_wr_ins_valid;
  logic          [ WQ_IDX_W-1:0] wbuf_cmdq_wr_ins_idx;
  mdn_cq_ins_t                   wbuf_cmdq_wr_ins;
  logic          [ RQ_DEPTH-1:0] cmdq_wbuf_rq_free;
  logic          [ WQ_DEPTH-1:0] wbuf_cmdq_wr_ready;
  logic                          sched_wbuf_wr_pick_valid;
  logic          [ WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx;
  logic                          phy_wbuf_fetch_valid;
  logic          [ WQ_IDX_W-1:0] phy_wbuf_fetch_idx;
  logic                          wbuf_enc_valid;
  logic          [LINE_BITS-1:0] wbuf_enc_data;
  logic                          wbuf_enc_poison;
  logic                          dec_wbuf_valid;
  mdn_rdline_t                   dec_wbuf_line;
  logic                          wbuf_pwr_busy;
  logic                          wbuf_evt_fwd;
  logic                          wbuf_evt_merge;

  mdn_wbuf u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_wbuf_req_valid     (host_wbuf_req_valid),
      .host_wbuf_req           (host_wbuf_req),
      .wbuf_host_rd_ready      (wbuf_host_rd_ready),
      .wbuf_host_wr_ready      (wbuf_host_wr_ready),
      .wbuf_host_wdone_valid   (wbuf_host_wdone_valid),
      .wbuf_host_wdone_port    (wbuf_host_wdone_port),
      .wbuf_host_wdone_btag    (wbuf_host_wdone_btag),
      .wbuf_host_fwd_valid     (wbuf_host_fwd_valid),
      .host_wbuf_fwd_ready     (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot      (wbuf_host_fwd_slot),
      .wbuf_host_fwd_poison    (wbuf_host_fwd_poison),
      .wbuf_host_fwd_data      (wbuf_host_fwd_data),
      .wbuf_cmdq_rd_ins_valid  (wbuf_cmdq_rd_ins_valid),
      .wbuf_cmdq_rd_ins_idx    (wbuf_cmdq_rd_ins_idx),
      .wbuf_cmdq_rd_ins        (wbuf_cmdq_rd_ins),
      .wbuf_cmdq_wr_ins_valid  (wbuf_cmdq_wr_ins_valid),
      .wbuf_cmdq_wr_ins_idx    (wbuf_cmdq_wr_ins_idx),
      .wbuf_cmdq_wr_ins        (wbuf_cmdq_wr_ins),
      .cmdq_wbuf_rq_free       (cmdq_wbuf_rq_free),
      .wbuf_cmdq_wr_ready      (wbuf_cmdq_wr_ready),
      .sched_wbuf_wr_pick_valid(sched_wbuf_wr_pick_valid),
      .sched_wbuf_wr_pick_idx  (sched_wbuf_wr_pick_idx),
      .phy_wbuf_fetch_valid    (phy_wbuf_fetch_valid),
      .phy_wbuf_fetch_idx      (phy_wbuf_fetch_idx),
      .wbuf_enc_valid          (wbuf_enc_valid),
      .wbuf_enc_data           (wbuf_enc_data),
      .wbuf_enc_poison         (wbuf_enc_poison),
      .dec_wbuf_valid          (dec_wbuf_valid),
      .dec_wbuf_line           (dec_wbuf_line),
      .wbuf_pwr_busy           (wbuf_pwr_busy),
      .wbuf_evt_fwd            (wbuf_evt_fwd),
      .wbuf_evt_merge          (wbuf_evt_merge)
  );

  // knobs
  int unsigned                    seed = 1;
  int                             knob_req_pct = 60;
  int                             knob_write_pct = 55;
  int                             knob_pick_pct = 40;
  int                             knob_cas_pct = 50;
  int                             knob_sink_pct = 70;
  int                             knob_fault_pct = 10;
  int                             knob_corr_pct = 15;
  int                             knob_dec_gap = 2;
  int                             knob_lat_min = 4;
  int                             knob_lat_max = 12;
  int                             knob_lines = NUM_LINES;
  bit                             knob_random_host = 1'b0;
  bit                             knob_hold_dec = 1'b0;
  int                             dec_release_cycle = -1;
  int                             force_pick_cycle = -1;
  int                             force_pick_idx = 0;
  int                             twl = 4;

  // statistics
  int                             stat_reads;
  int                             stat_writes;
  int                             stat_fwd;
  int                             stat_merge;
  int                             stat_fills;
  int                             stat_fill_fwd;
  int                             stat_wb;
  int                             stat_poison_fwd;
  int                             stat_enc;
  int                             stat_resets;
  int                             stat_wr_stall_fill;
  int                             cover_merge_before_pick;
  int                             cover_merge_held_by_fill;
  int                             cover_merge_at_pick;
  int                             cover_s2_forced;
  int                             cover_held_after_fetch;
  int                             cover_fill_held_after_fetch;
  int                             cover_stale_older_skipped;

  // cycle count and progress
  int                             cycle;
  int                             last_progress;

  // reference model, in ordering-point order
  logic          [ LINE_BITS-1:0] ref_data                    [NUM_LINES];
  logic          [LINE_BYTES-1:0] ref_pois                    [NUM_LINES];
  logic          [ LINE_BITS-1:0] dram_data                   [NUM_LINES];
  bit                             dram_pois                   [NUM_LINES];
  int                             line_wr_flight              [NUM_LINES];
  bit                             corr_valid                  [NUM_LINES];
  logic          [ LINE_BITS-1:0] corr_data                   [NUM_LINES];

  // expected content of each write entry
  bit                             ent_live                    [ WQ_DEPTH];
  int                             ent_line                    [ WQ_DEPTH];
  bit                             ent_fill_wait               [ WQ_DEPTH];
  bit                             ent_fault                   [ WQ_DEPTH];
  bit                             ent_wb                      [ WQ_DEPTH];
  logic          [ LINE_BITS-1:0] ent_data                    [ WQ_DEPTH];
  logic          [LINE_BYTES-1:0] ent_pois                    [ WQ_DEPTH];
  int                             line_young                  [NUM_LINES];

  // return slots
  bit                             slot_busy                   [ RB_SLOTS];
  int                             slot_line                   [ RB_SLOTS];
  logic          [ LINE_BITS-1:0] slot_data                   [ RB_SLOTS];
  bit                             slot_pois                   [ RB_SLOTS];

  // host queue for directed sequences
  mdn_line_req_t                  host_q                      [        $];
  bit                             req_on_bus;
  bit                             pend_valid;
  mdn_line_req_t                  pend_req;
  int                             accept_cycle;
  int                             last_accept_cycle;
  int                             wdone_expect;

  // command queue and scheduler model
  typedef struct {
    bit        valid;
    int        line;
    mdn_rtag_t tag;
    longint    seq;
  } tb_q_t;
  tb_q_t                 rq          [RQ_DEPTH];
  tb_q_t                 wq          [WQ_DEPTH];
  longint                ins_seq;
  logic   [WQ_DEPTH-1:0] ready_hist1;
  logic   [WQ_DEPTH-1:0] ready_hist2;
  int                    last_pick;

  typedef struct {
    int cycle;
    int idx;
    int line;
  } tb_fetch_t;
  tb_fetch_t fetch_q         [$];
  int        enc_expect_idx;
  int        enc_expect_line;
  bit        enc_expect;

  typedef struct {
    int          due;
    mdn_rdline_t line;
  } tb_ret_t;
  tb_ret_t ret_q    [$];
  int      last_dec;

  function automatic mdn_coord_t line_coord(int id);
    mdn_coord_t c;
    c = '0;
    c.col = COL_W'(id * 5 + 1);
    c.row = ROW_W'(id % 3);
    c.bank = BA_W'(id % 2);
    c.rank = RANK_W'(id / 4);
    return c;
  endfunction

  function automatic int coord_line(mdn_coord_t c);
    for (int i = 0; i < NUM_LINES; i++) begin
      if (line_coord(i) == c) return i;
    end
    $fatal(1, "unknown coordinates %h", c);
    return -1;
  endfunction

  function automatic logic [LINE_BITS-1:0] rand_line();
    logic [LINE_BITS-1:0] d;
    for (int i = 0; i < LINE_BITS / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [LINE_BYTES-1:0] rand_strb();
    int kind;
    logic [LINE_BYTES-1:0] s;
    kind = $urandom_range(0, 9);
    s = {$urandom, $urandom};
    if (kind < 4) s = '1;
    else if (kind == 4) s = 64'h0000_0000_FFFF_FFFF;
    else if (kind == 5) s = 64'hFFFF_FFFF_0000_0000;
    else if (kind == 6) s = 64'h1 << $urandom_range(0, 63);
    if (s == '0) s = 64'h1;
    return s;
  endfunction

  function automatic bit bytes_match(logic [LINE_BITS-1:0] a, logic [LINE_BITS-1:0] b,
                                     logic [LINE_BYTES-1:0] skip);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (!skip[i] && a[i*8+:8] !== b[i*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [LINE_BITS-1:0] merge_bytes(
      logic [LINE_BITS-1:0] old_data, logic [LINE_BITS-1:0] new_data, logic [LINE_BYTES-1:0] strb);
    logic [LINE_BITS-1:0] d;
    for (int i = 0; i < LINE_BYTES; i++) d[i*8+:8] = strb[i] ? new_data[i*8+:8] : old_data[i*8+:8];
    return d;
  endfunction

  // requests
  function automatic mdn_line_req_t make_write(int line, logic [LINE_BYTES-1:0] strb);
    mdn_line_req_t r;
    r = '0;
    r.write = 1'b1;
    r.port = 1'($urandom);
    r.coord = line_coord(line);
    r.prio = PRIO_W'($urandom);
    r.btag = BTAG_W'($urandom);
    r.strb = strb;
    r.data = rand_line();
    return r;
  endfunction

  function automatic mdn_line_req_t make_read(int line);
    mdn_line_req_t r;
    r = '0;
    r.coord = line_coord(line);
    r.prio = PRIO_W'($urandom);
    r.port = 1'($urandom);
    return r;
  endfunction

  function automatic int free_slot();
    int start;
    start = $urandom_range(0, RB_SLOTS - 1);
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (!slot_busy[(start+i)%RB_SLOTS]) return (start + i) % RB_SLOTS;
    end
    return -1;
  endfunction

  // reference update when the request's outcome is visible, one cycle after acceptance
  task automatic order_request(mdn_line_req_t r);
    int line;
    int idx;
    bit was_pois;
    line = coord_line(r.coord);
    was_pois = |ref_pois[line];
    if (!r.write) begin
      int s;
      s = int'(r.slot);
      slot_data[s] = ref_data[line];
      slot_pois[s] = was_pois;
      slot_line[s] = line;
      if (wbuf_evt_fwd) stat_fwd++;
      if (wbuf_cmdq_rd_ins_valid == wbuf_evt_fwd) $fatal(1, "read neither inserted nor forwarded");
      if (wbuf_cmdq_rd_ins_valid) begin
        if (wbuf_cmdq_rd_ins.tag.src != SRC_HOST || wbuf_cmdq_rd_ins.tag.idx != TAG_IDX_W'(s) ||
            wbuf_cmdq_rd_ins.coord != r.coord)
          $fatal(1, "read insertion differs from the request");
        if (line_young[line] >= 0)
          $fatal(1, "read of line %0d went to DRAM with entry %0d live", line, line_young[line]);
      end
      return;
    end
    if (!wbuf_host_wdone_valid || wbuf_host_wdone_port != r.port || wbuf_host_wdone_btag != r.btag)
      $fatal(1, "write done missing or wrong");
    ref_data[line] = merge_bytes(ref_data[line], r.data, r.strb);
    if (wbuf_cmdq_wr_ins_valid) begin
      idx = int'(wbuf_cmdq_wr_ins_idx);
      if (ent_live[idx]) $fatal(1, "entry %0d reused while live", idx);
      if (wbuf_cmdq_wr_ins.coord != r.coord || wbuf_cmdq_wr_ins.tag.src != SRC_HOST)
        $fatal(1, "write insertion differs from the request");
      ent_live[idx] = 1'b1;
      ent_line[idx] = line;
      ent_wb[idx] = 1'b0;
      ent_fault[idx] = 1'b0;
      ent_fill_wait[idx] = 1'b0;
      if (~&r.strb) begin
        if (wbuf_cmdq_rd_ins_valid) begin
          ent_fill_wait[idx] = 1'b1;
          if (wbuf_cmdq_rd_ins.tag.src != SRC_FILL || wbuf_cmdq_rd_ins.tag.idx != TAG_IDX_W'(idx))
            $fatal(1, "fill insertion differs");
          if (line_young[line] >= 0)
            $fatal(1, "fill went to DRAM with entry %0d live", line_young[line]);
          ent_fault[idx] = ($urandom_range(0, 99) < knob_fault_pct);
          stat_fills++;
        end else begin
          stat_fill_fwd++;
        end
        for (int i = 0; i < LINE_BYTES; i++) begin
          if (r.strb[i]) ref_pois[line][i] = 1'b0;
          else ref_pois[line][i] = was_pois | ent_fault[idx];
        end
      end else begin
        if (wbuf_cmdq_rd_ins_valid) $fatal(1, "full write inserted a read");
        ref_pois[line] = '0;
      end
      line_young[line] = idx;
    end else begin
      idx = line_young[line];
      if (idx < 0) $fatal(1, "write to line %0d merged with no entry", line);
      if (wbuf_cmdq_rd_ins_valid) $fatal(1, "merge inserted a read");
      if (!wbuf_evt_merge) $fatal(1, "merge not reported");
      for (int i = 0; i < LINE_BYTES; i++) if (r.strb[i]) ref_pois[line][i] = 1'b0;
      stat_merge++;
    end
    ent_data[idx] = ref_data[line];
    ent_pois[idx] = ref_pois[line];
  endtask

  task automatic order_write_back();
    int idx;
    int line;
    idx  = int'(wbuf_cmdq_wr_ins_idx);
    line = coord_line(wbuf_cmdq_wr_ins.coord);
    if (wbuf_cmdq_wr_ins.tag.src != SRC_WB) $fatal(1, "write inserted with no request");
    if (ent_live[idx]) $fatal(1, "write-back reuses live entry %0d", idx);
    if (line_young[line] >= 0)
      $fatal(1, "write-back with entry %0d of its line live", line_young[line]);
    if (|ref_pois[line] || !corr_valid[line] || corr_data[line] !== ref_data[line])
      $fatal(1, "write-back of line %0d carries stale data", line);
    ent_live[idx] = 1'b1;
    ent_line[idx] = line;
    ent_wb[idx] = 1'b1;
    ent_fill_wait[idx] = 1'b0;
    ent_fault[idx] = 1'b0;
    ent_data[idx] = ref_data[line];
    ent_pois[idx] = '0;
    line_young[line] = idx;
    stat_wb++;
  endtask

  task automatic check_enc();
    int idx;
    idx = enc_expect_idx;
    if (!wbuf_enc_valid) $fatal(1, "encoder data missing for entry %0d", idx);
    if (wbuf_enc_poison !== |ent_pois[idx])
      $fatal(1, "entry %0d poison %0b, expected %0b", idx, wbuf_enc_poison, |ent_pois[idx]);
    if (!bytes_match(wbuf_enc_data, ent_data[idx], ent_pois[idx]))
      $fatal(1, "entry %0d written with wrong data", idx);
    dram_data[enc_expect_line] = wbuf_enc_data;
    dram_pois[enc_expect_line] = wbuf_enc_poison;
    line_wr_flight[enc_expect_line]--;
    stat_enc++;
  endtask

  task automatic check_fwd();
    int s;
    s = int'(wbuf_host_fwd_slot);
    if (!slot_busy[s]) $fatal(1, "forward to idle slot %0d", s);
    if (wbuf_host_fwd_poison !== slot_pois[s])
      $fatal(1, "slot %0d forward poison %0b, expected %0b", s, wbuf_host_fwd_poison, slot_pois[s]);
    if (!slot_pois[s] && wbuf_host_fwd_data !== slot_data[s])
      $fatal(1, "slot %0d forward data differs", s);
    if (slot_pois[s]) stat_poison_fwd++;
    slot_busy[s] = 1'b0;
  endtask

  task automatic deliver(mdn_rdline_t l);
    int line;
    line = coord_line(l.coord);
    if (l.tag.src == SRC_FILL) begin
      int idx;
      idx = int'(l.tag.idx);
      if (!ent_live[idx] || !ent_fill_wait[idx])
        $fatal(1, "tb fill for entry %0d not waiting", idx);
      ent_fill_wait[idx] = 1'b0;
    end else begin
      int s;
      s = int'(l.tag.idx);
      if (l.status == ECC_UNCORR) begin
        if (!slot_pois[s]) $fatal(1, "slot %0d read poisoned line %0d, expected clean", s, line);
      end else begin
        if (slot_pois[s]) $fatal(1, "slot %0d read clean line %0d, expected poisoned", s, line);
        if (l.data !== slot_data[s]) $fatal(1, "slot %0d read line %0d with wrong data", s, line);
      end
      if (l.status == ECC_CORRECTED) begin
        corr_valid[line] = 1'b1;
        corr_data[line]  = l.data;
      end
      slot_busy[s] = 1'b0;
    end
  endtask

  // models that lose their state on a core reset
  task automatic reset_models();
    for (int i = 0; i < RQ_DEPTH; i++) rq[i].valid = 1'b0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wq[i].valid = 1'b0;
      ent_live[i] = 1'b0;
      ent_fill_wait[i] = 1'b0;
    end
    for (int i = 0; i < RB_SLOTS; i++) slot_busy[i] = 1'b0;
    for (int i = 0; i < NUM_LINES; i++) begin
      line_young[i] = -1;
      line_wr_flight[i] = 0;
      corr_valid[i] = 1'b0;
      ref_data[i] = dram_data[i];
      ref_pois[i] = dram_pois[i] ? '1 : '0;
    end
    fetch_q.delete();
    ret_q.delete();
    host_q.delete();
    req_on_bus = 1'b0;
    pend_valid = 1'b0;
    enc_expect = 1'b0;
    ready_hist1 = '0;
    ready_hist2 = '0;
    last_pick = -10;
    last_dec = -10;
    force_pick_cycle = -1;
  endtask

  // one cycle of the environment, at the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      if (wbuf_host_rd_ready || wbuf_host_wr_ready || wbuf_host_wdone_valid || wbuf_host_fwd_valid ||
          wbuf_cmdq_rd_ins_valid || wbuf_cmdq_wr_ins_valid || wbuf_enc_valid || |wbuf_cmdq_wr_ready)
        $fatal(1, "output active in reset");
      host_wbuf_req_valid <= 1'b0;
      sched_wbuf_wr_pick_valid <= 1'b0;
      phy_wbuf_fetch_valid <= 1'b0;
      dec_wbuf_valid <= 1'b0;
      host_wbuf_fwd_ready <= 1'b0;
      cmdq_wbuf_rq_free <= '1;
    end else begin
      env_cycle();
    end
  end

  task automatic env_cycle();
    logic [RQ_DEPTH-1:0] free_vec;
    bit accepted;
    bit pick_done;
    bit sink;
    cycle++;

    // queue state as the command queue shows it in this cycle
    for (int i = 0; i < RQ_DEPTH; i++) free_vec[i] = ~rq[i].valid;
    cmdq_wbuf_rq_free = free_vec;

    // outcome of last cycle's request
    if (pend_valid) begin
      order_request(pend_req);
      pend_valid = 1'b0;
      last_progress = cycle;
    end else begin
      if (wbuf_host_wdone_valid) $fatal(1, "write done with no write");
      if (wbuf_cmdq_wr_ins_valid) order_write_back();
      else if (wbuf_cmdq_rd_ins_valid) $fatal(1, "read inserted with no request");
    end

    // command queue insertion
    if (wbuf_cmdq_rd_ins_valid) begin
      int i;
      i = int'(wbuf_cmdq_rd_ins_idx);
      if (rq[i].valid) $fatal(1, "read inserted into busy entry %0d", i);
      rq[i].valid = 1'b1;
      rq[i].line  = coord_line(wbuf_cmdq_rd_ins.coord);
      rq[i].tag   = wbuf_cmdq_rd_ins.tag;
      rq[i].seq   = ins_seq++;
    end
    if (wbuf_cmdq_wr_ins_valid) begin
      int i;
      i = int'(wbuf_cmdq_wr_ins_idx);
      if (wq[i].valid) $fatal(1, "write inserted into busy entry %0d", i);
      wq[i].valid = 1'b1;
      wq[i].line  = coord_line(wbuf_cmdq_wr_ins.coord);
      wq[i].tag   = wbuf_cmdq_wr_ins.tag;
      wq[i].seq   = ins_seq++;
    end

    // write data to the encoder
    if (enc_expect) begin
      check_enc();
      enc_expect = 1'b0;
      last_progress = cycle;
    end else if (wbuf_enc_valid) begin
      $fatal(1, "encoder data with no fetch");
    end

    // return buffer sink
    sink = ($urandom_range(0, 99) < knob_sink_pct);
    host_wbuf_fwd_ready = sink;
    if (wbuf_host_fwd_valid && sink) begin
      check_fwd();
      last_progress = cycle;
    end

    // host request
    if (!req_on_bus) begin
      if (host_q.size() > 0) begin
        host_wbuf_req = host_q.pop_front();
        req_on_bus = 1'b1;
      end else if (knob_random_host && $urandom_range(0, 99) < knob_req_pct) begin
        int line;
        line = $urandom_range(0, knob_lines - 1);
        if ($urandom_range(0, 99) < knob_write_pct) begin
          host_wbuf_req = make_write(line, rand_strb());
          req_on_bus = 1'b1;
        end else if (free_slot() >= 0) begin
          host_wbuf_req = make_read(line);
          req_on_bus = 1'b1;
        end
      end
      if (req_on_bus && !host_wbuf_req.write) begin
        int s;
        s = free_slot();
        if (s < 0) $fatal(1, "no free return slot");
        host_wbuf_req.slot = RB_SLOT_W'(s);
        slot_busy[s] = 1'b1;
      end
    end
    host_wbuf_req_valid = req_on_bus;
    accepted = req_on_bus && (host_wbuf_req.write ? wbuf_host_wr_ready : wbuf_host_rd_ready);
    if (accepted) begin
      pend_valid = 1'b1;
      pend_req = host_wbuf_req;
      req_on_bus = 1'b0;
      accept_cycle = cycle;
      last_accept_cycle = cycle;
      if (host_wbuf_req.write) stat_writes++;
      else stat_reads++;
    end else if (req_on_bus && host_wbuf_req.write && wbuf_host_rd_ready && !wbuf_host_wr_ready) begin
      stat_wr_stall_fill++;
    end

    // write pick: ready in the last two cycles, same-line order, no older read of the line
    pick_done = 1'b0;
    sched_wbuf_wr_pick_valid = 1'b0;
    if (force_pick_cycle >= 0 && force_pick_cycle < cycle) force_pick_cycle = cycle;
    if (cycle - last_pick >= 2) begin
      int start;
      start = $urandom_range(0, WQ_DEPTH - 1);
      for (int k = 0; k < WQ_DEPTH && !pick_done; k++) begin
        int e;
        bit ok;
        e = (start + k) % WQ_DEPTH;
        if (force_pick_cycle >= 0) begin
          if (cycle != force_pick_cycle || k != 0) continue;
          e = force_pick_idx;
        end else if ($urandom_range(0, 99) >= knob_pick_pct) begin
          continue;
        end
        ok = wq[e].valid && ready_hist1[e] && ready_hist2[e];
        for (int o = 0; o < WQ_DEPTH && ok; o++) begin
          if (wq[o].valid && o != e && wq[o].line == wq[e].line && wq[o].seq < wq[e].seq) ok = 1'b0;
        end
        for (int r = 0; r < RQ_DEPTH && ok; r++) begin
          if (rq[r].valid && rq[r].line == wq[e].line && rq[r].seq < wq[e].seq) ok = 1'b0;
        end
        if (ok) begin
          tb_fetch_t f;
          // race coverage, from the ordering point's own registers
          if (u_dut.s2_valid_q && int'(u_dut.s2_q.entry) == e) begin
            cover_merge_before_pick++;
            if (u_dut.fill_valid) cover_merge_held_by_fill++;
          end
          if (accepted && host_wbuf_req.write && coord_line(host_wbuf_req.coord) == wq[e].line)
            cover_merge_at_pick++;
          pick_done = 1'b1;
          sched_wbuf_wr_pick_valid = 1'b1;
          sched_wbuf_wr_pick_idx = WQ_IDX_W'(e);
          wq[e].valid = 1'b0;
          last_pick = cycle;
          f.cycle = cycle + twl - 2;
          f.idx = e;
          f.line = wq[e].line;
          fetch_q.push_back(f);
          line_wr_flight[f.line]++;
          if (force_pick_cycle == cycle) force_pick_cycle = -1;
        end else if (force_pick_cycle == cycle) begin
          force_pick_cycle = cycle + 1;
        end
      end
    end
    ready_hist2 = ready_hist1;
    ready_hist1 = wbuf_cmdq_wr_ready;

    // write data fetch
    phy_wbuf_fetch_valid = 1'b0;
    if (fetch_q.size() > 0 && fetch_q[0].cycle == cycle) begin
      tb_fetch_t f;
      f = fetch_q.pop_front();
      phy_wbuf_fetch_valid = 1'b1;
      phy_wbuf_fetch_idx = WQ_IDX_W'(f.idx);
      enc_expect = 1'b1;
      enc_expect_idx = f.idx;
      enc_expect_line = f.line;
      // the entry's model stays until its forwards are checked by data
      if (ent_fill_wait[f.idx]) $fatal(1, "fetch of entry %0d before its fill", f.idx);
      if (line_young[f.line] == f.idx) line_young[f.line] = -1;
      ent_live[f.idx] = 1'b0;
    end

    // read CAS, once the line's picked writes have their data in DRAM
    if ($urandom_range(0, 99) < knob_cas_pct) begin
      int start;
      bit done;
      start = $urandom_range(0, RQ_DEPTH - 1);
      done  = 1'b0;
      for (int k = 0; k < RQ_DEPTH && !done; k++) begin
        int r;
        r = (start + k) % RQ_DEPTH;
        if (rq[r].valid && line_wr_flight[rq[r].line] == 0) begin
          tb_ret_t t;
          int lat;
          done = 1'b1;
          t.line = '0;
          t.line.tag = rq[r].tag;
          t.line.coord = line_coord(rq[r].line);
          t.line.data = dram_data[rq[r].line];
          t.line.status = ECC_CLEAN;
          if (dram_pois[rq[r].line]) begin
            t.line.status = ECC_UNCORR;
            t.line.data   = rand_line();
          end else if (rq[r].tag.src == SRC_FILL && ent_fault[int'(rq[r].tag.idx)]) begin
            t.line.status = ECC_UNCORR;
            t.line.data   = rand_line();
          end else if ($urandom_range(0, 99) < knob_corr_pct) begin
            t.line.status = ECC_CORRECTED;
          end
          lat   = $urandom_range(knob_lat_min, knob_lat_max);
          t.due = cycle + lat;
          if (ret_q.size() > 0 && t.due < ret_q[$].due + knob_dec_gap)
            t.due = ret_q[$].due + knob_dec_gap;
          ret_q.push_back(t);
          rq[r].valid = 1'b0;
        end
      end
    end

    // decoded lines, in order and two cycles apart
    dec_wbuf_valid = 1'b0;
    if (dec_release_cycle >= 0 && cycle >= dec_release_cycle) begin
      knob_hold_dec = 1'b0;
      dec_release_cycle = -1;
    end
    if (!knob_hold_dec && ret_q.size() > 0 && ret_q[0].due <= cycle && cycle - last_dec >= knob_dec_gap) begin
      tb_ret_t t;
      t = ret_q.pop_front();
      dec_wbuf_valid = 1'b1;
      dec_wbuf_line = t.line;
      last_dec = cycle;
      deliver(t.line);
      last_progress = cycle;
    end

    // entries kept past their fetch by waiting forwards, and older entries passed over
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (u_dut.entry_q[e].valid && u_dut.entry_q[e].fetched && u_dut.fwd_order_wait[e])
        cover_held_after_fetch++;
    end
    for (int f = 0; f < mdn_wbuf_pkg::FWD_DEPTH; f++) begin
      if (u_dut.u_fwd.slot_q[f].valid && u_dut.u_fwd.slot_q[f].fill &&
          u_dut.entry_q[u_dut.u_fwd.slot_q[f].src].fetched)
        cover_fill_held_after_fetch++;
    end
    if (u_dut.s2_wait_q && u_dut.fill_valid) cover_s2_forced++;
    if (u_dut.req_rd_s1 && |u_dut.match_s1 && !(|u_dut.hit_s1)) cover_stale_older_skipped++;

    // watchdog
    if (cycle - last_progress > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
  endtask

  // sequences act between the rising edge and the environment's falling edge
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic send(mdn_line_req_t r);
    host_q.push_back(r);
  endtask

  task automatic send_wait(mdn_line_req_t r);
    int count_before;
    count_before = stat_reads + stat_writes;
    host_q.push_back(r);
    while (stat_reads + stat_writes == count_before) @(posedge clk);
    @(posedge clk);
  endtask

  function automatic bit idle();
    bit busy;
    busy = pend_valid || req_on_bus || host_q.size() > 0 || fetch_q.size() > 0 || ret_q.size() > 0 ||
           enc_expect || wbuf_pwr_busy;
    for (int i = 0; i < RQ_DEPTH; i++) busy |= rq[i].valid;
    for (int i = 0; i < WQ_DEPTH; i++) busy |= wq[i].valid;
    for (int i = 0; i < RB_SLOTS; i++) busy |= slot_busy[i];
    return !busy;
  endfunction

  task automatic drain();
    int start;
    int save_pick;
    int save_cas;
    int save_sink;
    bit save_random;
    save_pick = knob_pick_pct;
    save_cas = knob_cas_pct;
    save_sink = knob_sink_pct;
    save_random = knob_random_host;
    knob_random_host = 1'b0;
    knob_hold_dec = 1'b0;
    knob_pick_pct = 100;
    knob_cas_pct = 100;
    knob_sink_pct = 100;
    start = cycle;
    force_pick_cycle = -1;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "drain did not finish");
    end
    repeat (4) @(posedge clk);
    knob_pick_pct = save_pick;
    knob_cas_pct = save_cas;
    knob_sink_pct = save_sink;
    knob_random_host = save_random;
  endtask

  // final memory state against the reference
  task automatic check_memory();
    for (int i = 0; i < NUM_LINES; i++) begin
      if (dram_pois[i] !== |ref_pois[i])
        $fatal(1, "line %0d poison %0b, expected %0b", i, dram_pois[i], |ref_pois[i]);
      if (!bytes_match(dram_data[i], ref_data[i], ref_pois[i]))
        $fatal(1, "line %0d differs from the order", i);
    end
  endtask

  // reset changes away from the clock edges
  task automatic core_reset(int hold);
    @(posedge clk);
    #2 rst_n = 1'b0;
    reset_models();
    stat_resets++;
    repeat (hold) @(posedge clk);
    twl = $urandom_range(4, 12);
    #2 rst_n = 1'b1;
  endtask

  `include "mdn_wbuf_seq.svh"

  initial begin
    string test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "random";
    for (int i = 0; i < NUM_LINES; i++) begin
      dram_data[i] = rand_line();
      dram_pois[i] = 1'b0;
    end
    reset_models();
    cycle = 0;
    last_progress = 0;
    ins_seq = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_test(test);
    drain();
    check_memory();
    $display(
        "stats: reads %0d writes %0d forwards %0d merges %0d fills %0d forwarded fills %0d write-backs %0d poisoned forwards %0d lines written %0d resets %0d write stalls %0d",
        stat_reads, stat_writes, stat_fwd, stat_merge, stat_fills, stat_fill_fwd, stat_wb,
        stat_poison_fwd, stat_enc, stat_resets, stat_wr_stall_fill);
    $display(
        "race cover: merge pending at pick %0d, held by a fill %0d, write in the pick cycle %0d",
        cover_merge_before_pick, cover_merge_held_by_fill, cover_merge_at_pick);
    $display("fill cover: held line written ahead of a waiting fill %0d", cover_s2_forced);
    $display(
        "hold cover: held after fetch %0d, fill source held after fetch %0d, older entry passed over %0d",
        cover_held_after_fetch, cover_fill_held_after_fetch, cover_stale_older_skipped);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog: simulation time limit");
  end

endmodule
