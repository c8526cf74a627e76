module mdn_bresp
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // burst table allocation in AW order
    output logic                bresp_wr_alloc_ready,
    output logic [  BTAG_W-1:0] bresp_wr_alloc_btag,
    input  logic                wr_bresp_alloc_valid,
    input  logic [AXI_ID_W-1:0] wr_bresp_alloc_id,

    // line progress
    input logic                             wr_bresp_issue_valid,
    input logic                             wr_bresp_decerr_valid,
    input logic                             wr_bresp_close_valid,
    input logic [   BTAG_W-1:0]             wr_bresp_btag,
    input logic [NUM_SUBCH-1:0]             wbuf_bresp_wdone_valid,
    input logic [NUM_SUBCH-1:0][BTAG_W-1:0] wbuf_bresp_wdone_btag,

    // B channel
    output logic                axi_bvalid,
    input  logic                axi_bready,
    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [         1:0] axi_bresp,

    output logic bresp_pwr_busy
);

  localparam int unsigned COUNT_W = BTAG_W + 1;

  logic [BTAG_SLOTS-1:0]                    entry_valid_q;
  logic [BTAG_SLOTS-1:0]                    entry_closed_q;
  logic [BTAG_SLOTS-1:0]                    entry_decerr_q;
  logic [BTAG_SLOTS-1:0][BURST_LINES_W-1:0] entry_lines_q;
  logic [BTAG_SLOTS-1:0][     AXI_ID_W-1:0] entry_id_q;
  logic [    BTAG_W-1:0]                    head_q;
  logic [    BTAG_W-1:0]                    tail_q;
  logic [   COUNT_W-1:0]                    used_q;
  logic                                     b_fire;
  logic [BTAG_SLOTS-1:0]                    entry_done;

  assign bresp_wr_alloc_ready = used_q != COUNT_W'(BTAG_SLOTS);
  assign bresp_wr_alloc_btag  = tail_q;

  // lines in flight per burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      entry_closed_q <= '0;
      entry_decerr_q <= '0;
      entry_lines_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < BTAG_SLOTS; e++) begin
        logic [BURST_LINES_W-1:0] lines_d;
        lines_d = entry_lines_q[e];
        if (wr_bresp_issue_valid && wr_bresp_btag == BTAG_W'(e)) begin
          lines_d = lines_d + BURST_LINES_W'(1'b1);
        end
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          if (wbuf_bresp_wdone_valid[s] && wbuf_bresp_wdone_btag[s] == BTAG_W'(e)) begin
            lines_d = lines_d - BURST_LINES_W'(1'b1);
          end
        end
        if (wr_bresp_alloc_valid && tail_q == BTAG_W'(e)) begin
          entry_valid_q[e]  <= 1'b1;
          entry_closed_q[e] <= 1'b0;
          entry_decerr_q[e] <= 1'b0;
          entry_lines_q[e]  <= '0;
        end else begin
          entry_lines_q[e] <= lines_d;
          if (wr_bresp_close_valid && wr_bresp_btag == BTAG_W'(e)) entry_closed_q[e] <= 1'b1;
          if (wr_bresp_decerr_valid && wr_bresp_btag == BTAG_W'(e)) entry_decerr_q[e] <= 1'b1;
          if (b_fire && head_q == BTAG_W'(e)) entry_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_bresp_alloc_valid) entry_id_q[tail_q] <= wr_bresp_alloc_id;
  end

  // responses in AW order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (wr_bresp_alloc_valid) tail_q <= tail_q + BTAG_W'(1'b1);
      if (b_fire) head_q <= head_q + BTAG_W'(1'b1);
      if (wr_bresp_alloc_valid != b_fire) begin
        used_q <= wr_bresp_alloc_valid ? used_q + COUNT_W'(1'b1) : used_q - COUNT_W'(1'b1);
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < BTAG_SLOTS; e++) begin
      entry_done[e] = entry_valid_q[e] && entry_closed_q[e] && entry_lines_q[e] == '0;
    end
  end

  assign axi_bvalid = entry_done[head_q];
  assign axi_bid = entry_id_q[head_q];
  assign axi_bresp = entry_decerr_q[head_q] ? AXI_DECERR : AXI_OKAY;
  assign b_fire = axi_bvalid && axi_bready;
  assign bresp_pwr_busy = used_q != '0;

endmodule
