module mdn_cmd_checker
  import mdn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input mdn_timing_cfg_t cfg_timing,

    // commands issued in this cycle, row slot ahead of column slot
    input mdn_slot_t cmd_row,
    input mdn_slot_t cmd_col,

    output logic        chk_violation,
    output logic [63:0] chk_rule
);

  localparam int unsigned AGE_W = TLONG_W;
  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned WINDOW = 4;

  typedef logic [AGE_W-1:0] age_t;

  localparam age_t AGE_MAX = '1;

  typedef enum logic [1:0] {
    MODE_AWAKE,
    MODE_POWER_DOWN,
    MODE_SELF_REFRESH
  } mode_e;

  // rule numbers, one bit each in chk_rule
  typedef enum int unsigned {
    RULE_OVERLAP,
    RULE_ACT_OPEN,
    RULE_COL_CLOSED,
    RULE_REF_OPEN,
    RULE_POWER,
    RULE_TRCD,
    RULE_TRAS,
    RULE_TRTP,
    RULE_TWR,
    RULE_TRC,
    RULE_TRP,
    RULE_TRRD_L,
    RULE_TRRD_S,
    RULE_TFAW,
    RULE_TCCD_L,
    RULE_TCCD_L_WR,
    RULE_TWTR_L,
    RULE_TCCD_S,
    RULE_TWTR_S,
    RULE_TRTW,
    RULE_TRDRD_RANK,
    RULE_TWRWR_RANK,
    RULE_TWRRD_RANK,
    RULE_TRFC,
    RULE_TRFCSB,
    RULE_TRFM,
    RULE_TRFMSB,
    RULE_TXP,
    RULE_TXS,
    RULE_TPD,
    RULE_TMRD,
    RULE_TMRW,
    RULE_TZQCAL,
    RULE_TZQLAT,
    RULE_COUNT
  } rule_e;

  function automatic age_t older(age_t age);
    return (age == AGE_MAX) ? AGE_MAX : age_t'(age + 1'b1);
  endfunction

  // true when fewer than the programmed cycles have passed
  function automatic logic early(age_t age, logic [TLONG_W-1:0] limit);
    return {1'b0, age} < {1'b0, limit};
  endfunction

  function automatic int unsigned bank_of(int unsigned r, int unsigned g, int unsigned a);
    return r * BANKS_PER_RANK + g * NUM_BA + a;
  endfunction

  // banks a command acts on
  function automatic logic covers(mdn_slot_t slot, int unsigned r, int unsigned g, int unsigned a);
    logic rank_match;
    rank_match = slot.rank == RANK_W'(r);
    case (slot.cmd)
      CMD_ACT, CMD_PREPB, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA:
      return rank_match && (slot.bg == BG_W'(g)) && (slot.bank == BA_W'(a));
      CMD_PRESB, CMD_REFSB, CMD_RFMSB: return rank_match && (slot.bank == BA_W'(a));
      CMD_NOP: return 1'b0;
      default: return rank_match;
    endcase
  endfunction

  function automatic logic is_column(mdn_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA) || (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction

  function automatic logic is_read(mdn_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_RDA);
  endfunction

  function automatic logic is_write(mdn_cmd_e cmd);
    return (cmd == CMD_WR) || (cmd == CMD_WRA);
  endfunction

  function automatic logic is_explicit_pre(mdn_cmd_e cmd);
    return (cmd == CMD_PREPB) || (cmd == CMD_PREAB) || (cmd == CMD_PRESB);
  endfunction

  // commands that need their banks precharged
  function automatic logic needs_idle(mdn_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_REFAB) || (cmd == CMD_REFSB) ||
        (cmd == CMD_RFMAB) || (cmd == CMD_RFMSB) || (cmd == CMD_SRE);
  endfunction

  // history
  logic [NUM_BANKS-1:0] bank_open_q;
  logic [NUM_BANKS-1:0] bank_auto_q;
  age_t bank_act_age_q[NUM_BANKS];
  age_t bank_pre_age_q[NUM_BANKS];
  age_t bank_rd_age_q[NUM_BANKS];
  age_t bank_wr_age_q[NUM_BANKS];
  age_t group_act_age_q[NUM_GROUPS];
  age_t group_rd_age_q[NUM_GROUPS];
  age_t group_wr_age_q[NUM_GROUPS];
  mode_e rank_mode_q[NUM_RANKS];
  age_t rank_act_age_q[NUM_RANKS][WINDOW];
  age_t rank_rd_age_q[NUM_RANKS];
  age_t rank_wr_age_q[NUM_RANKS];
  age_t rank_refab_age_q[NUM_RANKS];
  age_t rank_rfmab_age_q[NUM_RANKS];
  age_t rank_pde_age_q[NUM_RANKS];
  age_t rank_sre_age_q[NUM_RANKS];
  age_t rank_pdx_age_q[NUM_RANKS];
  age_t rank_srx_age_q[NUM_RANKS];
  age_t rank_mrw_age_q[NUM_RANKS];
  age_t rank_mpc_age_q[NUM_RANKS];
  age_t rank_refsb_age_q[NUM_RANKS][NUM_BA];
  age_t rank_rfmsb_age_q[NUM_RANKS][NUM_BA];

  // auto-precharge takes effect at the first cycle after the RDA or WRA in
  // which an explicit PRE to the bank would be legal
  logic [NUM_BANKS-1:0] bank_auto_now;
  age_t bank_pre_age[NUM_BANKS];

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_auto_now[b] = bank_auto_q[b] && !early(bank_act_age_q[b], TLONG_W'(cfg_timing.tras)) &&
          !early(bank_rd_age_q[b], TLONG_W'(cfg_timing.trtp)) &&
          !early(bank_wr_age_q[b], TLONG_W'(cfg_timing.twr));
      bank_pre_age[b] = bank_auto_now[b] ? '0 : bank_pre_age_q[b];
    end
  end

  logic [NUM_BANKS-1:0] row_cover;
  logic [NUM_BANKS-1:0] col_cover;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned g = 0; g < NUM_BG; g++) begin
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          row_cover[bank_of(r, g, a)] = covers(cmd_row, r, g, a);
          col_cover[bank_of(r, g, a)] = covers(cmd_col, r, g, a);
        end
      end
    end
  end

  // rule checks
  logic [RULE_COUNT-1:0] rule_hit;

  always_comb begin
    mdn_cmd_e row_cmd;
    mdn_cmd_e col_cmd;
    int unsigned row_rank;
    int unsigned col_rank;
    int unsigned col_group;
    int unsigned col_bank;

    row_cmd   = cmd_row.cmd;
    col_cmd   = cmd_col.cmd;
    row_rank  = int'(cmd_row.rank);
    col_rank  = int'(cmd_col.rank);
    col_group = col_rank * NUM_BG + int'(cmd_col.bg);
    col_bank  = bank_of(col_rank, int'(cmd_col.bg), int'(cmd_col.bank));
    rule_hit  = '0;

    // bank rules of the row command
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned g = 0; g < NUM_BG; g++) begin
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          int unsigned b;
          b = bank_of(r, g, a);
          if (row_cover[b]) begin
            if (col_cover[b]) begin
              rule_hit[RULE_OVERLAP] = 1'b1;
            end
            if ((row_cmd == CMD_ACT) && bank_open_q[b]) begin
              rule_hit[RULE_ACT_OPEN] = 1'b1;
            end
            if (needs_idle(row_cmd) && (row_cmd != CMD_ACT) && bank_open_q[b]) begin
              rule_hit[RULE_REF_OPEN] = 1'b1;
            end
            if (needs_idle(
                    row_cmd
                ) && ((bank_auto_q[b] && !bank_auto_now[b]) || early(
                    bank_pre_age[b], TLONG_W'(cfg_timing.trp)
                ))) begin
              rule_hit[RULE_TRP] = 1'b1;
            end
            if ((row_cmd == CMD_ACT) && early(bank_act_age_q[b], TLONG_W'(cfg_timing.trc))) begin
              rule_hit[RULE_TRC] = 1'b1;
            end
            if (is_explicit_pre(row_cmd)) begin
              if (early(bank_act_age_q[b], TLONG_W'(cfg_timing.tras))) begin
                rule_hit[RULE_TRAS] = 1'b1;
              end
              if (early(bank_rd_age_q[b], TLONG_W'(cfg_timing.trtp))) begin
                rule_hit[RULE_TRTP] = 1'b1;
              end
              if (early(bank_wr_age_q[b], TLONG_W'(cfg_timing.twr))) begin
                rule_hit[RULE_TWR] = 1'b1;
              end
            end
            if (early(rank_refsb_age_q[r][a], cfg_timing.trfcsb)) begin
              rule_hit[RULE_TRFCSB] = 1'b1;
            end
            if (early(rank_rfmsb_age_q[r][a], cfg_timing.trfmsb)) begin
              rule_hit[RULE_TRFMSB] = 1'b1;
            end
          end
        end
      end
    end

    // activate spacing
    if (row_cmd == CMD_ACT) begin
      if (early(
              group_act_age_q[row_rank*NUM_BG+int'(cmd_row.bg)], TLONG_W'(cfg_timing.trrd_l)
          )) begin
        rule_hit[RULE_TRRD_L] = 1'b1;
      end
      if (early(rank_act_age_q[row_rank][0], TLONG_W'(cfg_timing.trrd_s))) begin
        rule_hit[RULE_TRRD_S] = 1'b1;
      end
      if (early(rank_act_age_q[row_rank][WINDOW-1], TLONG_W'(cfg_timing.tfaw))) begin
        rule_hit[RULE_TFAW] = 1'b1;
      end
    end

    // rank rules of the row command
    if (row_cmd != CMD_NOP) begin
      case (row_cmd)
        CMD_PDX: begin
          if (rank_mode_q[row_rank] != MODE_POWER_DOWN) begin
            rule_hit[RULE_POWER] = 1'b1;
          end
          if (early(rank_pde_age_q[row_rank], TLONG_W'(cfg_timing.tpd))) begin
            rule_hit[RULE_TPD] = 1'b1;
          end
        end
        CMD_SRX: begin
          if (rank_mode_q[row_rank] != MODE_SELF_REFRESH) begin
            rule_hit[RULE_POWER] = 1'b1;
          end
          if (early(rank_sre_age_q[row_rank], TLONG_W'(cfg_timing.tpd))) begin
            rule_hit[RULE_TPD] = 1'b1;
          end
        end
        default: begin
          if (rank_mode_q[row_rank] != MODE_AWAKE) begin
            rule_hit[RULE_POWER] = 1'b1;
          end
        end
      endcase
      if (early(rank_refab_age_q[row_rank], cfg_timing.trfc)) begin
        rule_hit[RULE_TRFC] = 1'b1;
      end
      if (early(rank_rfmab_age_q[row_rank], cfg_timing.trfm)) begin
        rule_hit[RULE_TRFM] = 1'b1;
      end
      if (early(rank_pdx_age_q[row_rank], TLONG_W'(cfg_timing.txp))) begin
        rule_hit[RULE_TXP] = 1'b1;
      end
      if (early(rank_srx_age_q[row_rank], cfg_timing.txs)) begin
        rule_hit[RULE_TXS] = 1'b1;
      end
      if (row_cmd == CMD_MRW) begin
        if (early(rank_mrw_age_q[row_rank], TLONG_W'(cfg_timing.tmrw))) begin
          rule_hit[RULE_TMRW] = 1'b1;
        end
      end else if (early(rank_mrw_age_q[row_rank], TLONG_W'(cfg_timing.tmrd))) begin
        rule_hit[RULE_TMRD] = 1'b1;
      end
      if (row_cmd == CMD_MPC) begin
        if (early(rank_mpc_age_q[row_rank], cfg_timing.tzqcal)) begin
          rule_hit[RULE_TZQCAL] = 1'b1;
        end
      end else if (early(rank_mpc_age_q[row_rank], TLONG_W'(cfg_timing.tzqlat))) begin
        rule_hit[RULE_TZQLAT] = 1'b1;
      end
    end

    // column command
    if (is_column(col_cmd)) begin
      if (!bank_open_q[col_bank]) begin
        rule_hit[RULE_COL_CLOSED] = 1'b1;
      end
      if (rank_mode_q[col_rank] != MODE_AWAKE) begin
        rule_hit[RULE_POWER] = 1'b1;
      end
      if (early(bank_act_age_q[col_bank], TLONG_W'(cfg_timing.trcd))) begin
        rule_hit[RULE_TRCD] = 1'b1;
      end
      if (early(rank_refsb_age_q[col_rank][cmd_col.bank], cfg_timing.trfcsb)) begin
        rule_hit[RULE_TRFCSB] = 1'b1;
      end
      if (early(rank_rfmsb_age_q[col_rank][cmd_col.bank], cfg_timing.trfmsb)) begin
        rule_hit[RULE_TRFMSB] = 1'b1;
      end
      if (early(rank_refab_age_q[col_rank], cfg_timing.trfc)) begin
        rule_hit[RULE_TRFC] = 1'b1;
      end
      if (early(rank_rfmab_age_q[col_rank], cfg_timing.trfm)) begin
        rule_hit[RULE_TRFM] = 1'b1;
      end
      if (early(rank_pdx_age_q[col_rank], TLONG_W'(cfg_timing.txp))) begin
        rule_hit[RULE_TXP] = 1'b1;
      end
      if (early(rank_srx_age_q[col_rank], cfg_timing.txs)) begin
        rule_hit[RULE_TXS] = 1'b1;
      end
      if (early(rank_mrw_age_q[col_rank], TLONG_W'(cfg_timing.tmrd))) begin
        rule_hit[RULE_TMRD] = 1'b1;
      end
      if (early(rank_mpc_age_q[col_rank], TLONG_W'(cfg_timing.tzqlat))) begin
        rule_hit[RULE_TZQLAT] = 1'b1;
      end

      if (is_read(col_cmd)) begin
        if (early(group_rd_age_q[col_group], TLONG_W'(cfg_timing.tccd_l))) begin
          rule_hit[RULE_TCCD_L] = 1'b1;
        end
        if (early(group_wr_age_q[col_group], TLONG_W'(cfg_timing.twtr_l))) begin
          rule_hit[RULE_TWTR_L] = 1'b1;
        end
        if (early(rank_rd_age_q[col_rank], TLONG_W'(cfg_timing.tccd_s))) begin
          rule_hit[RULE_TCCD_S] = 1'b1;
        end
        if (early(rank_wr_age_q[col_rank], TLONG_W'(cfg_timing.twtr_s))) begin
          rule_hit[RULE_TWTR_S] = 1'b1;
        end
      end else begin
        if (early(group_wr_age_q[col_group], TLONG_W'(cfg_timing.tccd_l_wr))) begin
          rule_hit[RULE_TCCD_L_WR] = 1'b1;
        end
        if (early(rank_wr_age_q[col_rank], TLONG_W'(cfg_timing.tccd_s))) begin
          rule_hit[RULE_TCCD_S] = 1'b1;
        end
      end

      // data bus, any rank
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (is_write(col_cmd) && early(rank_rd_age_q[r], TLONG_W'(cfg_timing.trtw))) begin
          rule_hit[RULE_TRTW] = 1'b1;
        end
        if (r != col_rank) begin
          if (is_read(col_cmd) && early(rank_rd_age_q[r], TLONG_W'(cfg_timing.trdrd_rank))) begin
            rule_hit[RULE_TRDRD_RANK] = 1'b1;
          end
          if (is_write(col_cmd) && early(rank_wr_age_q[r], TLONG_W'(cfg_timing.twrwr_rank))) begin
            rule_hit[RULE_TWRWR_RANK] = 1'b1;
          end
          if (is_read(col_cmd) && early(rank_wr_age_q[r], TLONG_W'(cfg_timing.twrrd_rank))) begin
            rule_hit[RULE_TWRRD_RANK] = 1'b1;
          end
        end
      end
    end
  end

  assign chk_violation = |rule_hit;
  assign chk_rule = 64'(rule_hit);

  // history update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '0;
      bank_auto_q <= '0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_act_age_q[b] <= AGE_MAX;
        bank_pre_age_q[b] <= AGE_MAX;
        bank_rd_age_q[b]  <= AGE_MAX;
        bank_wr_age_q[b]  <= AGE_MAX;
      end
      for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
        group_act_age_q[i] <= AGE_MAX;
        group_rd_age_q[i]  <= AGE_MAX;
        group_wr_age_q[i]  <= AGE_MAX;
      end
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        rank_mode_q[r] <= MODE_AWAKE;
        rank_rd_age_q[r] <= AGE_MAX;
        rank_wr_age_q[r] <= AGE_MAX;
        rank_refab_age_q[r] <= AGE_MAX;
        rank_rfmab_age_q[r] <= AGE_MAX;
        rank_pde_age_q[r] <= AGE_MAX;
        rank_sre_age_q[r] <= AGE_MAX;
        rank_pdx_age_q[r] <= AGE_MAX;
        rank_srx_age_q[r] <= AGE_MAX;
        rank_mrw_age_q[r] <= AGE_MAX;
        rank_mpc_age_q[r] <= AGE_MAX;
        for (int unsigned k = 0; k < WINDOW; k++) begin
          rank_act_age_q[r][k] <= AGE_MAX;
        end
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          rank_refsb_age_q[r][a] <= AGE_MAX;
          rank_rfmsb_age_q[r][a] <= AGE_MAX;
        end
      end
    end else begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        logic row_here;
        logic col_here;
        row_here = (cmd_row.cmd != CMD_NOP) && (cmd_row.rank == RANK_W'(r));
        col_here = is_column(cmd_col.cmd) && (cmd_col.rank == RANK_W'(r));

        for (int unsigned g = 0; g < NUM_BG; g++) begin
          int unsigned i;
          i = r * NUM_BG + g;
          group_act_age_q[i] <= (row_here && (cmd_row.cmd == CMD_ACT) && (cmd_row.bg == BG_W'(g))) ?
              age_t'(1) : older(
              group_act_age_q[i]
          );
          group_rd_age_q[i] <= (col_here && is_read(
              cmd_col.cmd
          ) && (cmd_col.bg == BG_W'(g))) ? age_t'(1) : older(
              group_rd_age_q[i]
          );
          group_wr_age_q[i] <= (col_here && is_write(
              cmd_col.cmd
          ) && (cmd_col.bg == BG_W'(g))) ? age_t'(1) : older(
              group_wr_age_q[i]
          );

          for (int unsigned a = 0; a < NUM_BA; a++) begin
            int unsigned b;
            logic row_covers;
            logic col_covers;
            b = bank_of(r, g, a);
            row_covers = row_cover[b];
            col_covers = col_cover[b];

            if (row_covers && (cmd_row.cmd == CMD_ACT)) begin
              bank_open_q[b] <= 1'b1;
            end else if (row_covers && is_explicit_pre(cmd_row.cmd)) begin
              bank_open_q[b] <= 1'b0;
            end else if (col_covers && ((cmd_col.cmd == CMD_RDA) || (cmd_col.cmd == CMD_WRA))) begin
              bank_open_q[b] <= 1'b0;
            end

            if (col_covers && ((cmd_col.cmd == CMD_RDA) || (cmd_col.cmd == CMD_WRA))) begin
              bank_auto_q[b] <= 1'b1;
            end else if (bank_auto_now[b]) begin
              bank_auto_q[b] <= 1'b0;
            end

            bank_act_age_q[b] <= (row_covers && (cmd_row.cmd == CMD_ACT)) ? age_t'(1) : older(
                bank_act_age_q[b]
            );
            bank_pre_age_q[b] <= ((row_covers && is_explicit_pre(
                cmd_row.cmd
            )) || bank_auto_now[b]) ? age_t'(1) : older(
                bank_pre_age_q[b]
            );
            bank_rd_age_q[b] <= (col_covers && is_read(
                cmd_col.cmd
            )) ? age_t'(1) : older(
                bank_rd_age_q[b]
            );
            bank_wr_age_q[b] <= (col_covers && is_write(
                cmd_col.cmd
            )) ? age_t'(1) : older(
                bank_wr_age_q[b]
            );
          end
        end

        if (row_here && (cmd_row.cmd == CMD_ACT)) begin
          rank_act_age_q[r][0] <= age_t'(1);
          for (int unsigned k = 1; k < WINDOW; k++) begin
            rank_act_age_q[r][k] <= older(rank_act_age_q[r][k-1]);
          end
        end else begin
          for (int unsigned k = 0; k < WINDOW; k++) begin
            rank_act_age_q[r][k] <= older(rank_act_age_q[r][k]);
          end
        end

        rank_rd_age_q[r] <= (col_here && is_read(
            cmd_col.cmd
        )) ? age_t'(1) : older(
            rank_rd_age_q[r]
        );
        rank_wr_age_q[r] <= (col_here && is_write(
            cmd_col.cmd
        )) ? age_t'(1) : older(
            rank_wr_age_q[r]
        );
        rank_refab_age_q[r] <= (row_here && (cmd_row.cmd == CMD_REFAB)) ? age_t'(1) : older(
            rank_refab_age_q[r]
        );
        rank_rfmab_age_q[r] <= (row_here && (cmd_row.cmd == CMD_RFMAB)) ? age_t'(1) : older(
            rank_rfmab_age_q[r]
        );
        rank_pde_age_q[r] <= (row_here && (cmd_row.cmd == CMD_PDE)) ? age_t'(1) : older(
            rank_pde_age_q[r]
        );
        rank_sre_age_q[r] <= (row_here && (cmd_row.cmd == CMD_SRE)) ? age_t'(1) : older(
            rank_sre_age_q[r]
        );
        rank_pdx_age_q[r] <= (row_here && (cmd_row.cmd == CMD_PDX)) ? age_t'(1) : older(
            rank_pdx_age_q[r]
        );
        rank_srx_age_q[r] <= (row_here && (cmd_row.cmd == CMD_SRX)) ? age_t'(1) : older(
            rank_srx_age_q[r]
        );
        rank_mrw_age_q[r] <= (row_here && (cmd_row.cmd == CMD_MRW)) ? age_t'(1) : older(
            rank_mrw_age_q[r]
        );
        rank_mpc_age_q[r] <= (row_here && (cmd_row.cmd == CMD_MPC)) ? age_t'(1) : older(
            rank_mpc_age_q[r]
        );
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          logic index_here;
          index_here = row_here && (cmd_row.bank == BA_W'(a));
          rank_refsb_age_q[r][a] <= (index_here && (cmd_row.cmd == CMD_REFSB)) ? age_t'(1) : older(
              rank_refsb_age_q[r][a]
          );
          rank_rfmsb_age_q[r][a] <= (index_here && (cmd_row.cmd == CMD_RFMSB)) ? age_t'(1) : older(
              rank_rfmsb_age_q[r][a]
          );
        end

        if (row_here) begin
          case (cmd_row.cmd)
            CMD_PDE: rank_mode_q[r] <= MODE_POWER_DOWN;
            CMD_SRE: rank_mode_q[r] <= MODE_SELF_REFRESH;
            CMD_PDX, CMD_SRX: rank_mode_q[r] <= MODE_AWAKE;
            default: rank_mode_q[r] <= rank_mode_q[r];
          endcase
        end
      end
    end
  end

  // one assertion per rule
  overlap_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_OVERLAP]);
  act_to_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_ACT_OPEN]);
  column_to_open :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_COL_CLOSED]);
  refresh_to_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_REF_OPEN]);
  power_state_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_POWER]);
  trcd_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRCD]);
  tras_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRAS]);
  trtp_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRTP]);
  twr_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TWR]);
  trc_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRC]);
  trp_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRP]);
  trrd_l_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRRD_L]);
  trrd_s_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRRD_S]);
  tfaw_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TFAW]);
  tccd_l_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TCCD_L]);
  tccd_l_wr_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TCCD_L_WR]);
  twtr_l_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TWTR_L]);
  tccd_s_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TCCD_S]);
  twtr_s_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TWTR_S]);
  trtw_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRTW]);
  trdrd_rank_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRDRD_RANK]);
  twrwr_rank_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TWRWR_RANK]);
  twrrd_rank_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TWRRD_RANK]);
  trfc_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRFC]);
  trfcsb_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRFCSB]);
  trfm_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRFM]);
  trfmsb_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TRFMSB]);
  txp_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TXP]);
  txs_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TXS]);
  tpd_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TPD]);
  tmrd_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TMRD]);
  tmrw_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TMRW]);
  tzqcal_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TZQCAL]);
  tzqlat_met :
  assert property (@(posedge clk) disable iff (!rst_n) !rule_hit[RULE_TZQLAT]);

endmodule
