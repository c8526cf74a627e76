`ifndef SYNTHESIS
module mdn_host_chk
  import mdn_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        init_host_open,
    input logic                                        pwr_host_hold,
    input logic          [NUM_PORTS-1:0]               axi_arready,
    input logic          [NUM_PORTS-1:0]               axi_awready,
    input logic          [NUM_PORTS-1:0]               axi_wready,
    input logic          [NUM_PORTS-1:0]               axi_bvalid,
    input logic          [NUM_PORTS-1:0]               axi_bready,
    input logic          [NUM_PORTS-1:0][AXI_ID_W-1:0] axi_bid,
    input logic          [NUM_PORTS-1:0][         1:0] axi_bresp,
    input logic          [NUM_SUBCH-1:0]               host_wbuf_req_valid,
    input mdn_line_req_t [NUM_SUBCH-1:0]               host_wbuf_req,
    input logic          [NUM_SUBCH-1:0]               wbuf_host_rd_ready,
    input logic          [NUM_SUBCH-1:0]               wbuf_host_wr_ready
);

  // assertions start on the first edge after reset, so the reset is never sampled as data
  logic chk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  // ready stays low during reset
  // set by the reset itself, so the ready outputs are seen at every edge while it is held
  logic chk_in_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_reset_q <= 1'b1;
    end else begin
      chk_in_reset_q <= 1'b0;
    end
  end

  ready_in_reset :
  assert property (@(posedge clk)
    chk_in_reset_q |-> axi_arready == '0 && axi_awready == '0 && axi_wready == '0);

  closed_ports :
  assert property (@(posedge clk) disable iff (!chk_active_q)
    !init_host_open || pwr_host_hold |-> axi_arready == '0 && axi_awready == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    b_stable :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      axi_bvalid[p] && !axi_bready[p] |=> axi_bvalid[p] && $stable(
        axi_bid[p]
    ) && $stable(
        axi_bresp[p]
    ));
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    req_only_when_ready :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      host_wbuf_req_valid[s] |-> (host_wbuf_req[s].write ? wbuf_host_wr_ready[s]
                                                         : wbuf_host_rd_ready[s]));
    req_port :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      host_wbuf_req_valid[s] |-> host_wbuf_req[s].write || host_wbuf_req[s].strb == '0);
  end

endmodule

bind mdn_host mdn_host_chk u_mdn_host_chk (.*);
`endif
