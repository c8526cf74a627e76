module mdn_sched_mode
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WQ_IDX_W:0] cfg_wm_high,
    input logic [WQ_IDX_W:0] cfg_wm_low,
    input logic [WQ_IDX_W:0] cfg_batch_min,
    input logic              pwr_sched_quiesce,

    input logic [RQ_DEPTH-1:0] cmdq_rd_valid,
    input logic [RQ_DEPTH-1:0] cmdq_rd_urgent,
    input logic [WQ_DEPTH-1:0] cmdq_wr_issuable,
    input logic [WQ_DEPTH-1:0] cmdq_wr_aged,
    input logic                grant_col_valid_q,

    output logic mode_write_q,
    output logic mode_turnaround_q
);

  logic [WQ_IDX_W:0] wr_count_q;

  // writes that can issue
  logic [WQ_IDX_W:0] wr_count;

  always_comb begin
    wr_count = '0;
    for (int unsigned w = 0; w < WQ_DEPTH; w++) begin
      wr_count += (WQ_IDX_W + 1)'(cmdq_wr_issuable[w]);
    end
  end

  logic rd_pending;
  logic rd_urgent;
  logic wr_urgent;

  assign rd_pending = |cmdq_rd_valid;
  assign rd_urgent  = |(cmdq_rd_valid & cmdq_rd_urgent);
  assign wr_urgent  = |(cmdq_wr_issuable & cmdq_wr_aged);

  // batch length in column commands
  logic [BATCH_W-1:0] batch_q;
  logic               batch_done;
  logic               batch_en;
  logic               enter_write;
  logic               leave_write;
  logic               mode_flip;
  logic               wr_any;

  assign batch_done = batch_q >= cfg_batch_min;
  assign wr_any = wr_count_q != '0;

  assign enter_write = wr_any &
                       (~rd_pending |
                        (batch_done & ((wr_count_q >= cfg_wm_high) | wr_urgent |
                                       pwr_sched_quiesce)));
  assign leave_write = ~wr_any |
                       (batch_done & rd_pending &
                        (((wr_count_q <= cfg_wm_low) & ~pwr_sched_quiesce) | rd_urgent));

  assign mode_flip = mode_write_q ? leave_write : enter_write;
  assign batch_en = mode_flip | (grant_col_valid_q & ~&batch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_write_q <= 1'b0;
      wr_count_q <= '0;
      mode_turnaround_q <= 1'b0;
      batch_q <= '0;
    end else begin
      if (mode_flip) mode_write_q <= ~mode_write_q;
      wr_count_q <= wr_count;
      mode_turnaround_q <= mode_flip;
      if (batch_en) batch_q <= mode_flip ? '0 : batch_q + 1'b1;
    end
  end

endmodule
