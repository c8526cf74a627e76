`ifndef SYNTHESIS
module mdn_bresp_chk
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     bresp_wr_alloc_ready,
    input logic                                     wr_bresp_alloc_valid,
    input logic                                     wr_bresp_issue_valid,
    input logic                                     wr_bresp_close_valid,
    input logic [    BTAG_W-1:0]                    wr_bresp_btag,
    input logic [ NUM_SUBCH-1:0]                    wbuf_bresp_wdone_valid,
    input logic [ NUM_SUBCH-1:0][       BTAG_W-1:0] wbuf_bresp_wdone_btag,
    input logic [BTAG_SLOTS-1:0]                    entry_valid_q,
    input logic [BTAG_SLOTS-1:0]                    entry_closed_q,
    input logic [BTAG_SLOTS-1:0][BURST_LINES_W-1:0] entry_lines_q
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

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!chk_active_q)
    wr_bresp_alloc_valid |-> bresp_wr_alloc_ready);
  issue_open_burst :
  assert property (@(posedge clk) disable iff (!chk_active_q)
    wr_bresp_issue_valid || wr_bresp_close_valid |-> entry_valid_q[wr_bresp_btag]
                                                     && !entry_closed_q[wr_bresp_btag]);

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    wdone_known_line :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      wbuf_bresp_wdone_valid[s] |-> entry_valid_q[wbuf_bresp_wdone_btag[s]]
                                    && entry_lines_q[wbuf_bresp_wdone_btag[s]] != '0);
  end

endmodule

bind mdn_bresp mdn_bresp_chk u_mdn_bresp_chk (.*);
`endif
