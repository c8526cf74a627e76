module mdn_sched_grant
  import mdn_pkg::*;
  import mdn_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stage 1 results
    input logic [ CQ_DEPTH-1:0] pick_col_win_s1,
    input logic [ CQ_DEPTH-1:0] pick_row_win_s1,
    input logic [ CQ_DEPTH-1:0] pick_row_pre_s1,
    input logic [ CQ_DEPTH-1:0] pick_autopre_s1,
    input logic [ CQ_DEPTH-1:0] pick_urgent_s1,
    input logic [NUM_BANKS-1:0] pick_lock_pre_s1,
    input logic [NUM_BANKS-1:0] pick_idle_pre_s1,

    // queue state
    input logic       [CQ_DEPTH-1:0]               cmdq_entry_valid,
    input mdn_coord_t [CQ_DEPTH-1:0]               cmdq_entry_coord,
    input mdn_rtag_t  [CQ_DEPTH-1:0]               cmdq_entry_tag,
    input logic       [CQ_DEPTH-1:0][CQ_DEPTH-1:0] cmdq_entry_order,
    input logic       [WQ_DEPTH-1:0]               wbuf_cmdq_wr_ready,

    // timing checker ready bits
    input logic [NUM_BANKS-1:0]             tim_sched_act_ok,
    input logic [NUM_BANKS-1:0]             tim_sched_pre_ok,
    input logic [NUM_BANKS-1:0]             tim_sched_rd_ok,
    input logic [NUM_BANKS-1:0]             tim_sched_wr_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_preab_ok,
    input logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_refab_ok,
    input logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_rfmab_ok,
    input logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_mrw_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_mpc_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_pde_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_pdx_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_sre_ok,
    input logic [NUM_RANKS-1:0]             tim_sched_srx_ok,

    // row-class sources
    input logic                        init_sched_req_valid,
    // forced has no meaning for init and power requests
    // verilator lint_off UNUSEDSIGNAL
    input mdn_rowreq_t                 init_sched_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        ref_sched_req_valid,
    input mdn_rowreq_t                 ref_sched_req,
    input logic                        rh_sched_req_valid,
    input mdn_rowreq_t                 rh_sched_req,
    input logic                        pwr_sched_req_valid,
    // verilator lint_off UNUSEDSIGNAL
    input mdn_rowreq_t                 pwr_sched_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [NUM_BANKS-1:0] src_grant_lock,
    input logic        [NUM_RANKS-1:0] pwr_sched_rank_asleep,
    input logic                        phy_sched_phyupd_req,

    // registered grant
    output mdn_slot_t                grant_row_q,
    output mdn_slot_t                grant_col_q,
    output mdn_rtag_t                grant_col_tag_q,
    output logic      [CQ_DEPTH-1:0] grant_cas_q,
    output logic                     grant_wr_pick_valid_q,
    output logic      [WQ_IDX_W-1:0] grant_wr_pick_idx_q,
    output logic                     grant_init_gnt_q,
    output logic                     grant_ref_gnt_q,
    output logic                     grant_rh_gnt_q,
    output logic                     grant_pwr_gnt_q,
    output logic                     grant_phyupd_ack_q
);

  // one-cycle masks of the grant in flight, two cycles for stale stage 1 banks
  logic [NUM_BANKS-1:0] touch_q;
  logic [NUM_BANKS-1:0] touch_prev_q;
  logic [NUM_BANKS-1:0] mask_bank;
  logic                 mask_col;
  logic [NUM_RANKS-1:0] mask_row_rank;
  logic                 upd_block;
  logic                 forced_ref_pending;

  assign mask_bank = touch_q | touch_prev_q;
  assign mask_col  = grant_col_q.cmd != CMD_NOP;

  always_comb begin
    mask_row_rank = '0;
    mask_row_rank[grant_row_q.rank] = grant_row_q.cmd != CMD_NOP;
  end

  assign forced_ref_pending = ref_sched_req_valid & ref_sched_req.forced;
  assign upd_block = phy_sched_phyupd_req & (grant_phyupd_ack_q | ~forced_ref_pending);

  // source requests

  function automatic logic is_wake(mdn_cmd_e cmd);
    return cmd inside {CMD_PDX, CMD_SRX};
  endfunction

  function automatic logic is_rfm(mdn_cmd_e cmd);
    return cmd inside {CMD_RFMAB, CMD_RFMSB};
  endfunction

  function automatic logic req_ready(mdn_cmd_e cmd, logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                     logic [BA_W-1:0] bank);
    logic [BANK_IDX_W-1:0] idx;
    idx = bank_index(rank, bg, bank);
    unique case (cmd)
      CMD_ACT: return tim_sched_act_ok[idx];
      CMD_PREPB: return tim_sched_pre_ok[idx];
      CMD_PREAB: return tim_sched_preab_ok[rank];
      CMD_PRESB: return tim_sched_presb_ok[rank][bank];
      CMD_REFAB: return tim_sched_refab_ok[rank];
      CMD_REFSB: return tim_sched_refsb_ok[rank][bank];
      CMD_RFMAB: return tim_sched_rfmab_ok[rank];
      CMD_RFMSB: return tim_sched_rfmsb_ok[rank][bank];
      CMD_MRW, CMD_MRR: return tim_sched_mrw_ok[rank];
      CMD_MPC: return tim_sched_mpc_ok[rank];
      CMD_PDE: return tim_sched_pde_ok[rank];
      CMD_PDX: return tim_sched_pdx_ok[rank];
      CMD_SRE: return tim_sched_sre_ok[rank];
      CMD_SRX: return tim_sched_srx_ok[rank];
      CMD_NOP, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: return 1'b0;
    endcase
    return 1'b0;
  endfunction

  // not behind the grant in flight, and a rank in power-down takes only its wake
  function automatic logic req_free(mdn_cmd_e cmd, logic [RANK_W-1:0] rank, logic [BG_W-1:0] bg,
                                    logic [BA_W-1:0] bank, logic [NUM_BANKS-1:0] mask,
                                    logic [NUM_RANKS-1:0] row_rank, logic [NUM_RANKS-1:0] asleep);
    return ~|(touch_set(cmd, rank, bg, bank) & mask) & ~row_rank[rank] &
        (~asleep[rank] | is_wake(cmd));
  endfunction

  mdn_slot_t init_slot;
  mdn_slot_t ref_slot;
  mdn_slot_t rh_slot;
  mdn_slot_t pwr_slot;

  assign init_slot = '{
          cmd: init_sched_req.cmd,
          rank: init_sched_req.rank,
          bg: init_sched_req.bg,
          bank: init_sched_req.bank,
          row: init_sched_req.row,
          col: '0,
          payload: init_sched_req.payload
      };
  assign ref_slot = '{
          cmd: ref_sched_req.cmd,
          rank: ref_sched_req.rank,
          bg: ref_sched_req.bg,
          bank: ref_sched_req.bank,
          row: ref_sched_req.row,
          col: '0,
          payload: ref_sched_req.payload
      };
  assign rh_slot = '{
          cmd: rh_sched_req.cmd,
          rank: rh_sched_req.rank,
          bg: rh_sched_req.bg,
          bank: rh_sched_req.bank,
          row: rh_sched_req.row,
          col: '0,
          payload: rh_sched_req.payload
      };
  assign pwr_slot = '{
          cmd: pwr_sched_req.cmd,
          rank: pwr_sched_req.rank,
          bg: pwr_sched_req.bg,
          bank: pwr_sched_req.bank,
          row: pwr_sched_req.row,
          col: '0,
          payload: pwr_sched_req.payload
      };

  logic init_ok;
  logic ref_ok;
  logic rh_ok;
  logic pwr_ok;

  assign init_ok = init_sched_req_valid & ~upd_block & req_ready(
      init_slot.cmd, init_slot.rank, init_slot.bg, init_slot.bank
  ) & req_free(
      init_slot.cmd,
      init_slot.rank,
      init_slot.bg,
      init_slot.bank,
      mask_bank,
      mask_row_rank,
      pwr_sched_rank_asleep
  );
  assign ref_ok = ref_sched_req_valid & ~upd_block & req_ready(
      ref_slot.cmd, ref_slot.rank, ref_slot.bg, ref_slot.bank
  ) & req_free(
      ref_slot.cmd,
      ref_slot.rank,
      ref_slot.bg,
      ref_slot.bank,
      mask_bank,
      mask_row_rank,
      pwr_sched_rank_asleep
  );
  assign rh_ok = rh_sched_req_valid & ~upd_block & req_ready(
      rh_slot.cmd, rh_slot.rank, rh_slot.bg, rh_slot.bank
  ) & req_free(
      rh_slot.cmd,
      rh_slot.rank,
      rh_slot.bg,
      rh_slot.bank,
      mask_bank,
      mask_row_rank,
      pwr_sched_rank_asleep
  );
  assign pwr_ok = pwr_sched_req_valid & ~upd_block & req_ready(
      pwr_slot.cmd, pwr_slot.rank, pwr_slot.bg, pwr_slot.bank
  ) & req_free(
      pwr_slot.cmd,
      pwr_slot.rank,
      pwr_slot.bg,
      pwr_slot.bank,
      mask_bank,
      mask_row_rank,
      pwr_sched_rank_asleep
  );

  // queue entries
  logic [CQ_DEPTH-1:0] col_elig;
  logic [CQ_DEPTH-1:0] row_elig;
  logic [CQ_DEPTH-1:0] col_pick;
  logic [CQ_DEPTH-1:0] row_pick;

  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_entry
    logic [BANK_IDX_W-1:0] bank;
    logic [    RANK_W-1:0] rank;
    logic                  col_ready;
    logic                  row_ready;
    logic                  free;

    assign bank = bank_index(
        cmdq_entry_coord[e].rank, cmdq_entry_coord[e].bg, cmdq_entry_coord[e].bank
    );
    assign rank = cmdq_entry_coord[e].rank;
    assign free = cmdq_entry_valid[e] & ~mask_bank[bank] & ~pwr_sched_rank_asleep[rank];

    if (e >= RQ_DEPTH) begin : g_wr
      assign col_ready = tim_sched_wr_ok[bank] & wbuf_cmdq_wr_ready[e-RQ_DEPTH];
    end else begin : g_rd
      assign col_ready = tim_sched_rd_ok[bank];
    end

    assign row_ready = pick_row_pre_s1[e] ? tim_sched_pre_ok[bank] :
                       (tim_sched_act_ok[bank] & ~src_grant_lock[bank]);

    assign col_elig[e] = pick_col_win_s1[e] & free & col_ready & ~src_grant_lock[bank] &
                         ~mask_col & ~upd_block;
    assign row_elig[e] = pick_row_win_s1[e] & free & row_ready & ~mask_row_rank[rank] & ~upd_block;
  end

  for (genvar e = 0; e < CQ_DEPTH; e++) begin : g_pick
    assign col_pick[e] = col_elig[e] & ~|(col_elig & ~cmdq_entry_order[e]);
    assign row_pick[e] = row_elig[e] & ~|(row_elig & ~cmdq_entry_order[e]);
  end

  // bank closes without an entry, lowest bank first
  logic [NUM_BANKS-1:0] lock_elig;
  logic [NUM_BANKS-1:0] idle_elig;
  logic [NUM_BANKS-1:0] lock_pick;
  logic [NUM_BANKS-1:0] idle_pick;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned RANK = b / BANKS_PER_RANK;
    logic free;

    assign free = tim_sched_pre_ok[b] & ~mask_bank[b] & ~mask_row_rank[RANK] &
                  ~pwr_sched_rank_asleep[RANK] & ~upd_block;
    assign lock_elig[b] = pick_lock_pre_s1[b] & free;
    assign idle_elig[b] = pick_idle_pre_s1[b] & free;
  end

  assign lock_pick = lock_elig & (~lock_elig + 1'b1);
  assign idle_pick = idle_elig & (~idle_elig + 1'b1);

  // row source order
  typedef enum logic [3:0] {
    ROW_NONE,
    ROW_INIT,
    ROW_PWR_EXIT,
    ROW_REF_FORCED,
    ROW_RFM_FORCED,
    ROW_LOCK_PRE,
    ROW_QUEUE_URGENT,
    ROW_VICTIM,
    ROW_QUEUE,
    ROW_IDLE_PRE,
    ROW_REF_PULLED,
    ROW_PWR_ENTRY
  } row_src_e;

  row_src_e row_src;
  logic     queue_urgent;

  assign queue_urgent = |(row_elig & pick_urgent_s1);

  always_comb begin
    if (init_ok) begin
      row_src = ROW_INIT;
    end else if (pwr_ok && is_wake(pwr_sched_req.cmd)) begin
      row_src = ROW_PWR_EXIT;
    end else if (ref_ok && ref_sched_req.forced) begin
      row_src = ROW_REF_FORCED;
    end else if (rh_ok && rh_sched_req.forced && is_rfm(rh_sched_req.cmd)) begin
      row_src = ROW_RFM_FORCED;
    end else if (|lock_elig) begin
      row_src = ROW_LOCK_PRE;
    end else if (queue_urgent) begin
      row_src = ROW_QUEUE_URGENT;
    end else if (rh_ok) begin
      row_src = ROW_VICTIM;
    end else if (|row_elig) begin
      row_src = ROW_QUEUE;
    end else if (|idle_elig) begin
      row_src = ROW_IDLE_PRE;
    end else if (ref_ok) begin
      row_src = ROW_REF_PULLED;
    end else if (pwr_ok) begin
      row_src = ROW_PWR_ENTRY;
    end else begin
      row_src = ROW_NONE;
    end
  end

  // queue row command
  mdn_coord_t row_coord;
  logic       row_is_pre;

  always_comb begin
    row_coord  = '0;
    row_is_pre = 1'b0;
    for (int unsigned e = 0; e < CQ_DEPTH; e++) begin
      row_coord |= row_pick[e] ? cmdq_entry_coord[e] : mdn_coord_t'('0);
      row_is_pre |= row_pick[e] & pick_row_pre_s1[e];
    end
  end

  // bank close command
  logic [BANK_IDX_W-1:0] close_bank;

  always_comb begin
    close_bank = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      close_bank |= ((row_src == ROW_LOCK_PRE) ? lock_pick[b] : idle_pick[b]) ? BANK_IDX_W'(b) : '0;
    end
  end

  mdn_slot_t row_slot;

  always_comb begin
    row_slot = '0;
    unique case (row_src)
      ROW_INIT: row_slot = init_slot;
      ROW_PWR_EXIT, ROW_PWR_ENTRY: row_slot = pwr_slot;
      ROW_REF_FORCED, ROW_REF_PULLED: row_slot = ref_slot;
      ROW_RFM_FORCED, ROW_VICTIM: row_slot = rh_slot;
      ROW_QUEUE_URGENT, ROW_QUEUE: begin
        row_slot.cmd  = row_is_pre ? CMD_PREPB : CMD_ACT;
        row_slot.rank = row_coord.rank;
        row_slot.bg   = row_coord.bg;
        row_slot.bank = row_coord.bank;
        row_slot.row  = row_is_pre ? '0 : row_coord.row;
      end
      ROW_LOCK_PRE, ROW_IDLE_PRE: begin
        row_slot.cmd = CMD_PREPB;
        {row_slot.rank, row_slot.bg, row_slot.bank} = close_bank;
      end
      ROW_NONE: row_slot = '0;
    endcase
  end

  // column command
  mdn_coord_t                col_coord;
  mdn_rtag_t                 col_tag;
  logic                      col_valid;
  logic                      col_write;
  logic                      col_autopre;
  logic       [WQ_IDX_W-1:0] col_wr_idx;

  always_comb begin
    col_coord = '0;
    col_tag = '0;
    col_autopre = 1'b0;
    col_wr_idx = '0;
    for (int unsigned e = 0; e < CQ_DEPTH; e++) begin
      col_coord |= col_pick[e] ? cmdq_entry_coord[e] : mdn_coord_t'('0);
      col_tag |= col_pick[e] ? cmdq_entry_tag[e] : mdn_rtag_t'('0);
      col_autopre |= col_pick[e] & pick_autopre_s1[e];
    end
    for (int unsigned w = 0; w < WQ_DEPTH; w++) begin
      col_wr_idx |= col_pick[RQ_DEPTH+w] ? WQ_IDX_W'(w) : '0;
    end
  end

  assign col_valid = |col_pick;
  assign col_write = |col_pick[CQ_DEPTH-1:RQ_DEPTH];

  mdn_slot_t col_slot;
  mdn_rtag_t col_slot_tag;

  always_comb begin
    col_slot = '0;
    col_slot_tag = '0;
    if (col_valid) begin
      if (col_write) begin
        col_slot.cmd = col_autopre ? CMD_WRA : CMD_WR;
        col_slot_tag.src = col_tag.src;
        col_slot_tag.idx = TAG_IDX_W'(col_wr_idx);
      end else begin
        col_slot.cmd = col_autopre ? CMD_RDA : CMD_RD;
        col_slot_tag = col_tag;
      end
      col_slot.rank = col_coord.rank;
      col_slot.bg   = col_coord.bg;
      col_slot.bank = col_coord.bank;
      col_slot.row  = col_coord.row;
      col_slot.col  = {col_coord.col, {(DCOL_W - COL_W) {1'b0}}};
    end
  end

  // a row command to the bank of this cycle's column command waits
  logic      row_conflict;
  mdn_slot_t row_grant;
  row_src_e  row_grant_src;

  assign row_conflict = |(touch_set(
      row_slot.cmd, row_slot.rank, row_slot.bg, row_slot.bank
  ) & touch_set(
      col_slot.cmd, col_slot.rank, col_slot.bg, col_slot.bank
  ));
  assign row_grant = row_conflict ? '0 : row_slot;
  assign row_grant_src = row_conflict ? ROW_NONE : row_src;

  // grant register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_row_q <= '0;
      grant_col_q <= '0;
      grant_col_tag_q <= '0;
      grant_cas_q <= '0;
      grant_wr_pick_valid_q <= 1'b0;
      grant_wr_pick_idx_q <= '0;
      grant_init_gnt_q <= 1'b0;
      grant_ref_gnt_q <= 1'b0;
      grant_rh_gnt_q <= 1'b0;
      grant_pwr_gnt_q <= 1'b0;
      grant_phyupd_ack_q <= 1'b0;
      touch_q <= '0;
      touch_prev_q <= '0;
    end else begin
      grant_row_q <= row_grant;
      grant_col_q <= col_slot;
      grant_col_tag_q <= col_slot_tag;
      grant_cas_q <= col_pick;
      grant_wr_pick_valid_q <= col_write;
      grant_wr_pick_idx_q <= col_wr_idx;
      grant_init_gnt_q <= row_grant_src == ROW_INIT;
      grant_ref_gnt_q <= row_grant_src inside {ROW_REF_FORCED, ROW_REF_PULLED};
      grant_rh_gnt_q <= row_grant_src inside {ROW_RFM_FORCED, ROW_VICTIM};
      grant_pwr_gnt_q <= row_grant_src inside {ROW_PWR_EXIT, ROW_PWR_ENTRY};
      grant_phyupd_ack_q <= upd_block;
      touch_q <= touch_set(
          row_grant.cmd, row_grant.rank, row_grant.bg, row_grant.bank
      ) | touch_set(
          col_slot.cmd, col_slot.rank, col_slot.bg, col_slot.bank
      );
      touch_prev_q <= touch_q;
    end
  end

endmodule
