module mdn_cmdq
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [IDLE_W-1:0] cfg_age_limit,
    input logic [TIME_W-1:0] cfg_page_timeout,
    input logic              cfg_two_ranks,

    input  logic                       wbuf_cmdq_rd_ins_valid,
    input  logic        [RQ_IDX_W-1:0] wbuf_cmdq_rd_ins_idx,
    input  mdn_cq_ins_t                wbuf_cmdq_rd_ins,
    input  logic                       wbuf_cmdq_wr_ins_valid,
    input  logic        [WQ_IDX_W-1:0] wbuf_cmdq_wr_ins_idx,
    input  mdn_cq_ins_t                wbuf_cmdq_wr_ins,
    output logic        [RQ_DEPTH-1:0] cmdq_wbuf_rq_free,
    input  logic        [WQ_DEPTH-1:0] wbuf_cmdq_wr_ready,

    // registered grant, applied at the end of its cycle
    // verilator lint_off UNUSEDSIGNAL
    input mdn_slot_t                grant_cmdq_row_q,
    input mdn_slot_t                grant_cmdq_col_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [CQ_DEPTH-1:0] grant_cmdq_cas_q,

    output logic       [ CQ_DEPTH-1:0]               cmdq_entry_valid,
    output mdn_coord_t [ CQ_DEPTH-1:0]               cmdq_entry_coord,
    output mdn_rtag_t  [ CQ_DEPTH-1:0]               cmdq_entry_tag,
    output logic       [ CQ_DEPTH-1:0]               cmdq_entry_hit,
    output logic       [ CQ_DEPTH-1:0]               cmdq_entry_open,
    output logic       [ CQ_DEPTH-1:0]               cmdq_entry_urgent,
    output logic       [ WQ_DEPTH-1:0]               cmdq_wr_aged,
    output logic       [ CQ_DEPTH-1:0]               cmdq_entry_issuable,
    output logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_order,
    output logic       [ CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_same_bank,
    output logic       [NUM_BANKS-1:0]               cmdq_bank_open,
    output logic       [NUM_BANKS-1:0]               cmdq_bank_expired
);

  logic           [ CQ_DEPTH-1:0]               valid_q;
  mdn_coord_t     [ CQ_DEPTH-1:0]               coord_q;
  mdn_rtag_t      [ CQ_DEPTH-1:0]               tag_q;
  logic           [ CQ_DEPTH-1:0]               hit_q;
  logic           [ CQ_DEPTH-1:0]               open_q;
  logic           [ CQ_DEPTH-1:0][  IDLE_W-1:0] age_q;
  mdn_sched_key_t [ CQ_DEPTH-1:0]               key_q;
  logic           [ WQ_DEPTH-1:0][CQ_DEPTH-1:0] dep_q;
  logic           [NUM_PAIRS-1:0]               older_q;
  logic           [NUM_PAIRS-1:0]               same_bank_q;
  logic           [NUM_BANKS-1:0]               bank_open_q;
  logic           [NUM_BANKS-1:0][   ROW_W-1:0] bank_row_q;
  logic           [NUM_BANKS-1:0][  TIME_W-1:0] bank_idle_q;

  // grant effects this cycle
  logic                                         grant_act;
  logic           [NUM_BANKS-1:0]               grant_act_banks;
  logic           [NUM_BANKS-1:0]               grant_close_banks;
  logic           [NUM_BANKS-1:0]               grant_touch_banks;

  assign grant_act = grant_cmdq_row_q.cmd == CMD_ACT;
  assign grant_act_banks = grant_act ? one_bank(
      grant_cmdq_row_q.rank, grant_cmdq_row_q.bg, grant_cmdq_row_q.bank
  ) : '0;
  assign grant_close_banks = close_set(
      grant_cmdq_row_q.cmd, grant_cmdq_row_q.rank, grant_cmdq_row_q.bg, grant_cmdq_row_q.bank
  ) | close_set(
      grant_cmdq_col_q.cmd, grant_cmdq_col_q.rank, grant_cmdq_col_q.bg, grant_cmdq_col_q.bank
  );
  assign grant_touch_banks = touch_set(
      grant_cmdq_row_q.cmd, grant_cmdq_row_q.rank, grant_cmdq_row_q.bg, grant_cmdq_row_q.bank
  ) | touch_set(
      grant_cmdq_col_q.cmd, grant_cmdq_col_q.rank, grant_cmdq_col_q.bg, grant_cmdq_col_q.bank
  );

  // insertion
  logic [CQ_DEPTH-1:0] ins_rd_vec;
  logic [CQ_DEPTH-1:0] ins_wr_vec;
  logic [CQ_DEPTH-1:0] ins_vec;
  logic [CQ_IDX_W-1:0] ins_wr_entry;

  assign ins_wr_entry = CQ_IDX_W'(RQ_DEPTH) + CQ_IDX_W'(wbuf_cmdq_wr_ins_idx);

  always_comb begin
    ins_rd_vec = '0;
    ins_wr_vec = '0;
    ins_rd_vec[CQ_IDX_W'(wbuf_cmdq_rd_ins_idx)] = wbuf_cmdq_rd_ins_valid;
    ins_wr_vec[ins_wr_entry] = wbuf_cmdq_wr_ins_valid;
  end

  assign ins_vec = ins_rd_vec | ins_wr_vec;

  // bank state after this cycle's commands
  logic [BANK_IDX_W-1:0] ins_rd_bank;
  logic [BANK_IDX_W-1:0] ins_wr_bank;
  logic                  ins_rd_open;
  logic                  ins_wr_open;
  logic                  ins_rd_hit;
  logic                  ins_wr_hit;

  assign ins_rd_bank = bank_index(
      wbuf_cmdq_rd_ins.coord.rank, wbuf_cmdq_rd_ins.coord.bg, wbuf_cmdq_rd_ins.coord.bank
  );
  assign ins_wr_bank = bank_index(
      wbuf_cmdq_wr_ins.coord.rank, wbuf_cmdq_wr_ins.coord.bg, wbuf_cmdq_wr_ins.coord.bank
  );

  assign ins_rd_open = grant_act_banks[ins_rd_bank] |
                       (bank_open_q[ins_rd_bank] & ~grant_close_banks[ins_rd_bank]);
  assign ins_wr_open = grant_act_banks[ins_wr_bank] |
                       (bank_open_q[ins_wr_bank] & ~grant_close_banks[ins_wr_bank]);
  assign ins_rd_hit = ins_rd_open & (wbuf_cmdq_rd_ins.coord.row ==
                      (grant_act_banks[ins_rd_bank] ? grant_cmdq_row_q.row : bank_row_q[ins_rd_bank]));
  assign ins_wr_hit = ins_wr_open & (wbuf_cmdq_wr_ins.coord.row ==
                      (grant_act_banks[ins_wr_bank] ? grant_cmdq_row_q.row : bank_row_q[ins_wr_bank]));

  // same-line and same-bank compares against the new entries
  logic [CQ_DEPTH-1:0] match_rd_bank;
  logic [CQ_DEPTH-1:0] match_wr_bank;
  logic [CQ_DEPTH-1:0] match_wr_line;
  logic                ins_pair_bank;
  logic                ins_pair_line;

  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_match
    assign match_rd_bank[e] = bank_index(
        coord_q[e].rank, coord_q[e].bg, coord_q[e].bank
    ) == ins_rd_bank;
    assign match_wr_bank[e] = bank_index(
        coord_q[e].rank, coord_q[e].bg, coord_q[e].bank
    ) == ins_wr_bank;
    assign match_wr_line[e] = coord_q[e] == wbuf_cmdq_wr_ins.coord;
  end

  assign ins_pair_bank = ins_rd_bank == ins_wr_bank;
  assign ins_pair_line = wbuf_cmdq_rd_ins.coord == wbuf_cmdq_wr_ins.coord;

  // write dependencies at insertion
  logic [CQ_DEPTH-1:0] dep_new;

  always_comb begin
    dep_new = valid_q & ~grant_cmdq_cas_q & match_wr_line;
    dep_new = dep_new | (ins_rd_vec & {CQ_DEPTH{ins_pair_line}});
    dep_new[ins_wr_entry] = 1'b0;
  end

  // reads that a queued write waits on
  logic [RQ_DEPTH-1:0] waited_on;
  logic [WQ_DEPTH-1:0] dep_pending;

  always_comb begin
    waited_on = '0;
    for (int unsigned w = 0; w < WQ_DEPTH; w++) begin
      waited_on = waited_on | dep_q[w][RQ_DEPTH-1:0];
      dep_pending[w] = |dep_q[w];
    end
  end

  // write batch rank preference
  logic [NUM_RANKS-1:0] rd_rank_used;

  always_comb begin
    rd_rank_used = '0;
    for (int unsigned r = 0; r < RQ_DEPTH; r++) begin
      rd_rank_used[coord_q[r].rank] = rd_rank_used[coord_q[r].rank] | valid_q[r];
    end
  end

  // entries
  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_entry
    logic                            ins_here;
    logic                            ins_from_wr;
    logic                            cas_here;
    logic           [BANK_IDX_W-1:0] bank_here;
    logic                            act_here;
    logic                            close_here;
    logic                            valid_d;
    logic                            tag_en;
    logic                            hit_d;
    logic                            open_d;
    logic                            age_en;
    logic           [    IDLE_W-1:0] age_d;
    mdn_sched_key_t                  key_d;
    logic                            rank_pref;
    logic                            read_waited;

    assign ins_here = ins_vec[e];
    assign ins_from_wr = (e >= RQ_DEPTH);
    assign cas_here = grant_cmdq_cas_q[e];
    assign bank_here = bank_index(coord_q[e].rank, coord_q[e].bg, coord_q[e].bank);
    assign act_here = grant_act_banks[bank_here];
    assign close_here = grant_close_banks[bank_here];

    assign valid_d = ins_here | (valid_q[e] & ~cas_here);
    assign tag_en = ins_here | act_here | close_here;

    always_comb begin
      if (ins_here) begin
        hit_d  = ins_from_wr ? ins_wr_hit : ins_rd_hit;
        open_d = ins_from_wr ? ins_wr_open : ins_rd_open;
      end else if (act_here) begin
        hit_d  = coord_q[e].row == grant_cmdq_row_q.row;
        open_d = 1'b1;
      end else begin
        hit_d  = 1'b0;
        open_d = 1'b0;
      end
    end

    assign age_en = ins_here | (valid_q[e] & ~&age_q[e]);
    assign age_d  = ins_here ? '0 : age_q[e] + 1'b1;

    if (e >= RQ_DEPTH) begin : g_pref
      assign rank_pref   = cfg_two_ranks & rd_rank_used[coord_q[e].rank] & ~&rd_rank_used;
      assign read_waited = 1'b0;
    end else begin : g_no_pref
      assign rank_pref   = 1'b0;
      assign read_waited = waited_on[e];
    end

    always_comb begin
      if (ins_here) begin
        key_d.urgent = 1'b0;
        key_d.prio = ins_from_wr ? wbuf_cmdq_wr_ins.prio : wbuf_cmdq_rd_ins.prio;
        key_d.rank_pref = 1'b0;
      end else begin
        key_d.urgent = valid_q[e] & ((age_q[e] >= cfg_age_limit) | read_waited);
        key_d.prio = key_q[e].prio;
        key_d.rank_pref = valid_q[e] & rank_pref;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[e] <= 1'b0;
        hit_q[e]   <= 1'b0;
        open_q[e]  <= 1'b0;
        age_q[e]   <= '0;
        key_q[e]   <= '0;
      end else begin
        valid_q[e] <= valid_d;
        if (tag_en) begin
          hit_q[e]  <= hit_d;
          open_q[e] <= open_d;
        end
        if (age_en) age_q[e] <= age_d;
        key_q[e] <= key_d;
      end
    end

    always_ff @(posedge clk) begin
      if (ins_here) begin
        coord_q[e] <= ins_from_wr ? wbuf_cmdq_wr_ins.coord : wbuf_cmdq_rd_ins.coord;
        tag_q[e]   <= ins_from_wr ? wbuf_cmdq_wr_ins.tag : wbuf_cmdq_rd_ins.tag;
      end
    end

  end

  for (genvar w = 0; w < WQ_DEPTH; w++) begin : g_dep
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dep_q[w] <= '0;
      end else if (ins_wr_vec[RQ_DEPTH+w]) begin
        dep_q[w] <= dep_new;
      end else if (|grant_cmdq_cas_q) begin
        dep_q[w] <= dep_q[w] & ~grant_cmdq_cas_q;
      end
    end
  end

  // age and same-bank pairs, written at insertion
  for (genvar i = 0; i < CQ_DEPTH; i++) begin : g_pair_row
    for (genvar j = i + 1; j < CQ_DEPTH; j++) begin : g_pair_col
      localparam int unsigned P = pair_index(i, j);
      logic pair_en;
      logic same_bank_d;

      assign pair_en = ins_vec[i] | ins_vec[j];

      always_comb begin
        if (ins_vec[i] && ins_vec[j]) begin
          same_bank_d = ins_pair_bank;
        end else if (ins_vec[j]) begin
          same_bank_d = ins_rd_vec[j] ? match_rd_bank[i] : match_wr_bank[i];
        end else begin
          same_bank_d = ins_rd_vec[i] ? match_rd_bank[j] : match_wr_bank[j];
        end
      end

      // a read and a write inserted together: the read is the older
      always_ff @(posedge clk) begin
        if (pair_en) begin
          older_q[P] <= ins_vec[j];
          same_bank_q[P] <= same_bank_d;
        end
      end

      assign cmdq_entry_order[i][j] = (key_q[i] > key_q[j]) | ((key_q[i] == key_q[j]) & older_q[P]);
      assign cmdq_entry_order[j][i] = ~cmdq_entry_order[i][j];
      assign cmdq_entry_same_bank[i][j] = same_bank_q[P];
      assign cmdq_entry_same_bank[j][i] = same_bank_q[P];
    end
    // an entry is never behind itself, so a pick needs no self mask
    assign cmdq_entry_order[i][i] = 1'b1;
    assign cmdq_entry_same_bank[i][i] = 1'b0;
  end

  // bank state table
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bank_en;
    logic idle_en;

    assign bank_en = grant_act_banks[b] | grant_close_banks[b];
    assign idle_en = grant_touch_banks[b] | (bank_open_q[b] & ~&bank_idle_q[b]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_open_q[b] <= 1'b0;
        bank_idle_q[b] <= '0;
      end else begin
        if (bank_en) bank_open_q[b] <= grant_act_banks[b];
        if (idle_en) bank_idle_q[b] <= grant_touch_banks[b] ? '0 : bank_idle_q[b] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (grant_act_banks[b]) bank_row_q[b] <= grant_cmdq_row_q.row;
    end

    assign cmdq_bank_expired[b] = bank_idle_q[b] >= cfg_page_timeout;
  end

  // outputs
  assign cmdq_wbuf_rq_free = ~valid_q[RQ_DEPTH-1:0];
  assign cmdq_entry_valid = valid_q;
  assign cmdq_entry_coord = coord_q;
  assign cmdq_entry_tag = tag_q;
  assign cmdq_entry_hit = hit_q;
  assign cmdq_entry_open = open_q;
  assign cmdq_bank_open = bank_open_q;

  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_out
    assign cmdq_entry_urgent[e] = key_q[e].urgent;
    if (e >= RQ_DEPTH) begin : g_wr
      assign cmdq_wr_aged[e-RQ_DEPTH] = valid_q[e] & (age_q[e] >= cfg_age_limit);
      assign cmdq_entry_issuable[e] = valid_q[e] & wbuf_cmdq_wr_ready[e-RQ_DEPTH] &
                                      ~dep_pending[e-RQ_DEPTH];
    end else begin : g_rd
      assign cmdq_entry_issuable[e] = valid_q[e];
    end
  end

endmodule
