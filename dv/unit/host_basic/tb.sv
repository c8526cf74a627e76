module tb;
  import mdn_pkg::*;
  import mdn_host_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned STALL_CYCLES = 4000;
  localparam logic [LINE_ADDR_W-1:0] CAPACITY_LINES = LINE_ADDR_W'(1) << CAP_SHIFT;

  logic clk = 1'b0;
  logic rst_n;
  logic rst_boot_n = 1'b1;
  logic rst_mid_n = 1'b1;

  // reset asserted before the first edge, from random initial state
  initial begin
    #1 rst_boot_n = 1'b0;
    repeat (6) @(posedge clk);
    rst_boot_n <= 1'b1;
  end

  assign rst_n = rst_boot_n && rst_mid_n;

  always #5 clk = !clk;

  // device ports
  mdn_map_cfg_t                                   cfg_map;
  logic          [          2:0][  AXI_QOS_W-1:0] cfg_qos_thr;
  logic                                           init_host_open;
  logic                                           pwr_host_hold;
  logic          [NUM_PORTS-1:0]                  axi_awvalid;
  logic          [NUM_PORTS-1:0]                  axi_awready;
  logic          [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_awid;
  logic          [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_awaddr;
  logic          [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_awlen;
  logic          [NUM_PORTS-1:0][            2:0] axi_awsize;
  logic          [NUM_PORTS-1:0][            1:0] axi_awburst;
  logic          [NUM_PORTS-1:0]                  axi_awlock;
  logic          [NUM_PORTS-1:0][            3:0] axi_awcache;
  logic          [NUM_PORTS-1:0][            2:0] axi_awprot;
  logic          [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_awqos;
  logic          [NUM_PORTS-1:0]                  axi_wvalid;
  logic          [NUM_PORTS-1:0]                  axi_wready;
  logic          [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_wdata;
  logic          [NUM_PORTS-1:0][ AXI_STRB_W-1:0] axi_wstrb;
  logic          [NUM_PORTS-1:0]                  axi_wlast;
  logic          [NUM_PORTS-1:0]                  axi_bvalid;
  logic          [NUM_PORTS-1:0]                  axi_bready;
  logic          [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_bid;
  logic          [NUM_PORTS-1:0][            1:0] axi_bresp;
  logic          [NUM_PORTS-1:0]                  axi_arvalid;
  logic          [NUM_PORTS-1:0]                  axi_arready;
  logic          [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_arid;
  logic          [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_araddr;
  logic          [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_arlen;
  logic          [NUM_PORTS-1:0][            2:0] axi_arsize;
  logic          [NUM_PORTS-1:0][            1:0] axi_arburst;
  logic          [NUM_PORTS-1:0]                  axi_arlock;
  logic          [NUM_PORTS-1:0][            3:0] axi_arcache;
  logic          [NUM_PORTS-1:0][            2:0] axi_arprot;
  logic          [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_arqos;
  logic          [NUM_PORTS-1:0]                  axi_rvalid;
  logic          [NUM_PORTS-1:0]                  axi_rready;
  logic          [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid;
  logic          [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata;
  logic          [NUM_PORTS-1:0][            1:0] axi_rresp;
  logic          [NUM_PORTS-1:0]                  axi_rlast;
  logic          [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser;
  logic          [NUM_SUBCH-1:0]                  host_wbuf_req_valid;
  mdn_line_req_t [NUM_SUBCH-1:0]                  host_wbuf_req;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_rd_ready;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_wr_ready;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_wdone_valid;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_wdone_port;
  logic          [NUM_SUBCH-1:0][     BTAG_W-1:0] wbuf_host_wdone_btag;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_fwd_valid;
  logic          [NUM_SUBCH-1:0]                  host_wbuf_fwd_ready;
  logic          [NUM_SUBCH-1:0][  RB_SLOT_W-1:0] wbuf_host_fwd_slot;
  logic          [NUM_SUBCH-1:0]                  wbuf_host_fwd_poison;
  logic          [NUM_SUBCH-1:0][  LINE_BITS-1:0] wbuf_host_fwd_data;
  logic          [NUM_SUBCH-1:0]                  dec_host_valid;
  mdn_rdline_t   [NUM_SUBCH-1:0]                  dec_host_line;
  logic          [NUM_PORTS-1:0]                  host_pwr_wake_valid;
  logic          [NUM_PORTS-1:0]                  host_pwr_wake_subch;
  logic          [NUM_PORTS-1:0][     RANK_W-1:0] host_pwr_wake_rank;
  logic                                           host_pwr_busy;
  mdn_port_evt_t [NUM_PORTS-1:0]                  host_regs_evt;

  mdn_host dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_map              (cfg_map),
      .cfg_qos_thr          (cfg_qos_thr),
      .init_host_open       (init_host_open),
      .pwr_host_hold        (pwr_host_hold),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_awid             (axi_awid),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awsize           (axi_awsize),
      .axi_awburst          (axi_awburst),
      .axi_awlock           (axi_awlock),
      .axi_awcache          (axi_awcache),
      .axi_awprot           (axi_awprot),
      .axi_awqos            (axi_awqos),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .axi_bid              (axi_bid),
      .axi_bresp            (axi_bresp),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arlock           (axi_arlock),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_arqos            (axi_arqos),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_ruser            (axi_ruser),
      .host_wbuf_req_valid  (host_wbuf_req_valid),
      .host_wbuf_req        (host_wbuf_req),
      .wbuf_host_rd_ready   (wbuf_host_rd_ready),
      .wbuf_host_wr_ready   (wbuf_host_wr_ready),
      .wbuf_host_wdone_valid(wbuf_host_wdone_valid),
      .wbuf_host_wdone_port (wbuf_host_wdone_port),
      .wbuf_host_wdone_btag (wbuf_host_wdone_btag),
      .wbuf_host_fwd_valid  (wbuf_host_fwd_valid),
      .host_wbuf_fwd_ready  (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot   (wbuf_host_fwd_slot),
      .wbuf_host_fwd_poison (wbuf_host_fwd_poison),
      .wbuf_host_fwd_data   (wbuf_host_fwd_data),
      .dec_host_valid       (dec_host_valid),
      .dec_host_line        (dec_host_line),
      .host_pwr_wake_valid  (host_pwr_wake_valid),
      .host_pwr_wake_subch  (host_pwr_wake_subch),
      .host_pwr_wake_rank   (host_pwr_wake_rank),
      .host_pwr_busy        (host_pwr_busy),
      .host_regs_evt        (host_regs_evt)
  );

  // test controls
  int unsigned bursts_per_port;
  bit          stream;
  bit          stream_write;
  int unsigned stream_lines;
  int unsigned stream_first;
  int unsigned stream_last;
  int unsigned stream_r_beats;
  int unsigned stream_r_first;
  int unsigned stream_r_last;
  int unsigned reset_at_burst;
  int unsigned seed;
  int unsigned cycle = 0;
  int unsigned reset_count = 0;
  bit          reset_done = 1'b0;
  int unsigned reset_hold = 0;
  bit          release_now = 1'b0;
  int unsigned last_progress = 0;
  logic        tb_reset;

  assign tb_reset = !rst_n || cycle < 6;

  // traffic state
  burst_rec                    ar_pending        [NUM_PORTS]                     [        $];
  burst_rec                    aw_pending        [NUM_PORTS]                     [        $];
  burst_rec                    w_pending         [NUM_PORTS]                     [        $];
  burst_rec                    b_expect          [NUM_PORTS]                     [        $];
  burst_rec                    r_expect          [NUM_PORTS]                     [      256] [$];
  line_rec                     wr_expect         [NUM_PORTS]                     [        $];
  burst_rec                    wr_expect_burst   [NUM_PORTS]                     [        $];
  line_rec                     rd_expect         [NUM_PORTS]                     [        $];
  burst_rec                    rd_expect_burst   [NUM_PORTS]                     [        $];
  burst_rec                    btag_burst        [NUM_PORTS]                     [2**BTAG_W];
  burst_rec                    cur_ar            [NUM_PORTS];
  burst_rec                    cur_aw            [NUM_PORTS];
  int unsigned                 w_beat            [NUM_PORTS];
  int unsigned                 generated         [NUM_PORTS];
  int unsigned                 outstanding       [NUM_PORTS];
  int unsigned                 ar_fire_cycle     [NUM_PORTS]                     [        $];

  // results
  int unsigned                 lines_read;
  int unsigned                 lines_written;
  int unsigned                 bursts_done;
  int unsigned                 exp_wlast_mismatch[NUM_PORTS];
  int unsigned                 got_wlast_mismatch[NUM_PORTS];
  int unsigned                 exp_decerr        [NUM_PORTS];
  int unsigned                 got_decerr        [NUM_PORTS];
  int unsigned                 both_decoders;
  int unsigned                 forwarded;
  int unsigned                 poisoned;
  int unsigned                 bypass_seen;
  int                          ar_to_line_min;
  int                          dec_to_r_min;

  // subchannel model
  logic        [LINE_BITS-1:0] memory            [logic       [LINE_ADDR_W-1:0]];
  class rd_pending_t;
    int unsigned     slot;
    line_rec         line;
    int unsigned     due;
    bit              forward;
    mdn_ecc_status_e status;
    bit              poison;
  endclass
  class wdone_pending_t;
    int unsigned port;
    int unsigned btag;
    burst_rec    burst;
    int unsigned due;
  endclass
  rd_pending_t                   rd_pending    [NUM_SUBCH] [$];
  wdone_pending_t                wdone_pending [NUM_SUBCH] [$];
  rd_pending_t                   fwd_cur       [NUM_SUBCH];
  int unsigned                   last_dec      [NUM_SUBCH];
  bit             [RB_SLOTS-1:0] slot_out;
  line_rec                       slot_line     [ RB_SLOTS];
  int unsigned                   slot_dec_cycle[ RB_SLOTS];
  line_rec                       dec_line_sent [ RB_SLOTS];

  function automatic int unsigned urand(int unsigned range);
    return (range == 0) ? 0 : $urandom % range;
  endfunction

  function automatic logic [LINE_BITS-1:0] memory_read(logic [LINE_ADDR_W-1:0] line_addr);
    return memory.exists(line_addr) ? memory[line_addr] : line_pattern(line_addr);
  endfunction

  // map and its inverse, written from the register description
  function automatic logic [LINE_ADDR_W-1:0] unmap(int subch, mdn_coord_t coord);
    logic [LINE_ADDR_W-1:0] line_addr = '0;
    logic [BG_W-1:0] bg = coord.bg ^ coord.row[BG_W-1:0];
    logic [BA_W-1:0] bank = coord.bank ^ coord.row[BG_W+BA_W-1:BG_W];
    line_addr[0] = subch[0];
    line_addr[7:1] = coord.col;
    line_addr[10:8] = bg;
    line_addr[12:11] = bank;
    line_addr[13] = coord.rank;
    line_addr[31:14] = coord.row;
    return line_addr;
  endfunction

  function automatic logic [PRIO_W-1:0] qos_prio(logic [AXI_QOS_W-1:0] qos);
    int count = 0;
    for (int i = 0; i < 3; i++) if (qos >= cfg_qos_thr[i]) count++;
    return PRIO_W'(count);
  endfunction

  // random burst, legal for AXI4
  function automatic burst_rec make_burst(int port, bit write);
    burst_rec b = new();
    int region = urand(100);
    longint unsigned line;
    longint unsigned number_bytes;
    longint unsigned page_end;
    longint unsigned aligned;
    b.write = write;
    b.port = port;
    b.id = AXI_ID_W'(urand(4));
    b.qos = AXI_QOS_W'(urand(16));
    b.lock = urand(10) == 0;
    if (region < 50) line = urand(64);
    else if (region < 70) line = 64'h1000 + urand(64);
    else if (region < 90) line = 64'hFFFC0 + urand(64);
    else line = 64'h100000 + urand(64);
    b.addr = AXI_ADDR_W'(line * LINE_BYTES + urand(LINE_BYTES));
    b.size = (urand(10) < 4) ? 6 : urand(7);
    number_bytes = 64'd1 << b.size;
    case (urand(
        10
    ))
      0, 1: begin
        b.burst = 0;
        b.len   = urand(16);
      end
      2, 3: begin
        b.burst = 2;
        b.len   = (2 << urand(4)) - 1;
        b.addr  = b.addr & ~AXI_ADDR_W'(number_bytes - 1);
      end
      default: begin
        b.burst = 1;
        b.len = (urand(20) == 0) ? urand(256) : urand(16);
        aligned = (b.addr / number_bytes) * number_bytes;
        page_end = (b.addr / 4096 + 1) * 4096;
        if (aligned + (b.len + 1) * number_bytes > page_end) begin
          b.len = int'((page_end - aligned) / number_bytes) - 1;
        end
      end
    endcase
    if (stream) begin
      b.burst = 1;
      b.size  = 6;
      b.len   = 7;
      b.lock  = 1'b0;
      b.addr  = AXI_ADDR_W'(urand(56) * LINE_BYTES);
    end
    walk_burst(b, CAPACITY_LINES);
    b.decerr = 1'b0;
    b.lines_unaccepted = 0;
    b.wdone_pending = 0;
    b.next_beat = 0;
    foreach (b.lines[i]) begin
      if (b.lines[i].decerr) b.decerr = 1'b1;
      else b.lines_unaccepted++;
    end
    if (write) begin
      int bad_beat = (urand(30) == 0) ? urand(b.len + 1) : -1;
      for (int i = 0; i <= b.len; i++) begin
        logic [AXI_STRB_W-1:0] lanes = beat_lanes(b, i);
        logic [AXI_STRB_W-1:0] strb;
        logic [AXI_DATA_W-1:0] data;
        line_rec l = b.lines[b.beat_line[i]];
        for (int w = 0; w < AXI_DATA_W / 32; w++) data[w*32+:32] = $urandom;
        for (int k = 0; k < AXI_STRB_W; k++) strb[k] = $urandom % 4 != 0;
        if (urand(4) == 0) strb = '1;
        strb = strb & lanes;
        b.wdata.push_back(data);
        b.wstrb.push_back(strb);
        b.wlast.push_back((i == b.len) ^ (i == bad_beat));
        for (int k = 0; k < AXI_STRB_W; k++) begin
          if (strb[k]) begin
            l.strb[k] = 1'b1;
            l.data[k*8+:8] = data[k*8+:8];
          end
        end
      end
    end
    return b;
  endfunction

  task automatic queue_burst(int port, bit write);
    burst_rec b = make_burst(port, write);
    if (write) begin
      aw_pending[port].push_back(b);
      w_pending[port].push_back(b);
      b_expect[port].push_back(b);
      foreach (b.lines[i]) begin
        if (!b.lines[i].decerr) begin
          wr_expect[port].push_back(b.lines[i]);
          wr_expect_burst[port].push_back(b);
        end
      end
    end else begin
      ar_pending[port].push_back(b);
      r_expect[port][b.id].push_back(b);
      foreach (b.lines[i]) begin
        if (!b.lines[i].decerr) begin
          rd_expect[port].push_back(b.lines[i]);
          rd_expect_burst[port].push_back(b);
        end
      end
    end
    foreach (b.lines[i]) if (b.lines[i].decerr) exp_decerr[port]++;
    generated[port]++;
    outstanding[port]++;
  endtask

  task automatic flush_port(int p);
    ar_pending[p].delete();
    aw_pending[p].delete();
    w_pending[p].delete();
    b_expect[p].delete();
    for (int i = 0; i < 256; i++) r_expect[p][i].delete();
    wr_expect[p].delete();
    wr_expect_burst[p].delete();
    rd_expect[p].delete();
    rd_expect_burst[p].delete();
    ar_fire_cycle[p].delete();
    cur_ar[p] = null;
    cur_aw[p] = null;
    w_beat[p] = 0;
    outstanding[p] = 0;
    exp_wlast_mismatch[p] = 0;
    got_wlast_mismatch[p] = 0;
    exp_decerr[p] = 0;
    got_decerr[p] = 0;
  endtask

  task automatic flush_subch();
    for (int s = 0; s < NUM_SUBCH; s++) begin
      rd_pending[s].delete();
      wdone_pending[s].delete();
      fwd_cur[s] = null;
    end
    slot_out = '0;
    for (int k = 0; k < RB_SLOTS; k++) dec_line_sent[k] = null;
  endtask

  // configuration
  initial begin
    if (!$value$plusargs("bursts=%d", bursts_per_port)) bursts_per_port = 1500;
    stream = $test$plusargs("stream");
    stream_write = $test$plusargs("stream_write");
    stream_lines = 0;
    stream_r_beats = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_at_burst = stream ? bursts_per_port + 1 : bursts_per_port / 2;
    cfg_map = '0;
    cfg_map.subch_sel = LINE_ADDR_SEL_W'(0);
    for (int i = 0; i < COL_W; i++) cfg_map.col_sel[i] = LINE_ADDR_SEL_W'(1 + i);
    for (int i = 0; i < BG_W; i++) cfg_map.bg_sel[i] = LINE_ADDR_SEL_W'(8 + i);
    for (int i = 0; i < BA_W; i++) cfg_map.bank_sel[i] = LINE_ADDR_SEL_W'(11 + i);
    cfg_map.rank_sel[0] = LINE_ADDR_SEL_W'(13);
    for (int i = 0; i < ROW_W; i++) cfg_map.row_sel[i] = LINE_ADDR_SEL_W'(14 + i);
    cfg_map.xor_en = 1'b1;
    cfg_map.two_ranks = 1'b1;
    cfg_map.capacity = CAP_W'(1);
    cfg_qos_thr[0] = 4'd4;
    cfg_qos_thr[1] = 4'd8;
    cfg_qos_thr[2] = 4'd12;
    for (int p = 0; p < NUM_PORTS; p++) begin
      generated[p] = 0;
      outstanding[p] = 0;
      w_beat[p] = 0;
      exp_wlast_mismatch[p] = 0;
      got_wlast_mismatch[p] = 0;
      exp_decerr[p] = 0;
      got_decerr[p] = 0;
    end
    for (int s = 0; s < NUM_SUBCH; s++) last_dec[s] = 0;
    if (stream) generated[1] = bursts_per_port;
    lines_read = 0;
    lines_written = 0;
    bursts_done = 0;
    both_decoders = 0;
    forwarded = 0;
    poisoned = 0;
    bypass_seen = 0;
    slot_out = '0;
    ar_to_line_min = 1000;
    dec_to_r_min = 1000;
  end

  // cycle count, resets, port gating and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    release_now <= 1'b0;
    if (cycle < 6) begin
      init_host_open <= 1'b0;
      pwr_host_hold <= 1'b0;
      reset_hold <= 0;
    end else begin
      if (reset_hold > 0) begin
        reset_hold <= reset_hold - 1;
        if (reset_hold == 1) begin
          rst_mid_n   <= 1'b1;
          release_now <= 1'b1;
        end
      end
      if (cycle == 20) init_host_open <= 1'b1;
      if (!reset_done && generated[0] >= reset_at_burst && rst_n) begin
        reset_done  <= 1'b1;
        reset_hold  <= 4;
        rst_mid_n   <= 1'b0;
        reset_count <= reset_count + 1;
      end
      if (cycle % 997 == 0) pwr_host_hold <= 1'b1;
      if (cycle % 997 == 30) pwr_host_hold <= 1'b0;
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (cycle - last_progress > STALL_CYCLES)
      $fatal(1, "watchdog: no progress since %0d", last_progress);
  end

  // AXI masters
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_master
    always @(posedge clk) begin
      if (tb_reset) begin
        axi_arvalid[p] <= 1'b0;
        axi_awvalid[p] <= 1'b0;
        axi_wvalid[p]  <= 1'b0;
        axi_bready[p]  <= 1'b0;
        axi_rready[p]  <= 1'b0;
        flush_port(p);
        if (release_now || (reset_hold == 1)) begin
          // an access in the first cycle after the reset ends
          queue_burst(p, 1'b0);
          queue_burst(p, 1'b1);
          cur_ar[p] = ar_pending[p].pop_front();
          cur_aw[p] = aw_pending[p].pop_front();
          axi_arvalid[p] <= 1'b1;
          axi_arid[p] <= cur_ar[p].id;
          axi_araddr[p] <= cur_ar[p].addr;
          axi_arlen[p] <= AXI_LEN_W'(cur_ar[p].len);
          axi_arsize[p] <= 3'(cur_ar[p].size);
          axi_arburst[p] <= 2'(cur_ar[p].burst);
          axi_arlock[p] <= cur_ar[p].lock;
          axi_arqos[p] <= cur_ar[p].qos;
          axi_awvalid[p] <= 1'b1;
          axi_awid[p] <= cur_aw[p].id;
          axi_awaddr[p] <= cur_aw[p].addr;
          axi_awlen[p] <= AXI_LEN_W'(cur_aw[p].len);
          axi_awsize[p] <= 3'(cur_aw[p].size);
          axi_awburst[p] <= 2'(cur_aw[p].burst);
          axi_awlock[p] <= cur_aw[p].lock;
          axi_awqos[p] <= cur_aw[p].qos;
        end
      end else begin
        // new traffic
        if (generated[p] < bursts_per_port && ar_pending[p].size() + aw_pending[p].size() < 4
            && outstanding[p] < 24 && !(stream && p == 1)) begin
          queue_burst(p, stream ? stream_write : urand(3) != 0);
        end

        // AR
        if (axi_arvalid[p] && axi_arready[p]) begin
          if (!init_host_open || pwr_host_hold) $fatal(1, "AR accepted while closed");
          if (!host_pwr_wake_valid[p]
              || host_pwr_wake_subch[p] != cur_ar[p].lines[0].line_addr[0]
              || host_pwr_wake_rank[p] != cur_ar[p].lines[0].line_addr[13]) begin
            $fatal(1, "port %0d: wake hint wrong for AR", p);
          end
          ar_fire_cycle[p].push_back(cycle);
          cur_ar[p] = null;
          last_progress = cycle;
        end else if (axi_awvalid[p] && axi_awready[p]) begin
          if (!host_pwr_wake_valid[p]
              || host_pwr_wake_subch[p] != cur_aw[p].lines[0].line_addr[0]
              || host_pwr_wake_rank[p] != cur_aw[p].lines[0].line_addr[13]) begin
            $fatal(1, "port %0d: wake hint wrong for AW", p);
          end
        end else if (host_pwr_wake_valid[p]) begin
          $fatal(1, "port %0d: wake hint without a handshake", p);
        end
        if (cur_ar[p] == null && ar_pending[p].size() > 0 && (stream || urand(4) != 0)) begin
          cur_ar[p] = ar_pending[p].pop_front();
          axi_arid[p] <= cur_ar[p].id;
          axi_araddr[p] <= cur_ar[p].addr;
          axi_arlen[p] <= AXI_LEN_W'(cur_ar[p].len);
          axi_arsize[p] <= 3'(cur_ar[p].size);
          axi_arburst[p] <= 2'(cur_ar[p].burst);
          axi_arlock[p] <= cur_ar[p].lock;
          axi_arqos[p] <= cur_ar[p].qos;
        end
        axi_arvalid[p] <= cur_ar[p] != null;

        // AW
        if (axi_awvalid[p] && axi_awready[p]) begin
          if (!init_host_open || pwr_host_hold) $fatal(1, "AW accepted while closed");
          cur_aw[p] = null;
          last_progress = cycle;
        end
        if (cur_aw[p] == null && aw_pending[p].size() > 0 && (stream || urand(4) != 0)) begin
          cur_aw[p] = aw_pending[p].pop_front();
          axi_awid[p] <= cur_aw[p].id;
          axi_awaddr[p] <= cur_aw[p].addr;
          axi_awlen[p] <= AXI_LEN_W'(cur_aw[p].len);
          axi_awsize[p] <= 3'(cur_aw[p].size);
          axi_awburst[p] <= 2'(cur_aw[p].burst);
          axi_awlock[p] <= cur_aw[p].lock;
          axi_awqos[p] <= cur_aw[p].qos;
        end
        axi_awvalid[p] <= cur_aw[p] != null;

        // W, may run ahead of AW
        if (axi_wvalid[p] && axi_wready[p]) begin
          automatic burst_rec b = w_pending[p][0];
          if (axi_wlast[p] != (w_beat[p] == b.len)) exp_wlast_mismatch[p]++;
          w_beat[p]++;
          if (w_beat[p] > b.len) begin
            void'(w_pending[p].pop_front());
            w_beat[p] = 0;
          end
          last_progress = cycle;
        end
        if (!axi_wvalid[p] || axi_wready[p]) begin
          if (w_pending[p].size() > 0 && (stream || urand(5) != 0)) begin
            automatic burst_rec b = w_pending[p][0];
            axi_wvalid[p] <= 1'b1;
            axi_wdata[p]  <= b.wdata[w_beat[p]];
            axi_wstrb[p]  <= b.wstrb[w_beat[p]];
            axi_wlast[p]  <= b.wlast[w_beat[p]];
          end else begin
            axi_wvalid[p] <= 1'b0;
          end
        end

        // B
        if (axi_bvalid[p] && axi_bready[p]) begin
          burst_rec b;
          if (b_expect[p].size() == 0) $fatal(1, "port %0d: B without a burst", p);
          b = b_expect[p].pop_front();
          if (axi_bid[p] != b.id) $fatal(1, "port %0d: BID %0h expected %0h", p, axi_bid[p], b.id);
          if (axi_bresp[p] != (b.decerr ? AXI_DECERR : AXI_OKAY)) begin
            $fatal(1, "port %0d: BRESP %0d expected decerr=%0d", p, axi_bresp[p], b.decerr);
          end
          if (b.lines_unaccepted != 0 || b.wdone_pending != 0) begin
            $fatal(1, "port %0d: B before its lines passed the ordering point", p);
          end
          outstanding[p]--;
          bursts_done++;
          last_progress = cycle;
        end
        axi_bready[p] <= stream || urand(4) != 0;

        // R
        if (axi_rvalid[p] && axi_rready[p]) begin
          burst_rec b;
          line_rec l;
          logic [AXI_STRB_W-1:0] lanes;
          logic [LINE_BITS-1:0] expect_data;
          logic [1:0] expect_resp;
          bit expect_poison;
          int beat;
          if (r_expect[p][axi_rid[p]].size() == 0) begin
            $fatal(1, "port %0d: R with unknown ID %0h", p, axi_rid[p]);
          end
          b = r_expect[p][axi_rid[p]][0];
          beat = b.next_beat;
          l = b.lines[b.beat_line[beat]];
          lanes = beat_lanes(b, beat);
          if (l.decerr) begin
            expect_data   = '0;
            expect_resp   = AXI_DECERR;
            expect_poison = 1'b0;
          end else begin
            if (!l.accepted || l.ret_resp === 2'bxx) begin
              $fatal(1, "port %0d: R for a line that has not returned", p);
            end
            expect_data   = l.ret_data;
            expect_resp   = l.ret_resp;
            expect_poison = l.ret_poison;
          end
          for (int k = 0; k < AXI_STRB_W; k++) begin
            if (lanes[k] && axi_rdata[p][k*8+:8] != expect_data[k*8+:8]) begin
              $fatal(1, "port %0d id %0h: R data lane %0d is %0h expected %0h (line %0h beat %0d)",
                     p, axi_rid[p], k, axi_rdata[p][k*8+:8], expect_data[k*8+:8], l.line_addr,
                     beat);
            end
          end
          if (axi_rresp[p] != expect_resp || axi_ruser[p][0] != expect_poison) begin
            $fatal(1, "port %0d: RRESP %0d RUSER %0d expected %0d %0d", p, axi_rresp[p],
                   axi_ruser[p], expect_resp, expect_poison);
          end
          if (axi_rlast[p] != (beat == b.len)) $fatal(1, "port %0d: RLAST wrong", p);
          if (stream_r_beats == 0) stream_r_first = cycle;
          stream_r_last = cycle;
          stream_r_beats++;
          b.next_beat++;
          if (beat == b.len) begin
            void'(r_expect[p][axi_rid[p]].pop_front());
            outstanding[p]--;
            bursts_done++;
          end
          last_progress = cycle;
        end
        axi_rready[p] <= stream || urand(4) != 0;

        if (host_regs_evt[p].wlast_mismatch) got_wlast_mismatch[p]++;
      end
    end
  end

  // busy while anything is outstanding
  always @(posedge clk) begin
    if (!tb_reset && (outstanding[0] + outstanding[1] > 0) && !host_pwr_busy) begin
      $fatal(1, "host_pwr_busy low with transactions outstanding");
    end
  end

  // subchannel model: ordering point, write completion and read return
  always @(posedge clk) begin
    if (tb_reset) begin
      flush_subch();
      wbuf_host_rd_ready <= '0;
      wbuf_host_wr_ready <= '0;
      wbuf_host_wdone_valid <= '0;
      wbuf_host_fwd_valid <= '0;
      dec_host_valid <= '0;
    end else begin
      automatic int dec_count = 0;
      for (int s = 0; s < NUM_SUBCH; s++) begin
        automatic mdn_line_req_t req = host_wbuf_req[s];
        if (host_wbuf_req_valid[s] && (req.write ? wbuf_host_wr_ready[s] : wbuf_host_rd_ready[s])) begin
          automatic logic [LINE_ADDR_W-1:0] line_addr = unmap(s, req.coord);
          automatic int p = int'(req.port);
          if (req.write) begin
            line_rec l;
            burst_rec b;
            automatic wdone_pending_t w = new();
            logic [LINE_BITS-1:0] value;
            if (wr_expect[p].size() == 0) $fatal(1, "write line without a burst");
            l = wr_expect[p].pop_front();
            b = wr_expect_burst[p].pop_front();
            if (line_addr != l.line_addr || req.strb != l.strb) begin
              $fatal(1, "port %0d: write line %0h strb %0h expected %0h %0h", p, line_addr,
                     req.strb, l.line_addr, l.strb);
            end
            for (int k = 0; k < LINE_BYTES; k++) begin
              if (l.strb[k] && req.data[k*8+:8] != l.data[k*8+:8]) begin
                $fatal(1, "port %0d: write data byte %0d of line %0h", p, k, line_addr);
              end
            end
            if (req.prio != qos_prio(b.qos)) $fatal(1, "write priority wrong");
            if (btag_burst[p][req.btag] != b) begin
              if (b.lines_unaccepted != b.lines.size() - (b.decerr ? 1 : 0) && btag_burst[p][req.btag] != null
                  && b.wdone_pending + 0 != 0) begin
                $fatal(1, "btag changed within a burst");
              end
              btag_burst[p][req.btag] = b;
            end
            value = memory_read(line_addr);
            for (int k = 0; k < LINE_BYTES; k++) if (req.strb[k]) value[k*8+:8] = req.data[k*8+:8];
            memory[line_addr] = value;
            b.lines_unaccepted--;
            b.wdone_pending++;
            w.port  = p;
            w.btag  = req.btag;
            w.burst = b;
            w.due   = cycle + 1 + (stream ? 0 : urand(24));
            wdone_pending[s].push_back(w);
            lines_written++;
          end else begin
            line_rec l;
            burst_rec b;
            automatic rd_pending_t r = new();
            automatic int pick = urand(100);
            if (rd_expect[p].size() == 0) $fatal(1, "read line without a burst");
            l = rd_expect[p].pop_front();
            b = rd_expect_burst[p].pop_front();
            if (line_addr != l.line_addr) begin
              $fatal(1, "port %0d: read line %0h expected %0h", p, line_addr, l.line_addr);
            end
            if (req.prio != qos_prio(b.qos)) $fatal(1, "read priority wrong");
            if (slot_out[req.slot]) $fatal(1, "slot %0d handed out twice", req.slot);
            if (b.lines[0] == l && ar_fire_cycle[p].size() > 0) begin
              automatic int latency = int'(cycle - ar_fire_cycle[p].pop_front());
              if (latency < ar_to_line_min) ar_to_line_min = latency;
            end
            slot_out[req.slot] = 1'b1;
            l.accepted = 1'b1;
            l.ret_resp = 2'bxx;
            r.slot = req.slot;
            r.line = l;
            r.due = cycle + 2 + (stream ? 0 : urand(30));
            r.forward = !stream && urand(5) == 0;
            r.status = stream ? ECC_CLEAN : (pick < 4) ? ECC_UNCORR : (pick < 7) ? ECC_FATAL
                : (pick < 20) ? ECC_CORRECTED : ECC_CLEAN;
            r.poison = r.forward && urand(8) == 0;
            l.data = memory_read(line_addr);
            rd_pending[s].push_back(r);
            lines_read++;
          end
          if (stream_lines == 0) stream_first = cycle;
          stream_last = cycle;
          stream_lines++;
          last_progress = cycle;
        end
        wbuf_host_rd_ready[s] <= stream || urand(8) != 0;
        wbuf_host_wr_ready[s] <= stream || urand(8) != 0;
      end

      // ordering point passed, in any order
      for (int s = 0; s < NUM_SUBCH; s++) begin
        wbuf_host_wdone_valid[s] <= 1'b0;
        foreach (wdone_pending[s][i]) begin
          if (wdone_pending[s][i].due <= cycle && (stream || urand(2) == 0)) begin
            automatic wdone_pending_t w = wdone_pending[s][i];
            wbuf_host_wdone_valid[s] <= 1'b1;
            wbuf_host_wdone_port[s]  <= w.port[0];
            wbuf_host_wdone_btag[s]  <= BTAG_W'(w.btag);
            w.burst.wdone_pending--;
            wdone_pending[s].delete(i);
            break;
          end
        end
      end

      // decoded lines, out of order, at most one every two cycles per subchannel
      for (int s = 0; s < NUM_SUBCH; s++) begin
        dec_host_valid[s] <= 1'b0;
        if (cycle - last_dec[s] >= 2) begin
          foreach (rd_pending[s][i]) begin
            if (!rd_pending[s][i].forward && rd_pending[s][i].due <= cycle && (stream || urand(
                    3
                ) != 0)) begin
              automatic rd_pending_t r = rd_pending[s][i];
              automatic mdn_rdline_t line = '0;
              line.tag.src = SRC_HOST;
              line.tag.idx = TAG_IDX_W'(r.slot);
              line.status  = r.status;
              case (r.status)
                ECC_UNCORR: begin
                  line.data = r.line.data ^ {(LINE_BITS / 32) {32'hdead_beef}};
                  r.line.ret_data = line.data;
                  r.line.ret_resp = AXI_SLVERR;
                  r.line.ret_poison = 1'b1;
                  poisoned++;
                end
                ECC_FATAL: begin
                  line.data = {(LINE_BITS / 32) {32'h5a5a_0f0f}};
                  r.line.ret_data = '0;
                  r.line.ret_resp = AXI_SLVERR;
                  r.line.ret_poison = 1'b1;
                  poisoned++;
                end
                default: begin
                  line.data = r.line.data;
                  r.line.ret_data = r.line.data;
                  r.line.ret_resp = AXI_OKAY;
                  r.line.ret_poison = 1'b0;
                end
              endcase
              dec_host_valid[s] <= 1'b1;
              dec_host_line[s]  <= line;
              last_dec[s] = cycle;
              slot_out[r.slot] = 1'b0;
              slot_dec_cycle[r.slot] = cycle;
              dec_line_sent[r.slot] = r.line;
              rd_pending[s].delete(i);
              dec_count++;
              break;
            end
          end
        end
      end
      if (dec_count == 2) both_decoders++;

      // forwarded lines
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (wbuf_host_fwd_valid[s] && host_wbuf_fwd_ready[s]) begin
          fwd_cur[s] = null;
          forwarded++;
        end
        if (fwd_cur[s] == null) begin
          foreach (rd_pending[s][i]) begin
            if (rd_pending[s][i].forward && rd_pending[s][i].due <= cycle) begin
              automatic rd_pending_t r = rd_pending[s][i];
              fwd_cur[s] = r;
              r.line.ret_data = r.line.data;
              r.line.ret_resp = r.poison ? AXI_SLVERR : AXI_OKAY;
              r.line.ret_poison = r.poison;
              wbuf_host_fwd_slot[s]   <= RB_SLOT_W'(r.slot);
              wbuf_host_fwd_poison[s] <= r.poison;
              wbuf_host_fwd_data[s]   <= r.line.data;
              slot_out[r.slot] = 1'b0;
              rd_pending[s].delete(i);
              break;
            end
          end
        end
        wbuf_host_fwd_valid[s] <= fwd_cur[s] != null;
      end
    end
  end

  // decoder to R latency through the bypass
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!tb_reset && axi_rvalid[p] && dut.u_rbuf.r_beat_q[p] == '0) begin
        automatic int unsigned slot = dut.u_rbuf.r_meta[p].slot;
        if (dec_line_sent[slot] != null) begin
          automatic int latency = int'(cycle - slot_dec_cycle[slot]) - 1;
          if (latency < dec_to_r_min) dec_to_r_min = latency;
          if (latency == 1) bypass_seen++;
          dec_line_sent[slot] = null;
        end
      end
    end
  end

  // event counters
  always @(posedge clk) begin
    if (!tb_reset) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (host_regs_evt[p].decerr) got_decerr[p]++;
      end
    end
  end

  // end of test
  always @(posedge clk) begin
    if (!tb_reset && (reset_done || stream) && generated[0] >= bursts_per_port && generated[1] >= bursts_per_port
        && outstanding[0] == 0 && outstanding[1] == 0 && cur_ar[0] == null && cur_ar[1] == null) begin
      repeat (4) @(posedge clk);
      if (host_pwr_busy) $fatal(1, "host_pwr_busy high after the traffic drained");
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (got_decerr[p] != exp_decerr[p]) begin
          $fatal(1, "port %0d: %0d DECERR lines counted, %0d expected", p, got_decerr[p],
                 exp_decerr[p]);
        end
        if (got_wlast_mismatch[p] != exp_wlast_mismatch[p]) begin
          $fatal(1, "port %0d: %0d WLAST mismatches counted, %0d expected", p,
                 got_wlast_mismatch[p], exp_wlast_mismatch[p]);
        end
      end
      $display("lines read %0d, written %0d, bursts %0d, forwarded %0d, poisoned %0d", lines_read,
               lines_written, bursts_done, forwarded, poisoned);
      $display("both decoders in one cycle %0d times, bypass used %0d times, resets %0d",
               both_decoders, bypass_seen, reset_count);
      if (!stream_write) begin
        $display("latency: AR handshake to line request %0d cycle(s), %s %0d cycle(s)",
                 ar_to_line_min, "decoder line to first R beat", dec_to_r_min);
      end
      if (stream) begin
        automatic real line_rate = real'(stream_lines) / real'(stream_last - stream_first + 1);
        automatic real r_rate = real'(stream_r_beats) / real'(stream_r_last - stream_r_first + 1);
        $display("stream: %0d %s lines in %0d cycles, %.3f lines per cycle from one port",
                 stream_lines, stream_write ? "write" : "read", stream_last - stream_first + 1,
                 line_rate);
        if (!stream_write) begin
          $display("stream: %0d R beats in %0d cycles, %.3f lines per cycle from the return buffer",
                   stream_r_beats, stream_r_last - stream_r_first + 1, r_rate);
        end
        if (line_rate < 0.95 || (!stream_write && r_rate < 0.95)) begin
          $fatal(1, "stream: below one line per cycle");
        end
      end else if (bypass_seen == 0 || both_decoders == 0 || forwarded == 0) begin
        $fatal(1, "a required case was not reached");
      end
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
