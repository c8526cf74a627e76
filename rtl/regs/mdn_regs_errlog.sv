module mdn_regs_errlog
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [NUM_SUBCH-1:0] subch_regs_err_valid,
    input mdn_err_rpt_t [NUM_SUBCH-1:0] subch_regs_err_rpt,

    input logic core_log_pop,

    output logic                                 log_core_valid,
    output mdn_errlog_entry_t                    log_core_head,
    output logic              [ERRLOG_CNT_W-1:0] log_core_count,
    output logic              [ERRLOG_OVF_W-1:0] log_core_overflow_q,
    output logic              [   NUM_SUBCH-1:0] log_core_push,
    output logic              [   NUM_SUBCH-1:0] log_core_drop
);

  mdn_errlog_entry_t [ERRLOG_DEPTH-1:0] entry_q;

  logic [ERRLOG_PTR_W-1:0] wr_ptr_q;
  logic [ERRLOG_PTR_W-1:0] wr_ptr_d;
  logic wr_ptr_en;
  logic [ERRLOG_PTR_W-1:0] rd_ptr_q;
  logic [ERRLOG_PTR_W-1:0] rd_ptr_d;
  logic rd_ptr_en;

  logic [ERRLOG_CNT_W-1:0] count_q;
  logic [ERRLOG_CNT_W-1:0] count_d;
  logic count_en;

  logic [ERRLOG_OVF_W-1:0] overflow_d;
  logic overflow_en;

  logic pop;
  logic [ERRLOG_CNT_W-1:0] space;
  logic [NUM_SUBCH-1:0] push;
  logic [NUM_SUBCH-1:0] drop;
  logic [NUM_SUBCH-1:0][ERRLOG_PTR_W-1:0] push_ptr;
  logic [ERRLOG_CNT_W-1:0] push_count;
  logic [ERRLOG_OVF_W-1:0] drop_count;
  mdn_errlog_entry_t [NUM_SUBCH-1:0] push_entry;

  assign pop   = core_log_pop && (count_q != '0);

  // a pop in the same cycle makes room for a push
  assign space = ERRLOG_CNT_W'(ERRLOG_DEPTH) - count_q + ERRLOG_CNT_W'(pop);

  // subchannel 0 takes the first free place
  always_comb begin
    push_count = '0;
    drop_count = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      push_ptr[s] = wr_ptr_q + ERRLOG_PTR_W'(push_count);
      push[s] = subch_regs_err_valid[s] && (push_count < space);
      drop[s] = subch_regs_err_valid[s] && !push[s];
      push_entry[s].subch = SUBCH_W'(s);
      push_entry[s].rpt = subch_regs_err_rpt[s];
      push_count = push_count + ERRLOG_CNT_W'(push[s]);
      drop_count = drop_count + ERRLOG_OVF_W'(drop[s]);
    end
  end

  assign wr_ptr_d = wr_ptr_q + ERRLOG_PTR_W'(push_count);
  assign wr_ptr_en = (push != '0);
  assign rd_ptr_d = rd_ptr_q + 1'b1;
  assign rd_ptr_en = pop;
  assign count_d = count_q + push_count - ERRLOG_CNT_W'(pop);
  assign count_en = (push != '0) || pop;

  assign overflow_en = (drop != '0);
  assign overflow_d = log_core_overflow_q + drop_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      log_core_overflow_q <= '0;
    end else begin
      if (wr_ptr_en) wr_ptr_q <= wr_ptr_d;
      if (rd_ptr_en) rd_ptr_q <= rd_ptr_d;
      if (count_en) count_q <= count_d;
      if (overflow_en) log_core_overflow_q <= overflow_d;
    end
  end

  // entries are written before they are valid
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (push[s]) entry_q[push_ptr[s]] <= push_entry[s];
    end
  end

  assign log_core_valid = (count_q != '0);
  assign log_core_head  = log_core_valid ? entry_q[rd_ptr_q] : '0;
  assign log_core_count = count_q;
  assign log_core_push  = push;
  assign log_core_drop  = drop;

endmodule
