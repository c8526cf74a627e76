module mdn_regs_errlog_chk
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [   NUM_SUBCH-1:0] subch_regs_err_valid,
    input logic                    pop,
    input logic [   NUM_SUBCH-1:0] push,
    input logic [   NUM_SUBCH-1:0] drop,
    input logic [ERRLOG_CNT_W-1:0] count_q,
    input logic [ERRLOG_PTR_W-1:0] wr_ptr_q,
    input logic [ERRLOG_PTR_W-1:0] rd_ptr_q
);

  // occupancy
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= ERRLOG_CNT_W'(ERRLOG_DEPTH));

  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_ptr_q - rd_ptr_q) == ERRLOG_PTR_W'(count_q));

  // every report is written or counted, never both
  assert property (@(posedge clk) disable iff (!rst_n)
    ((push | drop) == subch_regs_err_valid) && ((push & drop) == '0));

  // a report is dropped only when the log stays full
  assert property (@(posedge clk) disable iff (!rst_n)
    (drop != '0) |=> (count_q == ERRLOG_CNT_W'(ERRLOG_DEPTH)));

  // subchannel 0 is written first
  assert property (@(posedge clk) disable iff (!rst_n)
    (drop[0] && subch_regs_err_valid[NUM_SUBCH-1]) |-> drop[NUM_SUBCH-1]);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count_q != '0));

endmodule

bind mdn_regs_errlog mdn_regs_errlog_chk u_errlog_chk (.*);
