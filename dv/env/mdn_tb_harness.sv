module mdn_tb_harness;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_dram_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_apb_pkg::*;
  import mdn_ref_pkg::*;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_INIT_CTRL = 12'h010;
  localparam logic [11:0] REG_INIT_STATUS = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h020;
  localparam logic [11:0] REG_PWR_STATUS = 12'h024;
  localparam logic [11:0] REG_MARK = 12'h030;
  localparam logic [11:0] REG_INT_RAW = 12'h040;
  localparam logic [11:0] REG_TIM_ROW = 12'h100;
  localparam logic [11:0] REG_TIM_ACT = 12'h104;
  localparam logic [11:0] REG_TIM_CCD = 12'h108;
  localparam logic [11:0] REG_TIM_RECOV = 12'h10C;
  localparam logic [11:0] REG_TIM_BUS = 12'h110;
  localparam logic [11:0] REG_TIM_PWR = 12'h114;
  localparam logic [11:0] REG_TIM_LAT = 12'h118;
  localparam logic [11:0] REG_TIM_RFC = 12'h11C;
  localparam logic [11:0] REG_TIM_RFM = 12'h120;
  localparam logic [11:0] REG_TIM_LONG = 12'h124;
  localparam logic [11:0] REG_TIM_REFI = 12'h128;
  localparam logic [11:0] REG_MAP_BG = 12'h140;
  localparam logic [11:0] REG_MAP_BA = 12'h144;
  localparam logic [11:0] REG_MAP_COL0 = 12'h148;
  localparam logic [11:0] REG_MAP_COL1 = 12'h14C;
  localparam logic [11:0] REG_MAP_ROW0 = 12'h150;
  localparam logic [11:0] REG_MAP_ROW4 = 12'h160;
  localparam logic [11:0] REG_MAP_CTRL = 12'h164;
  localparam logic [11:0] REG_MAP_CAP = 12'h168;
  localparam logic [11:0] REG_ECC_MODE = 12'h180;
  localparam logic [11:0] REG_REF_CTRL = 12'h184;
  localparam logic [11:0] REG_INIT_CFG = 12'h188;
  localparam logic [11:0] REG_INIT_HOLD = 12'h18C;
  localparam logic [11:0] REG_INIT_WAIT = 12'h190;
  localparam logic [11:0] REG_SCHED_PAGE = 12'h1C0;
  localparam logic [11:0] REG_SCHED_WM = 12'h1C4;
  localparam logic [11:0] REG_SCRUB_CTRL = 12'h1D8;
  localparam logic [11:0] REG_DEV_THR = 12'h1E0;
  localparam logic [11:0] REG_PWR_CTRL = 12'h1E4;
  localparam logic [11:0] REG_MRW_LIST = 12'h800;

  localparam int unsigned INIT_CONFIG = 0;
  localparam int unsigned INIT_RUNNING = 1;
  localparam int unsigned INIT_DONE = 2;

  logic clk;
  logic rst_n;
  logic preset_n;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic irq_error;
  logic irq_fatal;
  logic irq_protocol;

  // A synchronized reset that starts low from random initial state has no falling edge, so the
  // design's flops first take it at the first clock edge. Assertions start after that edge.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // both resets fall before the first clock edge
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end
  always @(negedge clk) cycle_count++;

  mdn_axi_if axi0 (.clk(clk));
  mdn_axi_if axi1 (.clk(clk));
  mdn_apb_if apb_bus (.clk(clk));
  mdn_dfi_if dfi0 (.clk(clk));
  mdn_dfi_if dfi1 (.clk(clk));

  mdn_top dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .preset_n         (preset_n),
    .axi_awvalid      ({axi1.awvalid, axi0.awvalid}),
    .axi_awready      ({axi1.awready, axi0.awready}),
    .axi_awid         ({axi1.awid, axi0.awid}),
    .axi_awaddr       ({axi1.awaddr, axi0.awaddr}),
    .axi_awlen        ({axi1.awlen, axi0.awlen}),
    .axi_awsize       ({axi1.awsize, axi0.awsize}),
    .axi_awburst      ({axi1.awburst, axi0.awburst}),
    .axi_awlock       ({axi1.awlock, axi0.awlock}),
    .axi_awcache      ({axi1.awcache, axi0.awcache}),
    .axi_awprot       ({axi1.awprot, axi0.awprot}),
    .axi_awqos        ({axi1.awqos, axi0.awqos}),
    .axi_wvalid       ({axi1.wvalid, axi0.wvalid}),
    .axi_wready       ({axi1.wready, axi0.wready}),
    .axi_wdata        ({axi1.wdata, axi0.wdata}),
    .axi_wstrb        ({axi1.wstrb, axi0.wstrb}),
    .axi_wlast        ({axi1.wlast, axi0.wlast}),
    .axi_bvalid       ({axi1.bvalid, axi0.bvalid}),
    .axi_bready       ({axi1.bready, axi0.bready}),
    .axi_bid          ({axi1.bid, axi0.bid}),
    .axi_bresp        ({axi1.bresp, axi0.bresp}),
    .axi_arvalid      ({axi1.arvalid, axi0.arvalid}),
    .axi_arready      ({axi1.arready, axi0.arready}),
    .axi_arid         ({axi1.arid, axi0.arid}),
    .axi_araddr       ({axi1.araddr, axi0.araddr}),
    .axi_arlen        ({axi1.arlen, axi0.arlen}),
    .axi_arsize       ({axi1.arsize, axi0.arsize}),
    .axi_arburst      ({axi1.arburst, axi0.arburst}),
    .axi_arlock       ({axi1.arlock, axi0.arlock}),
    .axi_arcache      ({axi1.arcache, axi0.arcache}),
    .axi_arprot       ({axi1.arprot, axi0.arprot}),
    .axi_arqos        ({axi1.arqos, axi0.arqos}),
    .axi_rvalid       ({axi1.rvalid, axi0.rvalid}),
    .axi_rready       ({axi1.rready, axi0.rready}),
    .axi_rid          ({axi1.rid, axi0.rid}),
    .axi_rdata        ({axi1.rdata, axi0.rdata}),
    .axi_rresp        ({axi1.rresp, axi0.rresp}),
    .axi_rlast        ({axi1.rlast, axi0.rlast}),
    .axi_ruser        ({axi1.ruser, axi0.ruser}),
    .apb_psel         (apb_bus.psel),
    .apb_penable      (apb_bus.penable),
    .apb_pwrite       (apb_bus.pwrite),
    .apb_paddr        (apb_bus.paddr),
    .apb_pwdata       (apb_bus.pwdata),
    .apb_pstrb        (apb_bus.pstrb),
    .apb_pprot        (apb_bus.pprot),
    .apb_pready       (apb_bus.pready),
    .apb_prdata       (apb_bus.prdata),
    .apb_pslverr      (apb_bus.pslverr),
    .qreqn            (qreqn),
    .qacceptn         (qacceptn),
    .qdeny            (qdeny),
    .qactive          (qactive),
    .irq_error        (irq_error),
    .irq_fatal        (irq_fatal),
    .irq_protocol     (irq_protocol),
    .dfi_cmd          ({dfi1.cmd, dfi0.cmd}),
    .dfi_wrdata_en    ({dfi1.wrdata_en, dfi0.wrdata_en}),
    .dfi_wrdata       ({dfi1.wrdata, dfi0.wrdata}),
    .dfi_rddata_en    ({dfi1.rddata_en, dfi0.rddata_en}),
    .dfi_rddata_valid ({dfi1.rddata_valid, dfi0.rddata_valid}),
    .dfi_rddata       ({dfi1.rddata, dfi0.rddata}),
    .dfi_reset_n      ({dfi1.reset_n, dfi0.reset_n}),
    .dfi_init_start   ({dfi1.init_start, dfi0.init_start}),
    .dfi_init_complete({dfi1.init_complete, dfi0.init_complete}),
    .dfi_lp_req       ({dfi1.lp_req, dfi0.lp_req}),
    .dfi_lp_ack       ({dfi1.lp_ack, dfi0.lp_ack}),
    .dfi_ctrlupd_req  ({dfi1.ctrlupd_req, dfi0.ctrlupd_req}),
    .dfi_ctrlupd_ack  ({dfi1.ctrlupd_ack, dfi0.ctrlupd_ack}),
    .dfi_phyupd_req   ({dfi1.phyupd_req, dfi0.phyupd_req}),
    .dfi_phyupd_ack   ({dfi1.phyupd_ack, dfi0.phyupd_ack})
  );

  mdn_phy_model phy[NUM_SUBCH];
  mdn_axi_bfm   bfm[NUM_PORTS];
  mdn_apb_bfm   apb;
  mdn_ref_model ref_model;

  // configuration the bring-up programs
  mdn_timing_cfg_t timing;
  mdn_map_cfg_t    map;
  mdn_ecc_mode_e   ecc_mode;
  bit              sb_mode;
  int unsigned     ref_limit;
  mdn_mrw_entry_t  mrw_list[$];
  int unsigned     mrw_count;
  bit              zq_en;
  int unsigned     reset_hold;
  int unsigned     reset_wait;
  mdn_page_e       page_policy;
  int unsigned     wm_high;
  int unsigned     wm_low;
  int unsigned     batch_min;
  bit              scrub_en;
  bit              pd_en;
  bit              sr_en;
  int unsigned     pd_idle;

  longint      watchdog_cycles;
  longint      done_cycle;
  bit          init_done;
  bit          core_in_reset;
  bit          apb_in_reset;
  string       test_name;

  function automatic void defaults();
    timing = cycles_from_tck(ddr5_4800_tck());
    map = mdn_ref_model::reset_map();
    ecc_mode = ECC_CORRECT;
    sb_mode = 1;
    ref_limit = 4;
    mrw_list.delete();
    mrw_list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0010});
    mrw_list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0208});
    mrw_list.push_back('{kind: MRW_KIND_WAIT, rsvd: '0, payload: 16'd24});
    mrw_list.push_back('{kind: MRW_KIND_MPC, rsvd: '0, payload: 16'h001f});
    mrw_list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'h0d30});
    mrw_list.push_back('{kind: MRW_KIND_END, rsvd: '0, payload: 16'h0000});
    mrw_list.push_back('{kind: MRW_KIND_MRW, rsvd: '0, payload: 16'hdead});
    mrw_count = 7;
    zq_en = 1;
    reset_hold = 16;
    reset_wait = 40;
    page_policy = PAGE_TIMEOUT;
    wm_high = 30;
    wm_low = 2;
    batch_min = 8;
    scrub_en = 1;
    pd_en = 1;
    sr_en = 0;
    pd_idle = 64;
    watchdog_cycles = 200000;
  endfunction

  // interface idle values before the objects exist
  initial begin
    rst_n = 1'b1;
    preset_n = 1'b1;
    qreqn = 1'b1;
    #2;
    rst_n = 1'b0;
    preset_n = 1'b0;
    core_in_reset = 1;
    apb_in_reset = 1;
    defaults();
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  end

  task automatic start_env();
    ref_model = new();
    phy[0] = new(dfi0, 0);
    phy[1] = new(dfi1, 1);
    bfm[0] = new(axi0, 0);
    bfm[1] = new(axi1, 1);
    apb = new(apb_bus);
    apb.drive_idle();
    foreach (bfm[p]) begin
      bfm[p].listeners.push_back(ref_model);
      bfm[p].run();
    end
    foreach (phy[s]) phy[s].run();
    fork
      begin
        while (cycle_count < watchdog_cycles) @(posedge clk);
        $fatal(1, "%s: watchdog expired at cycle %0d", test_name, cycle_count);
      end
    join_none
  endtask

  // outputs that every reset state fixes
  always @(posedge clk) begin
    if (core_in_reset && rst_n === 1'b0 && cycle_count >= 2) begin
      if ({axi1.awready, axi0.awready, axi1.wready, axi0.wready, axi1.arready, axi0.arready} !== '0 ||
          {axi1.bvalid, axi0.bvalid, axi1.rvalid, axi0.rvalid} !== '0) begin
        fail($sformatf("top: AXI READY or VALID high during the core reset at cycle %0d", cycle_count));
      end
      if (dfi0.reset_n !== 1'b0 || dfi1.reset_n !== 1'b0 || {dfi1.cmd, dfi0.cmd} !== '0 ||
          {dfi1.wrdata_en, dfi0.wrdata_en, dfi1.rddata_en, dfi0.rddata_en, dfi1.init_start, dfi0.init_start} !== '0 ||
          {dfi1.lp_req, dfi0.lp_req, dfi1.ctrlupd_req, dfi0.ctrlupd_req, dfi1.phyupd_ack, dfi0.phyupd_ack} !== '0) begin
        fail($sformatf("top: PHY port not idle during the core reset at cycle %0d", cycle_count));
      end
      if (qacceptn !== 1'b1 || {qdeny, qactive, irq_error, irq_fatal, irq_protocol} !== '0) begin
        fail($sformatf("top: Q-channel or interrupt outputs not at rest during the core reset at cycle %0d",
                       cycle_count));
      end
    end
    if (!init_done && rst_n === 1'b1 && phy[0] != null && !(phy[0].dram.init_list_done() && phy[1].dram.init_list_done()) &&
        {axi1.awready, axi0.awready, axi1.wready, axi0.wready, axi1.arready, axi0.arready} !== '0) begin
      fail($sformatf("top: AXI READY high before init is DONE at cycle %0d", cycle_count));
    end
  end

  task automatic reset_both(int unsigned cycles = 8);
    @(negedge clk);
    rst_n = 1'b0;
    preset_n = 1'b0;
    core_in_reset = 1;
    apb_in_reset = 1;
    init_done = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    preset_n = 1'b1;
    repeat (2) @(posedge clk);
    core_in_reset = 0;
    apb_in_reset = 0;
  endtask

  function automatic logic [31:0] pack4(int unsigned a, int unsigned b, int unsigned c, int unsigned d);
    return {8'(d), 8'(c), 8'(b), 8'(a)};
  endfunction

  function automatic logic [31:0] pack_long(int unsigned low, int unsigned high);
    return {4'h0, 12'(high), 4'h0, 12'(low)};
  endfunction

  task automatic program_registers();
    logic [31:0] value;
    apb.check(REG_ID, 32'h4D444E35);
    apb.check(REG_INIT_STATUS, INIT_CONFIG, 32'h3);
    apb.write(REG_TIM_ROW, pack4(timing.trcd, timing.trp, timing.tras, timing.trc));
    apb.write(REG_TIM_ACT, pack4(timing.trrd_l, timing.trrd_s, timing.tfaw, 0));
    apb.write(REG_TIM_CCD, pack4(timing.tccd_l, timing.tccd_l_wr, timing.tccd_s, 0));
    apb.write(REG_TIM_RECOV, pack4(timing.trtp, timing.twr, timing.twtr_l, timing.twtr_s));
    apb.write(REG_TIM_BUS, pack4(timing.trtw, timing.trdrd_rank, timing.twrwr_rank, timing.twrrd_rank));
    apb.write(REG_TIM_PWR, pack4(timing.txp, timing.tpd, timing.tmrd, timing.tmrw));
    apb.write(REG_TIM_LAT, pack4(timing.twl, timing.trl, timing.tzqlat, 0));
    apb.write(REG_TIM_RFC, pack_long(timing.trfc, timing.trfcsb));
    apb.write(REG_TIM_RFM, pack_long(timing.trfm, timing.trfmsb));
    apb.write(REG_TIM_LONG, pack_long(timing.txs, timing.tzqcal));
    apb.write(REG_TIM_REFI, pack_long(timing.trefi, timing.trd_timeout));
    apb.write(REG_MAP_BG, pack4(map.bg_sel[0], map.bg_sel[1], map.bg_sel[2], 0));
    apb.write(REG_MAP_BA, pack4(map.bank_sel[0], map.bank_sel[1], map.subch_sel, map.rank_sel[0]));
    apb.write(REG_MAP_COL0, pack4(map.col_sel[0], map.col_sel[1], map.col_sel[2], map.col_sel[3]));
    apb.write(REG_MAP_COL1, pack4(map.col_sel[4], map.col_sel[5], map.col_sel[6], 0));
    for (int i = 0; i < 4; i++) begin
      apb.write(REG_MAP_ROW0 + 12'(4 * i), pack4(map.row_sel[4*i], map.row_sel[4*i+1], map.row_sel[4*i+2],
                                                  map.row_sel[4*i+3]));
    end
    apb.write(REG_MAP_ROW4, pack4(map.row_sel[16], map.row_sel[17], 0, 0));
    apb.write(REG_MAP_CTRL, {30'h0, map.xor_en, map.two_ranks});
    apb.write(REG_MAP_CAP, 32'(map.capacity));
    apb.write(REG_ECC_MODE, 32'(ecc_mode));
    apb.write(REG_REF_CTRL, {20'h0, 4'(ref_limit), 7'h0, sb_mode});
    apb.write(REG_INIT_CFG, {23'h0, zq_en, 1'b0, 7'(mrw_count)});
    apb.write(REG_INIT_HOLD, 32'(reset_hold));
    apb.write(REG_INIT_WAIT, 32'(reset_wait));
    apb.write(REG_SCHED_PAGE, {16'h0, 8'd32, 6'h0, 2'(page_policy)});
    apb.write(REG_SCHED_WM, {10'h0, 6'(batch_min), 2'h0, 6'(wm_low), 2'h0, 6'(wm_high)});
    apb.write(REG_SCRUB_CTRL, {31'h0, scrub_en});
    apb.write(REG_PWR_CTRL, {16'(pd_idle), 14'h0, sr_en, pd_en});
    foreach (mrw_list[i]) apb.write(REG_MRW_LIST + 12'(4 * i), 32'(mrw_list[i]));
    apb.check(REG_TIM_ROW, pack4(timing.trcd, timing.trp, timing.tras, timing.trc));
    apb.check(REG_MAP_CAP, 32'(map.capacity));
  endtask

  // bring the controller from CONFIG to DONE and start the models
  task automatic run_init();
    logic [31:0] state;
    longint start;
    ref_model.map = map;
    ref_model.ecc_mode = ecc_mode;
    foreach (phy[s]) begin
      phy[s].dram.cfg = timing;
      phy[s].dram.set_mode_list(mrw_list, mrw_count, zq_en, map.two_ranks ? 2 : 1);
      phy[s].dram.refresh_check = 0;
    end
    program_registers();
    apb.write(REG_INIT_CTRL, 32'h1);
    start = cycle_count;
    do begin
      apb.read(REG_INIT_STATUS, state);
      if (cycle_count - start > 20000) begin
        $fatal(1, "%s: init not DONE after %0d cycles (state %0d)", test_name, cycle_count - start, state[1:0]);
      end
    end while (state[1:0] != INIT_DONE);
    init_done = 1;
    done_cycle = cycle_count;
    foreach (phy[s]) begin
      if (!phy[s].dram.init_list_done()) begin
        fail($sformatf("%s: subchannel %0d init issued %0d of %0d list commands", test_name, s,
                       phy[s].dram.modes_seen, phy[s].dram.expected_modes.size()));
      end
      phy[s].dram.start_refresh_check(phy[s].cycle, sb_mode, ref_limit);
    end
    $display("%s: init DONE at cycle %0d; without a refresh engine, traffic must end by cycle %0d", test_name,
             done_cycle, done_cycle + longint'(ref_limit + 1) * longint'(timing.trefi));
  endtask

  task automatic bring_up();
    start_env();
    reset_both();
    run_init();
  endtask

  // a core reset alone, with the AXI masters reset alongside
  task automatic core_reset(int unsigned cycles = 6);
    @(negedge clk);
    foreach (bfm[p]) bfm[p].abort_all();
    foreach (phy[s]) phy[s].dram.refresh_check = 0;
    ref_model.core_reset(cycle_count);
    rst_n = 1'b0;
    core_in_reset = 1;
    init_done = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    foreach (bfm[p]) bfm[p].release_reset();
    repeat (2) @(posedge clk);
    core_in_reset = 0;
  endtask

  task automatic apb_reset(int unsigned cycles = 4);
    @(negedge clk);
    apb.abandon();
    preset_n = 1'b0;
    apb_in_reset = 1;
    repeat (cycles) @(negedge clk);
    preset_n = 1'b1;
    repeat (2) @(posedge clk);
    apb_in_reset = 0;
  endtask

  // nothing in flight anywhere: every completed write has reached the DRAM
  task automatic wait_quiet(longint limit = 20000);
    logic [31:0] status;
    longint start = cycle_count;
    foreach (bfm[p]) bfm[p].wait_idle(limit);
    do begin
      apb.read(REG_STATUS, status);
      if (cycle_count - start > limit) begin
        fail($sformatf("%s: STATUS.busy still set after %0d cycles", test_name, limit));
        break;
      end
    end while (status[2]);
    repeat (4) @(posedge clk);
    foreach (phy[s]) begin
      while (!phy[s].idle()) @(posedge clk);
    end
    ref_model.drained(cycle_count);
  endtask

  task automatic finish();
    wait_quiet();
    ref_model.report();
    foreach (phy[s]) begin
      $display("%s: subchannel %0d: %0d writes and %0d reads at the DRAM, %0d corrupted reads", test_name, s,
               phy[s].writes_taken, phy[s].reads_returned, phy[s].dram.reads_corrupted);
    end
    if (error_count != 0) $fatal(1, "%s: %0d errors", test_name, error_count);
    $display("TEST PASSED");
    $finish;
  endtask

  // AXI helpers
  function automatic mdn_axi_txn make_write(longint addr, int unsigned len = 0, int unsigned id = 0,
                                            int unsigned size = 6, int unsigned burst = BURST_INCR);
    mdn_axi_txn txn = new();
    txn.write = 1;
    txn.id = AXI_ID_W'(id);
    txn.addr = AXI_ADDR_W'(addr);
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.fill_random();
    return txn;
  endfunction

  function automatic mdn_axi_txn make_read(longint addr, int unsigned len = 0, int unsigned id = 0,
                                           int unsigned size = 6, int unsigned burst = BURST_INCR);
    mdn_axi_txn txn = new();
    txn.write = 0;
    txn.id = AXI_ID_W'(id);
    txn.addr = AXI_ADDR_W'(addr);
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    return txn;
  endfunction

  // byte address of a line with the given coordinates
  function automatic longint line_address(int unsigned subch, int unsigned rank, int unsigned bg, int unsigned bank,
                                          int unsigned row, int unsigned col);
    mdn_coord_t coord;
    coord.rank = RANK_W'(rank);
    coord.bg = BG_W'(bg);
    coord.bank = BA_W'(bank);
    coord.row = ROW_W'(row);
    coord.col = COL_W'(col);
    return longint'(ref_model.encode(subch, coord)) << LINE_OFS_W;
  endfunction

  // full-line writes of distinct data, one per line, then a quiet controller
  task automatic preload(longint addresses[$]);
    foreach (addresses[i]) bfm[i % NUM_PORTS].write(make_write(addresses[i], 0, i % 4));
    wait_quiet();
  endtask

  task automatic read_all(longint addresses[$], int unsigned port = 0);
    foreach (addresses[i]) bfm[port].read(make_read(addresses[i], 0, i % 8));
    bfm[port].wait_idle();
  endtask

  function automatic void inject(int unsigned subch, int unsigned rank, int unsigned dev, mdn_fault_e kind,
                                 logic [63:0] mask = '1, logic [63:0] value = '0, int unsigned percent = 100);
    phy[subch].dram.inject(rank, dev, kind, phy[subch].cycle, mask, value, percent);
    ref_model.set_fault(subch, rank, dev, kind != FAULT_NONE);
  endfunction

  function automatic void clear_faults();
    foreach (phy[s]) phy[s].dram.clear_faults();
    foreach (ref_model.faulty[s, r, d]) ref_model.faulty[s][r][d] = 0;
  endfunction

  task automatic set_backpressure(int unsigned ready_percent, int unsigned delay_max);
    foreach (bfm[p]) begin
      bfm[p].bready_percent = ready_percent;
      bfm[p].rready_percent = ready_percent;
      bfm[p].addr_delay_max = delay_max;
      bfm[p].data_delay_max = delay_max;
    end
  endtask

endmodule
