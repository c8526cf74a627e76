module mdn_axi_wr_split
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mdn_map_cfg_t                      cfg_map,
    input logic         [2:0][AXI_QOS_W-1:0] cfg_qos_thr,
    input logic                              host_port_open,

    // AW and W channels
    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic [ AXI_QOS_W-1:0] axi_awqos,
    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,

    // B tracking
    input  logic                bresp_wr_alloc_ready,
    input  logic [  BTAG_W-1:0] bresp_wr_alloc_btag,
    output logic                wr_bresp_alloc_valid,
    output logic [AXI_ID_W-1:0] wr_bresp_alloc_id,
    output logic                wr_bresp_issue_valid,
    output logic                wr_bresp_decerr_valid,
    output logic                wr_bresp_close_valid,
    output logic [  BTAG_W-1:0] wr_bresp_btag,

    // write lines to the crossbar queue
    input  logic             lineq_wr_not_full,
    output logic             wr_lineq_push,
    output mdn_host_wrline_t wr_lineq_line,

    // wake hint and status
    output logic              wr_pwr_wake_valid,
    output logic              wr_pwr_wake_subch,
    output logic [RANK_W-1:0] wr_pwr_wake_rank,
    output logic              wr_regs_line,
    output logic              wr_regs_decerr,
    output logic              wr_regs_wlast_mismatch,
    output logic              wr_pwr_busy
);

  logic                            aw_fire;
  mdn_host_aw_t                    aw_in;
  logic                            awq_not_full;
  logic                            awq_valid;
  mdn_host_aw_t                    awq_head;
  logic                            awq_pop;
  logic           [    PRIO_W-1:0] aw_prio;
  // the wake hint needs only the subchannel and rank of the mapped address
  /* verilator lint_off UNUSEDSIGNAL */
  mdn_map_line_t                   aw_map_line;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            busy_q;
  logic                            busy_d;
  mdn_burst_pos_t                  pos_q;
  mdn_burst_pos_t                  pos_d;
  mdn_host_aw_t                    burst_q;
  logic                            load_en;
  logic           [   BEATS_W-1:0] run_left_q;
  logic           [   BEATS_W-1:0] run_left_d;
  logic           [LINE_BYTES-1:0] asm_strb_q;
  logic           [ LINE_BITS-1:0] asm_data_q;
  logic           [LINE_BYTES-1:0] asm_strb_d;
  logic           [ LINE_BITS-1:0] asm_data_d;

  mdn_burst_pos_t                  cur_pos;
  mdn_host_aw_t                    cur_burst;
  mdn_line_run_t                   run;
  mdn_map_line_t                   map_line;
  logic                            w_fire;
  logic           [   BEATS_W-1:0] run_remaining;
  logic                            run_done;
  logic           [ LINE_BITS-1:0] strb_bits;

  // qos to priority
  always_comb begin
    aw_prio = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (axi_awqos >= cfg_qos_thr[i]) aw_prio = aw_prio + PRIO_W'(1'b1);
    end
  end

  // accepted bursts
  assign axi_awready = host_port_open && awq_not_full && bresp_wr_alloc_ready;
  assign aw_fire = axi_awvalid && axi_awready;

  always_comb begin
    aw_in.id = axi_awid;
    aw_in.addr = axi_awaddr;
    aw_in.len = axi_awlen;
    aw_in.size = axi_awsize;
    aw_in.burst = mdn_burst_e'(axi_awburst);
    aw_in.prio = aw_prio;
    aw_in.btag = bresp_wr_alloc_btag;
  end

  mdn_host_fifo #(
      .T    (mdn_host_aw_t),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_push     (aw_fire),
      .fifo_push_data(aw_in),
      .fifo_not_full (awq_not_full),
      .fifo_pop      (awq_pop),
      .fifo_valid    (awq_valid),
      .fifo_head     (awq_head)
  );

  assign wr_bresp_alloc_valid = aw_fire;
  assign wr_bresp_alloc_id = axi_awid;

  // wake hint from the handshake address
  mdn_addr_map u_wake_map (
      .cfg_map           (cfg_map),
      .port_map_line_addr(axi_awaddr[AXI_ADDR_W-1:LINE_OFS_W]),
      .map_port_line     (aw_map_line)
  );

  assign wr_pwr_wake_valid = aw_fire;
  assign wr_pwr_wake_subch = aw_map_line.subch;
  assign wr_pwr_wake_rank  = aw_map_line.coord.rank;

  // current burst and line run
  always_comb begin
    if (busy_q) begin
      cur_pos   = pos_q;
      cur_burst = burst_q;
    end else begin
      cur_burst = awq_head;
      cur_pos.addr = awq_head.addr;
      cur_pos.beats_left = BEATS_W'(awq_head.len) + BEATS_W'(1'b1);
      cur_pos.size = awq_head.size;
      cur_pos.burst = awq_head.burst;
      cur_pos.len = awq_head.len;
    end
    run = mdn_next_run(cur_pos);
  end

  mdn_addr_map u_map (
      .cfg_map           (cfg_map),
      .port_map_line_addr(run.line_addr),
      .map_port_line     (map_line)
  );

  // beat merge, the burst length follows AWLEN
  assign axi_wready = (busy_q || awq_valid) && lineq_wr_not_full;
  assign w_fire = axi_wvalid && axi_wready;

  always_comb begin
    for (int unsigned i = 0; i < LINE_BITS; i++) strb_bits[i] = axi_wstrb[i/8];
    run_remaining = (run_left_q == '0) ? run.beats : run_left_q;
    run_done = run_remaining == BEATS_W'(1'b1);
    if (run_left_q == '0) begin
      asm_strb_d = axi_wstrb;
      asm_data_d = axi_wdata & strb_bits;
    end else begin
      asm_strb_d = asm_strb_q | axi_wstrb;
      asm_data_d = (asm_data_q & ~strb_bits) | (axi_wdata & strb_bits);
    end
    run_left_d = run_done ? '0 : run_remaining - BEATS_W'(1'b1);

    busy_d = busy_q;
    pos_d = cur_pos;
    if (w_fire) begin
      busy_d = !(run_done && run.last);
      if (run_done) begin
        pos_d.addr = run.next_addr;
        pos_d.beats_left = cur_pos.beats_left - run.beats;
      end
    end
    load_en = w_fire;
    awq_pop = w_fire && !busy_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      run_left_q <= '0;
    end else begin
      busy_q <= busy_d;
      if (w_fire) run_left_q <= run_left_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load_en) begin
      pos_q <= pos_d;
      burst_q <= cur_burst;
      asm_strb_q <= asm_strb_d;
      asm_data_q <= asm_data_d;
    end
  end

  // completed line
  always_comb begin
    wr_lineq_push = w_fire && run_done && !map_line.decerr;
    wr_lineq_line.subch = map_line.subch;
    wr_lineq_line.coord = map_line.coord;
    wr_lineq_line.prio = cur_burst.prio;
    wr_lineq_line.btag = cur_burst.btag;
    wr_lineq_line.strb = asm_strb_d;
    wr_lineq_line.data = asm_data_d;
    wr_bresp_issue_valid = wr_lineq_push;
    wr_bresp_decerr_valid = w_fire && run_done && map_line.decerr;
    wr_bresp_close_valid = w_fire && run_done && run.last;
    wr_bresp_btag = cur_burst.btag;
  end

  assign wr_regs_line = wr_lineq_push;
  assign wr_regs_decerr = wr_bresp_decerr_valid;
  assign wr_regs_wlast_mismatch = w_fire && (axi_wlast != (run_done && run.last));
  assign wr_pwr_busy = busy_q || awq_valid;

endmodule
