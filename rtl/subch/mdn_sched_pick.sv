module mdn_sched_pick
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mdn_page_e                 cfg_page_policy,
    input logic                      mode_pick_write,
    input logic      [NUM_BANKS-1:0] src_pick_lock,

    input logic       [ CQ_DEPTH-1:0]               cmdq_entry_valid,
    input mdn_coord_t [ CQ_DEPTH-1:0]               cmdq_entry_coord,
    input logic       [ CQ_DEPTH-1:0]               cmdq_entry_hit,
    input logic       [ CQ_DEPTH-1:0]               cmdq_entry_open,
    input logic       [ CQ_DEPTH-1:0]               cmdq_entry_urgent,
    input logic       [ CQ_DEPTH-1:0]               cmdq_entry_issuable,
    input logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_order,
    input logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_same_bank,
    input logic       [NUM_BANKS-1:0]               cmdq_bank_open,
    input logic       [NUM_BANKS-1:0]               cmdq_bank_expired,

    output logic [ CQ_DEPTH-1:0] pick_col_win_s1,
    output logic [ CQ_DEPTH-1:0] pick_row_win_s1,
    output logic [ CQ_DEPTH-1:0] pick_row_pre_s1,
    output logic [ CQ_DEPTH-1:0] pick_autopre_s1,
    output logic [ CQ_DEPTH-1:0] pick_urgent_s1,
    output logic [NUM_BANKS-1:0] pick_lock_pre_s1,
    output logic [NUM_BANKS-1:0] pick_idle_pre_s1
);

  // Only entries of the current direction open a row or hold one open, so a write hit
  // cannot keep a bank from a read to another row in read mode, nor reopen its row.
  logic [CQ_DEPTH-1:0] entry_locked;
  logic [CQ_DEPTH-1:0] entry_dir;
  logic [CQ_DEPTH-1:0] entry_cand;
  logic [CQ_DEPTH-1:0] col_base;
  logic [CQ_DEPTH-1:0] need_row;
  logic [CQ_DEPTH-1:0] urgent_need;
  logic [CQ_DEPTH-1:0] bank_urgent_need;
  logic [CQ_DEPTH-1:0] col_cand;
  logic [CQ_DEPTH-1:0] bank_col_any;
  logic [CQ_DEPTH-1:0] row_cand;
  logic [CQ_DEPTH-1:0] col_win;
  logic [CQ_DEPTH-1:0] row_win;
  logic [CQ_DEPTH-1:0] queued_hit;
  logic [CQ_DEPTH-1:0] other_hit;

  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_entry
    assign entry_locked[e] = src_pick_lock[bank_index(
        cmdq_entry_coord[e].rank, cmdq_entry_coord[e].bg, cmdq_entry_coord[e].bank
    )];
    assign entry_dir[e] = (e >= RQ_DEPTH) == mode_pick_write;
  end

  assign entry_cand = cmdq_entry_issuable & entry_dir & ~entry_locked;
  assign col_base = entry_cand & cmdq_entry_hit;
  assign need_row = entry_cand & ~cmdq_entry_hit;
  assign urgent_need = need_row & cmdq_entry_urgent;
  assign queued_hit = cmdq_entry_valid & cmdq_entry_hit;

  // an urgent entry that needs another row holds back the plain hits of its bank
  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_bank_view
    assign bank_urgent_need[e] = urgent_need[e] | |(urgent_need & cmdq_entry_same_bank[e]);
    assign col_cand[e] = col_base[e] & (cmdq_entry_urgent[e] | ~bank_urgent_need[e]);
    assign bank_col_any[e] = col_cand[e] | |(col_cand & cmdq_entry_same_bank[e]);
    assign row_cand[e] = need_row[e] & (~cmdq_entry_open[e] | ~bank_col_any[e]);
    assign other_hit[e] = |(queued_hit & cmdq_entry_same_bank[e]);
  end

  // best candidate of each bank
  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_win
    assign col_win[e] = col_cand[e] & ~|(col_cand & cmdq_entry_same_bank[e] & ~cmdq_entry_order[e]);
    assign row_win[e] = row_cand[e] & ~|(row_cand & cmdq_entry_same_bank[e] & ~cmdq_entry_order[e]);
  end

  // per-bank closes without a waiting entry
  logic [NUM_BANKS-1:0] bank_hit;
  logic [NUM_BANKS-1:0] lock_pre;
  logic [NUM_BANKS-1:0] idle_pre;

  always_comb begin
    bank_hit = '0;
    for (int unsigned e = 0; e < CQ_DEPTH; e++) begin
      bank_hit[bank_index(cmdq_entry_coord[e].rank, cmdq_entry_coord[e].bg,
                          cmdq_entry_coord[e].bank)] |= queued_hit[e];
    end
  end

  assign lock_pre = cmdq_bank_open & src_pick_lock;
  assign idle_pre = cmdq_bank_open & ~src_pick_lock & ~bank_hit &
                    ({NUM_BANKS{cfg_page_policy == PAGE_CLOSED}} |
                     ({NUM_BANKS{cfg_page_policy == PAGE_TIMEOUT}} & cmdq_bank_expired));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_col_win_s1  <= '0;
      pick_row_win_s1  <= '0;
      pick_row_pre_s1  <= '0;
      pick_autopre_s1  <= '0;
      pick_urgent_s1   <= '0;
      pick_lock_pre_s1 <= '0;
      pick_idle_pre_s1 <= '0;
    end else begin
      pick_col_win_s1  <= col_win;
      pick_row_win_s1  <= row_win;
      pick_row_pre_s1  <= cmdq_entry_open;
      pick_autopre_s1  <= {CQ_DEPTH{cfg_page_policy == PAGE_CLOSED}} & ~other_hit;
      pick_urgent_s1   <= cmdq_entry_urgent;
      pick_lock_pre_s1 <= lock_pre;
      pick_idle_pre_s1 <= idle_pre;
    end
  end

endmodule
