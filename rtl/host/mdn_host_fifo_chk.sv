`ifndef SYNTHESIS
module mdn_host_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_not_full,
    input logic fifo_pop,
    input logic fifo_valid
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

  push_not_full :
  assert property (@(posedge clk) disable iff (!chk_active_q) fifo_push |-> fifo_not_full);
  pop_valid :
  assert property (@(posedge clk) disable iff (!chk_active_q) fifo_pop |-> fifo_valid);

endmodule

bind mdn_host_fifo mdn_host_fifo_chk u_mdn_host_fifo_chk (.*);
`endif
