module mdn_host_fifo #(
    parameter  type         T     = logic,
    parameter  int unsigned DEPTH = 2,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic fifo_push,
    input  T     fifo_push_data,
    output logic fifo_not_full,

    input  logic fifo_pop,
    output logic fifo_valid,
    output T     fifo_head
);

  T     [DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (fifo_push) wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (fifo_pop) rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      if (fifo_push != fifo_pop) count_q <= fifo_push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) entry_q[wr_ptr_q] <= fifo_push_data;
  end

  assign fifo_not_full = count_q != CNT_W'(DEPTH);
  assign fifo_valid = count_q != '0;
  assign fifo_head = entry_q[rd_ptr_q];

endmodule
