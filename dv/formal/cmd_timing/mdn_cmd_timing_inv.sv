module mdn_cmd_timing_inv
  import mdn_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;

  // each counter stays above what the reference history demands

  function automatic logic bound(int unsigned count, int unsigned age, int unsigned limit);
    return count + age + 1 >= limit;
  endfunction

  function automatic int unsigned gap(int unsigned limit, int unsigned age);
    return (limit > age) ? limit - age : 0;
  endfunction

  mdn_timing_cfg_t cfg;
  assign cfg = mdn_cmd_timing_fv.cfg_q;

  logic bank_ok;
  logic bank_state_ok;
  logic bank_rp_ok;
  logic bank_auto_ok;
  logic group_ok;
  logic rank_ok;

  always_comb begin
    bank_ok = 1'b1;
    bank_state_ok = 1'b1;
    bank_rp_ok = 1'b1;
    bank_auto_ok = 1'b1;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int unsigned act_age;
      int unsigned pre_age;
      int unsigned rd_age;
      int unsigned wr_age;
      int unsigned wait_max;
      act_age  = int'(mdn_cmd_timing_fv.reference.bank_act_age_q[b]);
      pre_age  = int'(mdn_cmd_timing_fv.reference.bank_pre_age_q[b]);
      rd_age   = int'(mdn_cmd_timing_fv.reference.bank_rd_age_q[b]);
      wr_age   = int'(mdn_cmd_timing_fv.reference.bank_wr_age_q[b]);
      wait_max = gap(int'(cfg.tras), act_age);
      if (gap(int'(cfg.trtp), rd_age) > wait_max) wait_max = gap(int'(cfg.trtp), rd_age);
      if (gap(int'(cfg.twr), wr_age) > wait_max) wait_max = gap(int'(cfg.twr), wr_age);

      bank_state_ok = bank_state_ok &&
          (mdn_cmd_timing_fv.timing.bank_open_q[b] == mdn_cmd_timing_fv.reference.bank_open_q[b]);
      bank_ok = bank_ok &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_rcd_q[b]), act_age, int'(cfg.trcd)) &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_rc_q[b]), act_age, int'(cfg.trc)) &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_pre_q[b]), act_age, int'(cfg.tras)) &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_pre_q[b]), rd_age, int'(cfg.trtp)) &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_pre_q[b]), wr_age, int'(cfg.twr));
      bank_rp_ok = bank_rp_ok &&
          bound(int'(mdn_cmd_timing_fv.timing.bank_rp_q[b]), pre_age, int'(cfg.trp));
      bank_auto_ok = bank_auto_ok &&
          (!mdn_cmd_timing_fv.reference.bank_auto_q[b] ||
           (!mdn_cmd_timing_fv.reference.bank_open_q[b] &&
            (int'(mdn_cmd_timing_fv.timing.bank_rp_q[b]) + 1 >= int'(cfg.trp) + wait_max)));
    end

    // an open bank has finished its same-bank refresh
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      for (int unsigned g = 0; g < NUM_BG; g++) begin
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          bank_state_ok = bank_state_ok &&
              (!mdn_cmd_timing_fv.reference.bank_open_q[r * BANKS_PER_RANK + g * NUM_BA + a] ||
               ((int'(mdn_cmd_timing_fv.reference.rank_refsb_age_q[r][a]) >= int'(cfg.trfcsb)) &&
                (int'(mdn_cmd_timing_fv.reference.rank_rfmsb_age_q[r][a]) >= int'(cfg.trfmsb))));
        end
      end
    end

    // a rank in power-down or self-refresh has served every wait of the rank
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      logic served;
      served = (int'(mdn_cmd_timing_fv.reference.rank_refab_age_q[r]) >= int'(cfg.trfc)) &&
          (int'(mdn_cmd_timing_fv.reference.rank_rfmab_age_q[r]) >= int'(cfg.trfm)) &&
          (int'(mdn_cmd_timing_fv.reference.rank_pdx_age_q[r]) >= int'(cfg.txp)) &&
          (int'(mdn_cmd_timing_fv.reference.rank_srx_age_q[r]) >= int'(cfg.txs)) &&
          (int'(mdn_cmd_timing_fv.reference.rank_mrw_age_q[r]) >= int'(cfg.tmrd)) &&
          (int'(mdn_cmd_timing_fv.reference.rank_mpc_age_q[r]) >= int'(cfg.tzqlat));
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        served = served &&
            (int'(mdn_cmd_timing_fv.reference.rank_refsb_age_q[r][a]) >= int'(cfg.trfcsb)) &&
            (int'(mdn_cmd_timing_fv.reference.rank_rfmsb_age_q[r][a]) >= int'(cfg.trfmsb));
      end
      bank_state_ok = bank_state_ok && ((2'(mdn_cmd_timing_fv.reference.rank_mode_q[r]) == 2'd0) || served);
    end

    group_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
      group_ok = group_ok && bound(
        int'(mdn_cmd_timing_fv.timing.group_rrd_q[i]),
        int'(mdn_cmd_timing_fv.reference.group_act_age_q[i]),
        int'(cfg.trrd_l)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.group_rd_q[i]),
        int'(mdn_cmd_timing_fv.reference.group_rd_age_q[i]),
        int'(cfg.tccd_l)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.group_rd_q[i]),
        int'(mdn_cmd_timing_fv.reference.group_wr_age_q[i]),
        int'(cfg.twtr_l)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.group_wr_q[i]),
        int'(mdn_cmd_timing_fv.reference.group_wr_age_q[i]),
        int'(cfg.tccd_l_wr)
      );
    end

    rank_ok = 1'b1;
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_ok = rank_ok &&
          (2'(mdn_cmd_timing_fv.timing.rank_pwr_q[r]) == 2'(mdn_cmd_timing_fv.reference.rank_mode_q[r])) &&
          bound(
        int'(mdn_cmd_timing_fv.timing.rank_rrd_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_act_age_q[r][0]),
        int'(cfg.trrd_s)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_any_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_refab_age_q[r]),
        int'(cfg.trfc)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_any_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_rfmab_age_q[r]),
        int'(cfg.trfm)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_any_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_srx_age_q[r]),
        int'(cfg.txs)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_any_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_pdx_age_q[r]),
        int'(cfg.txp)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_mrw_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_mrw_age_q[r]),
        int'(cfg.tmrw)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_mrd_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_mrw_age_q[r]),
        int'(cfg.tmrd)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_zqcal_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_mpc_age_q[r]),
        int'(cfg.tzqcal)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_zqlat_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_mpc_age_q[r]),
        int'(cfg.tzqlat)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_pd_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_pde_age_q[r]),
        int'(cfg.tpd)
      ) && bound(
        int'(mdn_cmd_timing_fv.timing.rank_pd_q[r]),
        int'(mdn_cmd_timing_fv.reference.rank_sre_age_q[r]),
        int'(cfg.tpd)
      );

      for (int unsigned k = 0; k < 4; k++) begin
        // the slot at the pointer holds the oldest of the last four activates
        rank_ok = rank_ok && bound(
          int'(mdn_cmd_timing_fv.timing.rank_faw_q[r][2'(mdn_cmd_timing_fv.timing.rank_faw_ptr_q[r]+2'(k))]),
          int'(mdn_cmd_timing_fv.reference.rank_act_age_q[r][3-k]),
          int'(cfg.tfaw)
        );
      end

      for (int unsigned a = 0; a < NUM_BA; a++) begin
        rank_ok = rank_ok && bound(
          int'(mdn_cmd_timing_fv.timing.rank_sb_q[r][a]),
          int'(mdn_cmd_timing_fv.reference.rank_refsb_age_q[r][a]),
          int'(cfg.trfcsb)
        ) && bound(
          int'(mdn_cmd_timing_fv.timing.rank_sb_q[r][a]),
          int'(mdn_cmd_timing_fv.reference.rank_rfmsb_age_q[r][a]),
          int'(cfg.trfmsb)
        );
      end

      for (int unsigned o = 0; o < NUM_RANKS; o++) begin
        int unsigned rd_age;
        int unsigned wr_age;
        rd_age = int'(mdn_cmd_timing_fv.reference.rank_rd_age_q[o]);
        wr_age = int'(mdn_cmd_timing_fv.reference.rank_wr_age_q[o]);
        rank_ok = rank_ok && bound(
          int'(mdn_cmd_timing_fv.timing.rank_wr_q[r]), rd_age, int'(cfg.trtw)
        ) && bound(
          int'(mdn_cmd_timing_fv.timing.rank_rd_q[r]),
          rd_age,
          (o == r) ? int'(cfg.tccd_s) : int'(cfg.trdrd_rank)
        ) && bound(
          int'(mdn_cmd_timing_fv.timing.rank_rd_q[r]),
          wr_age,
          (o == r) ? int'(cfg.twtr_s) : int'(cfg.twrrd_rank)
        ) && bound(
          int'(mdn_cmd_timing_fv.timing.rank_wr_q[r]),
          wr_age,
          (o == r) ? int'(cfg.tccd_s) : int'(cfg.twrwr_rank)
        );
      end
    end
  end

  bank_counters :
  assert property (@(posedge clk) disable iff (!rst_n) bank_ok);
  bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) bank_state_ok);
  bank_precharge :
  assert property (@(posedge clk) disable iff (!rst_n) bank_rp_ok);
  bank_auto :
  assert property (@(posedge clk) disable iff (!rst_n) bank_auto_ok);
  group_counters :
  assert property (@(posedge clk) disable iff (!rst_n) group_ok);
  rank_counters :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ok);

endmodule
