// the AXI lock, cache and protection inputs are not used, for the reason given at the ports
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module mdn_host
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration
    input mdn_map_cfg_t                      cfg_map,
    input logic         [2:0][AXI_QOS_W-1:0] cfg_qos_thr,
    input logic                              init_host_open,
    input logic                              pwr_host_hold,

    // AXI4 slave ports, index is the port
    input  logic [NUM_PORTS-1:0]                  axi_awvalid,
    output logic [NUM_PORTS-1:0]                  axi_awready,
    input  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_awid,
    input  logic [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_awlen,
    input  logic [NUM_PORTS-1:0][            2:0] axi_awsize,
    input  logic [NUM_PORTS-1:0][            1:0] axi_awburst,
    // exclusive access is not supported and the cache and protection attributes change
    // nothing, so these inputs are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0]                  axi_awlock,
    input  logic [NUM_PORTS-1:0][            3:0] axi_awcache,
    input  logic [NUM_PORTS-1:0][            2:0] axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_awqos,
    input  logic [NUM_PORTS-1:0]                  axi_wvalid,
    output logic [NUM_PORTS-1:0]                  axi_wready,
    input  logic [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_wdata,
    input  logic [NUM_PORTS-1:0][ AXI_STRB_W-1:0] axi_wstrb,
    input  logic [NUM_PORTS-1:0]                  axi_wlast,
    output logic [NUM_PORTS-1:0]                  axi_bvalid,
    input  logic [NUM_PORTS-1:0]                  axi_bready,
    output logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_bid,
    output logic [NUM_PORTS-1:0][            1:0] axi_bresp,
    input  logic [NUM_PORTS-1:0]                  axi_arvalid,
    output logic [NUM_PORTS-1:0]                  axi_arready,
    input  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_arid,
    input  logic [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_araddr,
    input  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_arlen,
    input  logic [NUM_PORTS-1:0][            2:0] axi_arsize,
    input  logic [NUM_PORTS-1:0][            1:0] axi_arburst,
    // exclusive access is not supported and the cache and protection attributes change
    // nothing, so these inputs are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0]                  axi_arlock,
    input  logic [NUM_PORTS-1:0][            3:0] axi_arcache,
    input  logic [NUM_PORTS-1:0][            2:0] axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_arqos,
    output logic [NUM_PORTS-1:0]                  axi_rvalid,
    input  logic [NUM_PORTS-1:0]                  axi_rready,
    output logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid,
    output logic [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata,
    output logic [NUM_PORTS-1:0][            1:0] axi_rresp,
    output logic [NUM_PORTS-1:0]                  axi_rlast,
    output logic [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser,

    // line requests to the subchannels' ordering points
    output logic          [NUM_SUBCH-1:0] host_wbuf_req_valid,
    output mdn_line_req_t [NUM_SUBCH-1:0] host_wbuf_req,
    input  logic          [NUM_SUBCH-1:0] wbuf_host_rd_ready,
    input  logic          [NUM_SUBCH-1:0] wbuf_host_wr_ready,

    // write lines that passed an ordering point
    input logic [NUM_SUBCH-1:0]             wbuf_host_wdone_valid,
    input logic [NUM_SUBCH-1:0]             wbuf_host_wdone_port,
    input logic [NUM_SUBCH-1:0][BTAG_W-1:0] wbuf_host_wdone_btag,

    // read lines forwarded from a write buffer
    input  logic [NUM_SUBCH-1:0]                wbuf_host_fwd_valid,
    output logic [NUM_SUBCH-1:0]                host_wbuf_fwd_ready,
    input  logic [NUM_SUBCH-1:0][RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    input  logic [NUM_SUBCH-1:0]                wbuf_host_fwd_poison,
    input  logic [NUM_SUBCH-1:0][LINE_BITS-1:0] wbuf_host_fwd_data,

    // read lines from the decoders, never stalled
    input logic        [NUM_SUBCH-1:0] dec_host_valid,
    input mdn_rdline_t [NUM_SUBCH-1:0] dec_host_line,

    // wake hints in the AR or AW handshake cycle
    output logic [NUM_PORTS-1:0]             host_pwr_wake_valid,
    output logic [NUM_PORTS-1:0]             host_pwr_wake_subch,
    output logic [NUM_PORTS-1:0][RANK_W-1:0] host_pwr_wake_rank,

    // status
    output logic                          host_pwr_busy,
    output mdn_port_evt_t [NUM_PORTS-1:0] host_regs_evt
);

  localparam int unsigned DECERR_BACKLOG_W = 8;

  logic                                            active_q;
  logic                                            host_port_open;
  logic             [NUM_PORTS-1:0]                rbuf_rd_slot_valid;
  logic             [NUM_PORTS-1:0][RB_SLOT_W-1:0] rbuf_rd_slot;
  logic             [NUM_PORTS-1:0]                rd_rbuf_alloc_valid;
  mdn_rbuf_alloc_t  [NUM_PORTS-1:0]                rd_rbuf_alloc;
  logic             [NUM_PORTS-1:0]                rd_lineq_push;
  mdn_host_rdline_t [NUM_PORTS-1:0]                rd_lineq_line;
  logic             [NUM_PORTS-1:0]                lineq_rd_not_full;
  logic             [NUM_PORTS-1:0]                lineq_xbar_rd_valid;
  mdn_host_rdline_t [NUM_PORTS-1:0]                lineq_xbar_rd_line;
  logic             [NUM_PORTS-1:0]                xbar_lineq_rd_pop;
  logic             [NUM_PORTS-1:0]                wr_lineq_push;
  mdn_host_wrline_t [NUM_PORTS-1:0]                wr_lineq_line;
  logic             [NUM_PORTS-1:0]                lineq_wr_not_full;
  logic             [NUM_PORTS-1:0]                lineq_xbar_wr_valid;
  mdn_host_wrline_t [NUM_PORTS-1:0]                lineq_xbar_wr_line;
  logic             [NUM_PORTS-1:0]                xbar_lineq_wr_pop;
  logic             [NUM_PORTS-1:0]                bresp_wr_alloc_ready;
  logic             [NUM_PORTS-1:0][   BTAG_W-1:0] bresp_wr_alloc_btag;
  logic             [NUM_PORTS-1:0]                wr_bresp_alloc_valid;
  logic             [NUM_PORTS-1:0][ AXI_ID_W-1:0] wr_bresp_alloc_id;
  logic             [NUM_PORTS-1:0]                wr_bresp_issue_valid;
  logic             [NUM_PORTS-1:0]                wr_bresp_decerr_valid;
  logic             [NUM_PORTS-1:0]                wr_bresp_close_valid;
  logic             [NUM_PORTS-1:0][   BTAG_W-1:0] wr_bresp_btag;
  logic             [NUM_PORTS-1:0][NUM_SUBCH-1:0] wbuf_bresp_wdone_valid;
  logic             [NUM_PORTS-1:0]                rd_pwr_wake_valid;
  logic             [NUM_PORTS-1:0]                rd_pwr_wake_subch;
  logic             [NUM_PORTS-1:0][   RANK_W-1:0] rd_pwr_wake_rank;
  logic             [NUM_PORTS-1:0]                wr_pwr_wake_valid;
  logic             [NUM_PORTS-1:0]                wr_pwr_wake_subch;
  logic             [NUM_PORTS-1:0][   RANK_W-1:0] wr_pwr_wake_rank;
  logic             [NUM_PORTS-1:0]                rd_regs_line;
  logic             [NUM_PORTS-1:0]                rd_regs_decerr;
  logic             [NUM_PORTS-1:0]                wr_regs_line;
  logic             [NUM_PORTS-1:0]                wr_regs_decerr;
  logic             [NUM_PORTS-1:0]                wr_regs_wlast_mismatch;
  logic             [NUM_PORTS-1:0]                rd_pwr_busy;
  logic             [NUM_PORTS-1:0]                wr_pwr_busy;
  logic             [NUM_PORTS-1:0]                bresp_pwr_busy;
  logic                                            rbuf_pwr_busy;

  // ports stay closed through reset and until init opens them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign host_port_open = active_q && init_host_open && !pwr_host_hold;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // read bursts to lines
    mdn_axi_rd_split u_rd_split (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_map            (cfg_map),
        .cfg_qos_thr        (cfg_qos_thr),
        .host_port_open     (host_port_open),
        .axi_arvalid        (axi_arvalid[p]),
        .axi_arready        (axi_arready[p]),
        .axi_arid           (axi_arid[p]),
        .axi_araddr         (axi_araddr[p]),
        .axi_arlen          (axi_arlen[p]),
        .axi_arsize         (axi_arsize[p]),
        .axi_arburst        (axi_arburst[p]),
        .axi_arqos          (axi_arqos[p]),
        .rbuf_rd_slot_valid (rbuf_rd_slot_valid[p]),
        .rbuf_rd_slot       (rbuf_rd_slot[p]),
        .rd_rbuf_alloc_valid(rd_rbuf_alloc_valid[p]),
        .rd_rbuf_alloc      (rd_rbuf_alloc[p]),
        .lineq_rd_not_full  (lineq_rd_not_full[p]),
        .rd_lineq_push      (rd_lineq_push[p]),
        .rd_lineq_line      (rd_lineq_line[p]),
        .rd_pwr_wake_valid  (rd_pwr_wake_valid[p]),
        .rd_pwr_wake_subch  (rd_pwr_wake_subch[p]),
        .rd_pwr_wake_rank   (rd_pwr_wake_rank[p]),
        .rd_regs_line       (rd_regs_line[p]),
        .rd_regs_decerr     (rd_regs_decerr[p]),
        .rd_pwr_busy        (rd_pwr_busy[p])
    );

    mdn_host_fifo #(
        .T    (mdn_host_rdline_t),
        .DEPTH(LINEQ_DEPTH)
    ) u_rd_lineq (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_push     (rd_lineq_push[p]),
        .fifo_push_data(rd_lineq_line[p]),
        .fifo_not_full (lineq_rd_not_full[p]),
        .fifo_pop      (xbar_lineq_rd_pop[p]),
        .fifo_valid    (lineq_xbar_rd_valid[p]),
        .fifo_head     (lineq_xbar_rd_line[p])
    );

    // write bursts to lines
    mdn_axi_wr_split u_wr_split (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .cfg_map               (cfg_map),
        .cfg_qos_thr           (cfg_qos_thr),
        .host_port_open        (host_port_open),
        .axi_awvalid           (axi_awvalid[p]),
        .axi_awready           (axi_awready[p]),
        .axi_awid              (axi_awid[p]),
        .axi_awaddr            (axi_awaddr[p]),
        .axi_awlen             (axi_awlen[p]),
        .axi_awsize            (axi_awsize[p]),
        .axi_awburst           (axi_awburst[p]),
        .axi_awqos             (axi_awqos[p]),
        .axi_wvalid            (axi_wvalid[p]),
        .axi_wready            (axi_wready[p]),
        .axi_wdata             (axi_wdata[p]),
        .axi_wstrb             (axi_wstrb[p]),
        .axi_wlast             (axi_wlast[p]),
        .bresp_wr_alloc_ready  (bresp_wr_alloc_ready[p]),
        .bresp_wr_alloc_btag   (bresp_wr_alloc_btag[p]),
        .wr_bresp_alloc_valid  (wr_bresp_alloc_valid[p]),
        .wr_bresp_alloc_id     (wr_bresp_alloc_id[p]),
        .wr_bresp_issue_valid  (wr_bresp_issue_valid[p]),
        .wr_bresp_decerr_valid (wr_bresp_decerr_valid[p]),
        .wr_bresp_close_valid  (wr_bresp_close_valid[p]),
        .wr_bresp_btag         (wr_bresp_btag[p]),
        .lineq_wr_not_full     (lineq_wr_not_full[p]),
        .wr_lineq_push         (wr_lineq_push[p]),
        .wr_lineq_line         (wr_lineq_line[p]),
        .wr_pwr_wake_valid     (wr_pwr_wake_valid[p]),
        .wr_pwr_wake_subch     (wr_pwr_wake_subch[p]),
        .wr_pwr_wake_rank      (wr_pwr_wake_rank[p]),
        .wr_regs_line          (wr_regs_line[p]),
        .wr_regs_decerr        (wr_regs_decerr[p]),
        .wr_regs_wlast_mismatch(wr_regs_wlast_mismatch[p]),
        .wr_pwr_busy           (wr_pwr_busy[p])
    );

    mdn_host_fifo #(
        .T    (mdn_host_wrline_t),
        .DEPTH(LINEQ_DEPTH)
    ) u_wr_lineq (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_push     (wr_lineq_push[p]),
        .fifo_push_data(wr_lineq_line[p]),
        .fifo_not_full (lineq_wr_not_full[p]),
        .fifo_pop      (xbar_lineq_wr_pop[p]),
        .fifo_valid    (lineq_xbar_wr_valid[p]),
        .fifo_head     (lineq_xbar_wr_line[p])
    );

    // B responses
    for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_wdone
      assign wbuf_bresp_wdone_valid[p][s] = wbuf_host_wdone_valid[s]
          && wbuf_host_wdone_port[s] == p[0];
    end

    mdn_bresp u_bresp (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .bresp_wr_alloc_ready  (bresp_wr_alloc_ready[p]),
        .bresp_wr_alloc_btag   (bresp_wr_alloc_btag[p]),
        .wr_bresp_alloc_valid  (wr_bresp_alloc_valid[p]),
        .wr_bresp_alloc_id     (wr_bresp_alloc_id[p]),
        .wr_bresp_issue_valid  (wr_bresp_issue_valid[p]),
        .wr_bresp_decerr_valid (wr_bresp_decerr_valid[p]),
        .wr_bresp_close_valid  (wr_bresp_close_valid[p]),
        .wr_bresp_btag         (wr_bresp_btag[p]),
        .wbuf_bresp_wdone_valid(wbuf_bresp_wdone_valid[p]),
        .wbuf_bresp_wdone_btag (wbuf_host_wdone_btag),
        .axi_bvalid            (axi_bvalid[p]),
        .axi_bready            (axi_bready[p]),
        .axi_bid               (axi_bid[p]),
        .axi_bresp             (axi_bresp[p]),
        .bresp_pwr_busy        (bresp_pwr_busy[p])
    );

    // wake hint, a read wins a same-cycle write
    assign host_pwr_wake_valid[p] = rd_pwr_wake_valid[p] || wr_pwr_wake_valid[p];
    assign host_pwr_wake_subch[p] = rd_pwr_wake_valid[p] ? rd_pwr_wake_subch[p]
        : wr_pwr_wake_subch[p];
    assign host_pwr_wake_rank[p] = rd_pwr_wake_valid[p] ? rd_pwr_wake_rank[p] : wr_pwr_wake_rank[p];

    assign host_regs_evt[p].rd_line = rd_regs_line[p];
    assign host_regs_evt[p].wr_line = wr_regs_line[p];
    // a read and a write line can both be out of range in one cycle, so the second pulse
    // waits in a small backlog counter that saturates
    logic [  DECERR_BACKLOG_W:0] decerr_total;
    logic [DECERR_BACKLOG_W-1:0] decerr_backlog_q;
    logic                        decerr_backlog_en;

    assign decerr_total = (DECERR_BACKLOG_W + 1)'(decerr_backlog_q)
        + (DECERR_BACKLOG_W + 1)'(rd_regs_decerr[p]) + (DECERR_BACKLOG_W + 1)'(wr_regs_decerr[p]);
    assign decerr_backlog_en = decerr_total != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decerr_backlog_q <= '0;
      end else if (decerr_backlog_en) begin
        decerr_backlog_q <= decerr_total[DECERR_BACKLOG_W] ? '1
            : decerr_total[DECERR_BACKLOG_W-1:0] - DECERR_BACKLOG_W'(1'b1);
      end
    end

    assign host_regs_evt[p].decerr = decerr_backlog_en;
    assign host_regs_evt[p].wlast_mismatch = wr_regs_wlast_mismatch[p];
  end

  // crossbar
  mdn_xbar u_xbar (
      .clk                (clk),
      .rst_n              (rst_n),
      .lineq_xbar_rd_valid(lineq_xbar_rd_valid),
      .lineq_xbar_rd_line (lineq_xbar_rd_line),
      .xbar_lineq_rd_pop  (xbar_lineq_rd_pop),
      .lineq_xbar_wr_valid(lineq_xbar_wr_valid),
      .lineq_xbar_wr_line (lineq_xbar_wr_line),
      .xbar_lineq_wr_pop  (xbar_lineq_wr_pop),
      .host_wbuf_req_valid(host_wbuf_req_valid),
      .host_wbuf_req      (host_wbuf_req),
      .wbuf_host_rd_ready (wbuf_host_rd_ready),
      .wbuf_host_wr_ready (wbuf_host_wr_ready)
  );

  // return buffer and R channels
  mdn_rbuf u_rbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rbuf_port_slot_valid (rbuf_rd_slot_valid),
      .rbuf_port_slot       (rbuf_rd_slot),
      .port_rbuf_alloc_valid(rd_rbuf_alloc_valid),
      .port_rbuf_alloc      (rd_rbuf_alloc),
      .dec_host_valid       (dec_host_valid),
      .dec_host_line        (dec_host_line),
      .wbuf_host_fwd_valid  (wbuf_host_fwd_valid),
      .host_wbuf_fwd_ready  (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot   (wbuf_host_fwd_slot),
      .wbuf_host_fwd_poison (wbuf_host_fwd_poison),
      .wbuf_host_fwd_data   (wbuf_host_fwd_data),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_ruser            (axi_ruser),
      .rbuf_pwr_busy        (rbuf_pwr_busy)
  );

  assign host_pwr_busy = |axi_arvalid || |axi_awvalid || |axi_wvalid || |rd_pwr_busy
      || |wr_pwr_busy || |lineq_xbar_rd_valid || |lineq_xbar_wr_valid || |bresp_pwr_busy
      || rbuf_pwr_busy;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
