module mdn_sched_tb_dram
  import mdn_pkg::*;
#(
    parameter bit CHECK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input mdn_timing_cfg_t cfg_timing,
    input mdn_slot_t       sched_tim_row,
    input mdn_slot_t       sched_tim_col,

    output logic [NUM_BANKS-1:0]             tim_sched_act_ok,
    output logic [NUM_BANKS-1:0]             tim_sched_pre_ok,
    output logic [NUM_BANKS-1:0]             tim_sched_rd_ok,
    output logic [NUM_BANKS-1:0]             tim_sched_wr_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_preab_ok,
    output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_refab_ok,
    output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_rfmab_ok,
    output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_mrw_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_mpc_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_pde_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_pdx_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_sre_ok,
    output logic [NUM_RANKS-1:0]             tim_sched_srx_ok,

    output longint dram_open_banks,
    output longint dram_cmd_count
);

  localparam longint NEVER = -64'sd1000000;

  longint now;
  bit     bank_open   [NUM_BANKS];
  int     bank_row    [NUM_BANKS];
  longint last_act    [NUM_BANKS];
  longint last_pre    [NUM_BANKS];
  longint last_rd     [NUM_BANKS];
  longint last_wr     [NUM_BANKS];
  longint bg_act      [NUM_RANKS] [NUM_BG];
  longint bg_rd       [NUM_RANKS] [NUM_BG];
  longint bg_wr       [NUM_RANKS] [NUM_BG];
  longint rank_ref    [NUM_RANKS];
  longint rank_faw    [NUM_RANKS] [     4];
  longint last_rd_any;
  longint last_wr_any;

  function automatic int idx_of(int rank, int bg, int bank);
    return rank * BANKS_PER_RANK + bg * NUM_BA + bank;
  endfunction

  function automatic longint t(logic [TLONG_W-1:0] value);
    return longint'(value);
  endfunction

  // the rule broken by a command at time at, or "" when it is legal
  function automatic string rule(mdn_cmd_e cmd, int rank, int bg, int bank, int row, longint at);
    int b;
    b = idx_of(rank, bg, bank);
    unique case (cmd)
      CMD_ACT: begin
        if (bank_open[b]) return "ACT to an open bank";
        if (at - last_pre[b] < t(cfg_timing.trp)) return "tRP";
        if (at - last_act[b] < t(cfg_timing.trc)) return "tRC";
        if (at - rank_ref[rank] < t(cfg_timing.trfc)) return "tRFC";
        for (int g = 0; g < NUM_BG; g++) begin
          if (g == bg && at - bg_act[rank][g] < t(cfg_timing.trrd_l)) return "tRRD_L";
          if (g != bg && at - bg_act[rank][g] < t(cfg_timing.trrd_s)) return "tRRD_S";
        end
        if (at - rank_faw[rank][3] < t(cfg_timing.tfaw)) return "tFAW";
      end
      CMD_PREPB: begin
        if (!bank_open[b]) return "PRE to a closed bank";
        if (at - last_act[b] < t(cfg_timing.tras)) return "tRAS";
        if (at - last_rd[b] < t(cfg_timing.trtp)) return "tRTP";
        if (at - last_wr[b] < t(cfg_timing.twr)) return "tWR";
      end
      CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: begin
        bit wr;
        wr = cmd inside {CMD_WR, CMD_WRA};
        if (!bank_open[b]) return "column command to a closed bank";
        if (bank_row[b] != row) return "column command to a row that is not open";
        if (at - last_act[b] < t(cfg_timing.trcd)) return "tRCD";
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int g = 0; g < NUM_BG; g++) begin
            if (!wr) begin
              if (r == rank && g == bg && at - bg_rd[r][g] < t(cfg_timing.tccd_l)) return "tCCD_L";
              if (r == rank && g != bg && at - bg_rd[r][g] < t(cfg_timing.tccd_s)) return "tCCD_S";
              if (r != rank && at - bg_rd[r][g] < t(cfg_timing.trdrd_rank)) return "RD-RD rank";
              if (r == rank && g == bg && at - bg_wr[r][g] < t(cfg_timing.twtr_l)) return "tWTR_L";
              if (r == rank && g != bg && at - bg_wr[r][g] < t(cfg_timing.twtr_s)) return "tWTR_S";
              if (r != rank && at - bg_wr[r][g] < t(cfg_timing.twrrd_rank)) return "WR-RD rank";
            end else begin
              if (r == rank && g == bg && at - bg_wr[r][g] < t(cfg_timing.tccd_l_wr))
                return "tCCD_L_WR";
              if (r == rank && g != bg && at - bg_wr[r][g] < t(cfg_timing.tccd_s))
                return "tCCD_S WR";
              if (r != rank && at - bg_wr[r][g] < t(cfg_timing.twrwr_rank)) return "WR-WR rank";
            end
          end
        end
        if (wr && at - last_rd_any < t(cfg_timing.trtw)) return "tRTW";
      end
      CMD_PREAB: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          int bb;
          bb = rank * BANKS_PER_RANK + i;
          if (bank_open[bb] && at - last_act[bb] < t(cfg_timing.tras)) return "tRAS (PREab)";
          if (at - last_rd[bb] < t(cfg_timing.trtp)) return "tRTP (PREab)";
          if (at - last_wr[bb] < t(cfg_timing.twr)) return "tWR (PREab)";
        end
      end
      CMD_REFAB: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          int bb;
          bb = rank * BANKS_PER_RANK + i;
          if (bank_open[bb]) return "REFab with an open bank";
          if (at - last_pre[bb] < t(cfg_timing.trp)) return "tRP (REFab)";
        end
        if (at - rank_ref[rank] < t(cfg_timing.trfc)) return "tRFC (REFab)";
      end
      default: ;
    endcase
    return "";
  endfunction

  task automatic apply(mdn_slot_t slot);
    int b;
    int rank;
    int bg;
    rank = int'(slot.rank);
    bg = int'(slot.bg);
    b = idx_of(rank, bg, int'(slot.bank));
    unique case (slot.cmd)
      CMD_ACT: begin
        bank_open[b] = 1;
        bank_row[b] = int'(slot.row);
        last_act[b] = now;
        bg_act[rank][bg] = now;
        rank_faw[rank][3] = rank_faw[rank][2];
        rank_faw[rank][2] = rank_faw[rank][1];
        rank_faw[rank][1] = rank_faw[rank][0];
        rank_faw[rank][0] = now;
      end
      CMD_PREPB: begin
        bank_open[b] = 0;
        last_pre[b]  = now;
      end
      CMD_PREAB: begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          if (bank_open[rank*BANKS_PER_RANK+i]) last_pre[rank*BANKS_PER_RANK+i] = now;
          bank_open[rank*BANKS_PER_RANK+i] = 0;
        end
      end
      CMD_REFAB: rank_ref[rank] = now;
      CMD_RD, CMD_RDA: begin
        last_rd[b] = now;
        bg_rd[rank][bg] = now;
        last_rd_any = now;
        if (slot.cmd == CMD_RDA) begin
          bank_open[b] = 0;
          last_pre[b]  = now + t(cfg_timing.trtp);
          if (last_pre[b] < last_act[b] + t(cfg_timing.tras))
            last_pre[b] = last_act[b] + t(cfg_timing.tras);
        end
      end
      CMD_WR, CMD_WRA: begin
        last_wr[b] = now;
        bg_wr[rank][bg] = now;
        last_wr_any = now;
        if (slot.cmd == CMD_WRA) begin
          bank_open[b] = 0;
          last_pre[b]  = now + t(cfg_timing.twr);
          if (last_pre[b] < last_act[b] + t(cfg_timing.tras))
            last_pre[b] = last_act[b] + t(cfg_timing.tras);
        end
      end
      default:   ;
    endcase
  endtask

  task automatic clear_state();
    now = 0;
    last_rd_any = NEVER;
    last_wr_any = NEVER;
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = 0;
      bank_row[b]  = 0;
      last_act[b]  = NEVER;
      last_pre[b]  = NEVER;
      last_rd[b]   = NEVER;
      last_wr[b]   = NEVER;
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_ref[r] = NEVER;
      for (int i = 0; i < 4; i++) rank_faw[r][i] = NEVER;
      for (int g = 0; g < NUM_BG; g++) begin
        bg_act[r][g] = NEVER;
        bg_rd[r][g]  = NEVER;
        bg_wr[r][g]  = NEVER;
      end
    end
  endtask

  initial clear_state();

  // a controller reset also resets the devices in these tests, so the model starts over
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      dram_cmd_count <= 0;
      tim_sched_act_ok <= '0;
      tim_sched_pre_ok <= '0;
      tim_sched_rd_ok <= '0;
      tim_sched_wr_ok <= '0;
      tim_sched_preab_ok <= '0;
      tim_sched_presb_ok <= '0;
      tim_sched_refab_ok <= '0;
      tim_sched_refsb_ok <= '0;
      tim_sched_rfmab_ok <= '0;
      tim_sched_rfmsb_ok <= '0;
      tim_sched_mrw_ok <= '0;
      tim_sched_mpc_ok <= '0;
      tim_sched_pde_ok <= '0;
      tim_sched_pdx_ok <= '0;
      tim_sched_sre_ok <= '0;
      tim_sched_srx_ok <= '0;
    end else begin
      string  why;
      longint open_count;
      if (sched_tim_row.cmd != CMD_NOP) begin
        why = rule(
          sched_tim_row.cmd,
          int'(sched_tim_row.rank),
          int'(sched_tim_row.bg),
          int'(sched_tim_row.bank),
          int'(sched_tim_row.row),
          now
        );
        if (CHECK && why != "")
          $fatal(
              1,
              "constraint: %s by %s r%0d bg%0d b%0d row %0d at cycle %0d",
              why,
              sched_tim_row.cmd.name(),
              sched_tim_row.rank,
              sched_tim_row.bg,
              sched_tim_row.bank,
              sched_tim_row.row,
              now
          );
        apply(sched_tim_row);
        dram_cmd_count <= dram_cmd_count + 1;
      end
      // the column command is in slot 2, after the row command of the same cycle
      if (sched_tim_col.cmd != CMD_NOP) begin
        why = rule(
          sched_tim_col.cmd,
          int'(sched_tim_col.rank),
          int'(sched_tim_col.bg),
          int'(sched_tim_col.bank),
          int'(sched_tim_col.row),
          now
        );
        if (CHECK && why != "")
          $fatal(
              1,
              "constraint: %s by %s r%0d bg%0d b%0d row %0d at cycle %0d",
              why,
              sched_tim_col.cmd.name(),
              sched_tim_col.rank,
              sched_tim_col.bg,
              sched_tim_col.bank,
              sched_tim_col.row,
              now
          );
        if (sched_tim_col.col[3:0] != 4'd0) $fatal(1, "device column low bits not zero");
        apply(sched_tim_col);
      end
      now = now + 1;
      open_count = 0;
      // ready bits in cycle now steer the grant that issues in cycle now + 1

      for (int r = 0; r < NUM_RANKS; r++) begin
        tim_sched_preab_ok[r] <= rule(CMD_PREAB, r, 0, 0, 0, now + 1) == "";
        tim_sched_refab_ok[r] <= rule(CMD_REFAB, r, 0, 0, 0, now + 1) == "";
        tim_sched_presb_ok[r] <= '0;
        tim_sched_refsb_ok[r] <= '0;
        tim_sched_rfmab_ok[r] <= 1'b0;
        tim_sched_rfmsb_ok[r] <= '0;
        tim_sched_mrw_ok[r]   <= 1'b1;
        tim_sched_mpc_ok[r]   <= 1'b1;
        tim_sched_pde_ok[r]   <= 1'b1;
        tim_sched_pdx_ok[r]   <= 1'b1;
        tim_sched_sre_ok[r]   <= 1'b0;
        tim_sched_srx_ok[r]   <= 1'b0;
        for (int g = 0; g < NUM_BG; g++) begin
          for (int k = 0; k < NUM_BA; k++) begin
            int b;
            b = idx_of(r, g, k);
            open_count += bank_open[b] ? 1 : 0;
            tim_sched_act_ok[b] <= rule(CMD_ACT, r, g, k, 0, now + 1) == "";
            tim_sched_pre_ok[b] <= rule(CMD_PREPB, r, g, k, 0, now + 1) == "";
            tim_sched_rd_ok[b]  <= rule(CMD_RD, r, g, k, bank_row[b], now + 1) == "";
            tim_sched_wr_ok[b]  <= rule(CMD_WR, r, g, k, bank_row[b], now + 1) == "";
          end
        end
      end
      dram_open_banks <= open_count;
    end
  end

endmodule
