module mdn_xbar
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue heads per port
    input  logic             [NUM_PORTS-1:0] lineq_xbar_rd_valid,
    input  mdn_host_rdline_t [NUM_PORTS-1:0] lineq_xbar_rd_line,
    output logic             [NUM_PORTS-1:0] xbar_lineq_rd_pop,
    input  logic             [NUM_PORTS-1:0] lineq_xbar_wr_valid,
    input  mdn_host_wrline_t [NUM_PORTS-1:0] lineq_xbar_wr_line,
    output logic             [NUM_PORTS-1:0] xbar_lineq_wr_pop,

    // ordering points
    output logic          [NUM_SUBCH-1:0] host_wbuf_req_valid,
    output mdn_line_req_t [NUM_SUBCH-1:0] host_wbuf_req,
    input  logic          [NUM_SUBCH-1:0] wbuf_host_rd_ready,
    input  logic          [NUM_SUBCH-1:0] wbuf_host_wr_ready
);

  logic          [NUM_PORTS-1:0]                kind_turn_q;
  logic          [NUM_SUBCH-1:0]                port_turn_q;
  logic          [NUM_PORTS-1:0]                rd_cand;
  logic          [NUM_PORTS-1:0]                wr_cand;
  logic          [NUM_PORTS-1:0]                offer_write;
  logic          [NUM_PORTS-1:0]                offer_valid;
  logic          [NUM_PORTS-1:0]                offer_subch;
  mdn_line_req_t [NUM_PORTS-1:0]                offer_req;
  logic          [NUM_SUBCH-1:0][NUM_PORTS-1:0] grant;
  logic          [NUM_PORTS-1:0]                port_granted;

  // read or write head of each port, only toward a ready subchannel
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rd_cand[p] = lineq_xbar_rd_valid[p] && wbuf_host_rd_ready[lineq_xbar_rd_line[p].subch];
      wr_cand[p] = lineq_xbar_wr_valid[p] && wbuf_host_wr_ready[lineq_xbar_wr_line[p].subch];
      offer_write[p] = wr_cand[p] && (!rd_cand[p] || kind_turn_q[p]);
      offer_valid[p] = rd_cand[p] || wr_cand[p];
      offer_subch[p] = offer_write[p] ? lineq_xbar_wr_line[p].subch : lineq_xbar_rd_line[p].subch;

      offer_req[p].write = offer_write[p];
      offer_req[p].port = p[0];
      offer_req[p].coord = offer_write[p] ? lineq_xbar_wr_line[p].coord
          : lineq_xbar_rd_line[p].coord;
      offer_req[p].prio = offer_write[p] ? lineq_xbar_wr_line[p].prio : lineq_xbar_rd_line[p].prio;
      offer_req[p].slot = offer_write[p] ? '0 : lineq_xbar_rd_line[p].slot;
      offer_req[p].btag = offer_write[p] ? lineq_xbar_wr_line[p].btag : '0;
      offer_req[p].strb = offer_write[p] ? lineq_xbar_wr_line[p].strb : '0;
      offer_req[p].data = offer_write[p] ? lineq_xbar_wr_line[p].data : '0;
    end
  end

  // round robin per subchannel
  always_comb begin
    port_granted = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      logic [NUM_PORTS-1:0] request;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        request[p] = offer_valid[p] && offer_subch[p] == s[0];
      end
      grant[s] = '0;
      if (request[0] && (!request[1] || !port_turn_q[s])) begin
        grant[s][0] = 1'b1;
      end else if (request[1]) begin
        grant[s][1] = 1'b1;
      end
      host_wbuf_req_valid[s] = |request;
      host_wbuf_req[s] = grant[s][1] ? offer_req[1] : offer_req[0];
      port_granted |= grant[s];
    end
    xbar_lineq_rd_pop = port_granted & ~offer_write;
    xbar_lineq_wr_pop = port_granted & offer_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_turn_q <= '0;
      port_turn_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_granted[p]) kind_turn_q[p] <= !offer_write[p];
      end
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        if (grant[s] != '0) port_turn_q[s] <= grant[s][0];
      end
    end
  end

endmodule
