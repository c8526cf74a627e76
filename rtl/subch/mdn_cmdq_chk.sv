module mdn_cmdq_chk
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     wbuf_cmdq_rd_ins_valid,
    input logic       [ RQ_IDX_W-1:0]               wbuf_cmdq_rd_ins_idx,
    input logic                                     wbuf_cmdq_wr_ins_valid,
    input logic       [ WQ_IDX_W-1:0]               wbuf_cmdq_wr_ins_idx,
    // verilator lint_off UNUSEDSIGNAL
    input mdn_slot_t                                grant_cmdq_row_q,
    input mdn_slot_t                                grant_cmdq_col_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [ CQ_DEPTH-1:0]               grant_cmdq_cas_q,
    input logic       [ CQ_DEPTH-1:0]               valid_q,
    input mdn_coord_t [ CQ_DEPTH-1:0]               coord_q,
    input logic       [ CQ_DEPTH-1:0]               hit_q,
    input logic       [ CQ_DEPTH-1:0]               open_q,
    input logic       [ WQ_DEPTH-1:0][CQ_DEPTH-1:0] dep_q,
    input logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_same_bank,
    input logic       [NUM_BANKS-1:0]               bank_open_q,
    input logic       [NUM_BANKS-1:0][   ROW_W-1:0] bank_row_q
);

  // tags agree with the bank state table
  logic [CQ_DEPTH-1:0] tag_bad;
  logic [CQ_DEPTH-1:0] same_bank_bad;
  logic [CQ_DEPTH-1:0] dep_bad;

  always_comb begin
    tag_bad = '0;
    same_bank_bad = '0;
    dep_bad = '0;
    for (int unsigned e = 0; e < CQ_DEPTH; e++) begin
      logic [BANK_IDX_W-1:0] bank;
      bank = bank_index(coord_q[e].rank, coord_q[e].bg, coord_q[e].bank);
      if (valid_q[e]) begin
        tag_bad[e] = (open_q[e] != bank_open_q[bank]) ||
                     (hit_q[e] != (bank_open_q[bank] && (bank_row_q[bank] == coord_q[e].row)));
        for (int unsigned j = 0; j < CQ_DEPTH; j++) begin
          if (j != e && valid_q[j] && cmdq_entry_same_bank[e][j] != (bank == bank_index(
                  coord_q[j].rank, coord_q[j].bg, coord_q[j].bank
              )))
            same_bank_bad[e] = 1'b1;
        end
      end
    end
    for (int unsigned w = 0; w < WQ_DEPTH; w++) begin
      dep_bad[RQ_DEPTH+w] = |(dep_q[w] & ~valid_q) | (dep_q[w][RQ_DEPTH+w]);
    end
  end

  logic [BANK_IDX_W-1:0] col_bank;
  logic [BANK_IDX_W-1:0] row_bank;

  assign col_bank = bank_index(grant_cmdq_col_q.rank, grant_cmdq_col_q.bg, grant_cmdq_col_q.bank);
  assign row_bank = bank_index(grant_cmdq_row_q.rank, grant_cmdq_row_q.bg, grant_cmdq_row_q.bank);

  hit_tags :
  assert property (@(posedge clk) disable iff (!rst_n) tag_bad == '0);
  same_bank_matrix :
  assert property (@(posedge clk) disable iff (!rst_n) same_bank_bad == '0);
  deps_on_queued :
  assert property (@(posedge clk) disable iff (!rst_n) dep_bad == '0);

  rd_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_cmdq_rd_ins_valid |-> !valid_q[CQ_IDX_W'(wbuf_cmdq_rd_ins_idx)]);
  wr_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_cmdq_wr_ins_valid |-> !valid_q[CQ_IDX_W'(RQ_DEPTH)+CQ_IDX_W'(wbuf_cmdq_wr_ins_idx)]);

  cas_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_cmdq_cas_q));
  cas_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (grant_cmdq_cas_q & ~valid_q) == '0);
  cas_with_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_cmdq_cas_q != '0) == (grant_cmdq_col_q.cmd != CMD_NOP));

  col_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_cmdq_col_q.cmd != CMD_NOP) |->
      bank_open_q[col_bank] && (bank_row_q[col_bank] == grant_cmdq_col_q.row));
  act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_cmdq_row_q.cmd == CMD_ACT) |-> !bank_open_q[row_bank]);

endmodule

bind mdn_cmdq mdn_cmdq_chk u_cmdq_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .wbuf_cmdq_rd_ins_valid(wbuf_cmdq_rd_ins_valid),
    .wbuf_cmdq_rd_ins_idx  (wbuf_cmdq_rd_ins_idx),
    .wbuf_cmdq_wr_ins_valid(wbuf_cmdq_wr_ins_valid),
    .wbuf_cmdq_wr_ins_idx  (wbuf_cmdq_wr_ins_idx),
    .grant_cmdq_row_q      (grant_cmdq_row_q),
    .grant_cmdq_col_q      (grant_cmdq_col_q),
    .grant_cmdq_cas_q      (grant_cmdq_cas_q),
    .valid_q               (valid_q),
    .coord_q               (coord_q),
    .hit_q                 (hit_q),
    .open_q                (open_q),
    .dep_q                 (dep_q),
    .cmdq_entry_same_bank  (cmdq_entry_same_bank),
    .bank_open_q           (bank_open_q),
    .bank_row_q            (bank_row_q)
);
