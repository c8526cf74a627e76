module mdn_timing
  import mdn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // the refresh interval, latencies, rows, columns and payloads belong to other units
    // verilator lint_off UNUSEDSIGNAL
    input mdn_timing_cfg_t cfg_timing,

    // registered grant of the scheduler, NOP when none
    input mdn_slot_t sched_tim_row,
    input mdn_slot_t sched_tim_col,
    // verilator lint_on UNUSEDSIGNAL

    // registered ready bits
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
    output logic [NUM_RANKS-1:0]             tim_sched_srx_ok
);

  localparam int unsigned NUM_GROUPS = NUM_RANKS * NUM_BG;
  localparam int unsigned FAW_DEPTH = 4;
  localparam int unsigned FAW_PTR_W = $clog2(FAW_DEPTH);
  localparam int unsigned RP_W = TIME_W + 1;
  localparam int unsigned BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int unsigned GROUP_SEL_W = $clog2(NUM_GROUPS);

  typedef logic [TIME_W-1:0] short_t;
  typedef logic [TLONG_W-1:0] long_t;
  typedef logic [RP_W-1:0] rp_t;

  typedef enum logic [1:0] {
    PWR_AWAKE = 2'd0,
    PWR_DOWN  = 2'd1,
    PWR_SELF  = 2'd2
  } pwr_state_e;

  // A counter value c written in cycle X lets the blocked command be picked in
  // cycle X+1+c. The grant of a pick in cycle t is seen here in t+1, so a
  // constraint of d cycles loads d-2. Distances of one are covered by the
  // scheduler's one-cycle mask, so values 0 and 1 load zero.
  function automatic short_t short_load(short_t value);
    return (value > short_t'(2)) ? value - short_t'(2) : '0;
  endfunction

  function automatic long_t long_load(long_t value);
    return (value > long_t'(2)) ? value - long_t'(2) : '0;
  endfunction

  function automatic short_t short_next(short_t count, logic load, short_t value);
    short_t down;
    down = (count != '0) ? count - short_t'(1) : '0;
    return (load && (value > down)) ? value : down;
  endfunction

  function automatic long_t long_next(long_t count, logic load, long_t value);
    long_t down;
    down = (count != '0) ? count - long_t'(1) : '0;
    return (load && (value > down)) ? value : down;
  endfunction

  // A counter is zero in the next cycle when it is at most one now and takes
  // no load. The ready bits use this form to keep the adders and compares of
  // the counter update off their path.
  function automatic logic short_clear(short_t count, logic load, short_t value);
    return (count <= short_t'(1)) && !(load && (value != '0));
  endfunction

  function automatic logic long_clear(long_t count, logic load, long_t value);
    return (count <= long_t'(1)) && !(load && (value != '0));
  endfunction

  // programmed loads
  short_t load_trcd;
  short_t load_trp;
  short_t load_tras;
  short_t load_trc;
  short_t load_trtp;
  short_t load_twr;
  short_t load_tccd_l;
  short_t load_tccd_l_wr;
  short_t load_tccd_s;
  short_t load_trrd_l;
  short_t load_trrd_s;
  short_t load_twtr_l;
  short_t load_twtr_s;
  short_t load_tfaw;
  short_t load_trtw;
  short_t load_trdrd_rank;
  short_t load_twrwr_rank;
  short_t load_twrrd_rank;
  short_t load_tpd;
  short_t load_tmrd;
  short_t load_tmrw;
  short_t load_tzqlat;
  long_t  load_trfc;
  long_t  load_trfcsb;
  long_t  load_trfm;
  long_t  load_trfmsb;
  long_t  load_txp;
  long_t  load_txs;
  long_t  load_tzqcal;

  assign load_trcd = short_load(cfg_timing.trcd);
  assign load_trp = short_load(cfg_timing.trp);
  assign load_tras = short_load(cfg_timing.tras);
  assign load_trc = short_load(cfg_timing.trc);
  assign load_trtp = short_load(cfg_timing.trtp);
  assign load_twr = short_load(cfg_timing.twr);
  assign load_tccd_l = short_load(cfg_timing.tccd_l);
  assign load_tccd_l_wr = short_load(cfg_timing.tccd_l_wr);
  assign load_tccd_s = short_load(cfg_timing.tccd_s);
  assign load_trrd_l = short_load(cfg_timing.trrd_l);
  assign load_trrd_s = short_load(cfg_timing.trrd_s);
  assign load_twtr_l = short_load(cfg_timing.twtr_l);
  assign load_twtr_s = short_load(cfg_timing.twtr_s);
  assign load_tfaw = short_load(cfg_timing.tfaw);
  assign load_trtw = short_load(cfg_timing.trtw);
  assign load_trdrd_rank = short_load(cfg_timing.trdrd_rank);
  assign load_twrwr_rank = short_load(cfg_timing.twrwr_rank);
  assign load_twrrd_rank = short_load(cfg_timing.twrrd_rank);
  assign load_tpd = short_load(cfg_timing.tpd);
  assign load_tmrd = short_load(cfg_timing.tmrd);
  assign load_tmrw = short_load(cfg_timing.tmrw);
  assign load_tzqlat = short_load(cfg_timing.tzqlat);
  assign load_trfc = long_load(cfg_timing.trfc);
  assign load_trfcsb = long_load(cfg_timing.trfcsb);
  assign load_trfm = long_load(cfg_timing.trfm);
  assign load_trfmsb = long_load(cfg_timing.trfmsb);
  assign load_txp = long_load(long_t'(cfg_timing.txp));
  assign load_txs = long_load(cfg_timing.txs);
  assign load_tzqcal = long_load(cfg_timing.tzqcal);

  // precharge waits of an auto-precharge plus tRP
  rp_t load_trtp_rp;
  rp_t load_twr_rp;

  assign load_trtp_rp = rp_t'(load_trtp) + rp_t'(cfg_timing.trp);
  assign load_twr_rp  = rp_t'(load_twr) + rp_t'(cfg_timing.trp);

  // grant decode
  logic row_act;
  logic row_prepb;
  logic row_preab;
  logic row_presb;
  logic row_refab;
  logic row_refsb;
  logic row_rfmab;
  logic row_rfmsb;
  logic row_mrw;
  logic row_mpc;
  logic row_pde;
  logic row_pdx;
  logic row_sre;
  logic row_srx;
  logic col_rd;
  logic col_wr;
  logic col_auto;

  assign row_act = sched_tim_row.cmd == CMD_ACT;
  assign row_prepb = sched_tim_row.cmd == CMD_PREPB;
  assign row_preab = sched_tim_row.cmd == CMD_PREAB;
  assign row_presb = sched_tim_row.cmd == CMD_PRESB;
  assign row_refab = sched_tim_row.cmd == CMD_REFAB;
  assign row_refsb = sched_tim_row.cmd == CMD_REFSB;
  assign row_rfmab = sched_tim_row.cmd == CMD_RFMAB;
  assign row_rfmsb = sched_tim_row.cmd == CMD_RFMSB;
  assign row_mrw = sched_tim_row.cmd == CMD_MRW;
  assign row_mpc = sched_tim_row.cmd == CMD_MPC;
  assign row_pde = sched_tim_row.cmd == CMD_PDE;
  assign row_pdx = sched_tim_row.cmd == CMD_PDX;
  assign row_sre = sched_tim_row.cmd == CMD_SRE;
  assign row_srx = sched_tim_row.cmd == CMD_SRX;
  assign col_rd = (sched_tim_col.cmd == CMD_RD) || (sched_tim_col.cmd == CMD_RDA);
  assign col_wr = (sched_tim_col.cmd == CMD_WR) || (sched_tim_col.cmd == CMD_WRA);
  assign col_auto = (sched_tim_col.cmd == CMD_RDA) || (sched_tim_col.cmd == CMD_WRA);

  // per bank state
  logic [NUM_BANKS-1:0] bank_open_q;
  logic [NUM_BANKS-1:0] bank_open_d;
  logic [NUM_BANKS-1:0] bank_act_hit;
  logic [NUM_BANKS-1:0] bank_pre_hit;
  logic [NUM_BANKS-1:0] bank_rd_hit;
  logic [NUM_BANKS-1:0] bank_wr_hit;
  logic [NUM_BANKS-1:0] bank_auto_hit;
  logic [NUM_BANKS-1:0] bank_en;
  short_t bank_rcd_q[NUM_BANKS];
  short_t bank_rcd_d[NUM_BANKS];
  short_t bank_rc_q[NUM_BANKS];
  short_t bank_rc_d[NUM_BANKS];
  short_t bank_pre_q[NUM_BANKS];
  short_t bank_pre_d[NUM_BANKS];
  rp_t bank_rp_q[NUM_BANKS];
  rp_t bank_rp_d[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_rcd_clear;
  logic [NUM_BANKS-1:0] bank_rc_clear;
  logic [NUM_BANKS-1:0] bank_pre_clear;
  logic [NUM_BANKS-1:0] bank_rp_clear;

  // per bank group state
  logic [NUM_GROUPS-1:0] group_act_hit;
  logic [NUM_GROUPS-1:0] group_rd_hit;
  logic [NUM_GROUPS-1:0] group_wr_hit;
  logic [NUM_GROUPS-1:0] group_en;
  short_t group_rrd_q[NUM_GROUPS];
  short_t group_rrd_d[NUM_GROUPS];
  short_t group_rd_q[NUM_GROUPS];
  short_t group_rd_d[NUM_GROUPS];
  short_t group_wr_q[NUM_GROUPS];
  short_t group_wr_d[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] group_rrd_clear;
  logic [NUM_GROUPS-1:0] group_rd_clear;
  logic [NUM_GROUPS-1:0] group_wr_clear;

  // per rank state
  logic [NUM_RANKS-1:0] rank_row_hit;
  logic [NUM_RANKS-1:0] rank_col_hit;
  logic [NUM_RANKS-1:0] rank_en;
  pwr_state_e rank_pwr_q[NUM_RANKS];
  pwr_state_e rank_pwr_d[NUM_RANKS];
  short_t rank_rrd_q[NUM_RANKS];
  short_t rank_rrd_d[NUM_RANKS];
  short_t rank_faw_q[NUM_RANKS][FAW_DEPTH];
  short_t rank_faw_d[NUM_RANKS][FAW_DEPTH];
  logic [NUM_RANKS-1:0][FAW_PTR_W-1:0] rank_faw_ptr_q;
  logic [NUM_RANKS-1:0][FAW_PTR_W-1:0] rank_faw_ptr_d;
  short_t rank_rd_q[NUM_RANKS];
  short_t rank_rd_d[NUM_RANKS];
  short_t rank_wr_q[NUM_RANKS];
  short_t rank_wr_d[NUM_RANKS];
  long_t rank_any_q[NUM_RANKS];
  long_t rank_any_d[NUM_RANKS];
  short_t rank_mrw_q[NUM_RANKS];
  short_t rank_mrw_d[NUM_RANKS];
  short_t rank_mrd_q[NUM_RANKS];
  short_t rank_mrd_d[NUM_RANKS];
  long_t rank_zqcal_q[NUM_RANKS];
  long_t rank_zqcal_d[NUM_RANKS];
  short_t rank_zqlat_q[NUM_RANKS];
  short_t rank_zqlat_d[NUM_RANKS];
  short_t rank_pd_q[NUM_RANKS];
  short_t rank_pd_d[NUM_RANKS];
  long_t rank_sb_q[NUM_RANKS][NUM_BA];
  long_t rank_sb_d[NUM_RANKS][NUM_BA];
  logic [NUM_RANKS-1:0] rank_rrd_clear;
  logic [NUM_RANKS-1:0][FAW_DEPTH-1:0] rank_faw_clear;
  logic [NUM_RANKS-1:0] rank_rd_clear;
  logic [NUM_RANKS-1:0] rank_wr_clear;
  logic [NUM_RANKS-1:0] rank_any_clear;
  logic [NUM_RANKS-1:0] rank_mrw_clear;
  logic [NUM_RANKS-1:0] rank_mrd_clear;
  logic [NUM_RANKS-1:0] rank_zqcal_clear;
  logic [NUM_RANKS-1:0] rank_zqlat_clear;
  logic [NUM_RANKS-1:0] rank_pd_clear;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] rank_sb_clear;

  // hit decode
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_row_hit[r] = sched_tim_row.rank == RANK_W'(r);
      rank_col_hit[r] = sched_tim_col.rank == RANK_W'(r);
      for (int unsigned g = 0; g < NUM_BG; g++) begin
        group_act_hit[r*NUM_BG+g] = row_act && rank_row_hit[r] && (sched_tim_row.bg == BG_W'(g));
        group_rd_hit[r*NUM_BG+g]  = col_rd && rank_col_hit[r] && (sched_tim_col.bg == BG_W'(g));
        group_wr_hit[r*NUM_BG+g]  = col_wr && rank_col_hit[r] && (sched_tim_col.bg == BG_W'(g));
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          bank_act_hit[r*BANKS_PER_RANK+g*NUM_BA+a] = group_act_hit[r*NUM_BG+g] &&
              (sched_tim_row.bank == BA_W'(a));
          bank_pre_hit[r*BANKS_PER_RANK+g*NUM_BA+a] = rank_row_hit[r] &&
              (row_preab ||
               (row_presb && (sched_tim_row.bank == BA_W'(a))) ||
               (row_prepb && (sched_tim_row.bg == BG_W'(g)) &&
                (sched_tim_row.bank == BA_W'(a))));
          bank_rd_hit[r*BANKS_PER_RANK+g*NUM_BA+a] = group_rd_hit[r*NUM_BG+g] &&
              (sched_tim_col.bank == BA_W'(a));
          bank_wr_hit[r*BANKS_PER_RANK+g*NUM_BA+a] = group_wr_hit[r*NUM_BG+g] &&
              (sched_tim_col.bank == BA_W'(a));
          bank_auto_hit[r*BANKS_PER_RANK+g*NUM_BA+a] = col_auto &&
              (bank_rd_hit[r*BANKS_PER_RANK+g*NUM_BA+a] ||
               bank_wr_hit[r*BANKS_PER_RANK+g*NUM_BA+a]);
        end
      end
    end
  end

  // bank counters
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      short_t pre_value;
      short_t pre_down;
      rp_t rp_down;
      rp_t auto_down;
      rp_t auto_base;
      rp_t auto_rd;
      rp_t auto_wr;
      rp_t pre_base;

      bank_open_d[b] = bank_act_hit[b] || (bank_open_q[b] && !bank_pre_hit[b] && !bank_auto_hit[b]);
      bank_rcd_d[b] = short_next(bank_rcd_q[b], bank_act_hit[b], load_trcd);
      bank_rcd_clear[b] = short_clear(bank_rcd_q[b], bank_act_hit[b], load_trcd);
      bank_rc_d[b] = short_next(bank_rc_q[b], bank_act_hit[b], load_trc);
      bank_rc_clear[b] = short_clear(bank_rc_q[b], bank_act_hit[b], load_trc);

      if (bank_act_hit[b]) begin
        pre_value = load_tras;
      end else if (bank_rd_hit[b]) begin
        pre_value = load_trtp;
      end else begin
        pre_value = load_twr;
      end
      bank_pre_d[b] =
          short_next(bank_pre_q[b], bank_act_hit[b] || bank_rd_hit[b] || bank_wr_hit[b], pre_value);
      bank_pre_clear[b] = short_clear(
          bank_pre_q[b], bank_act_hit[b] || bank_rd_hit[b] || bank_wr_hit[b], pre_value);

      // Auto-precharge happens when the bank could first take a PRE, so its
      // tRP starts from the updated precharge wait. Every candidate comes from
      // the state and the programmed values, and the grant only selects one.
      pre_down = (bank_pre_q[b] != '0) ? bank_pre_q[b] - short_t'(1) : '0;
      rp_down = (bank_rp_q[b] != '0) ? bank_rp_q[b] - rp_t'(1) : '0;
      auto_down = rp_t'(pre_down) + rp_t'(cfg_timing.trp);
      auto_base = (auto_down > rp_down) ? auto_down : rp_down;
      auto_rd = (load_trtp_rp > auto_base) ? load_trtp_rp : auto_base;
      auto_wr = (load_twr_rp > auto_base) ? load_twr_rp : auto_base;
      pre_base = (rp_t'(load_trp) > rp_down) ? rp_t'(load_trp) : rp_down;
      if (bank_auto_hit[b]) begin
        bank_rp_d[b] = bank_rd_hit[b] ? auto_rd : auto_wr;
      end else if (bank_pre_hit[b]) begin
        bank_rp_d[b] = pre_base;
      end else begin
        bank_rp_d[b] = rp_down;
      end
      bank_rp_clear[b] = (bank_rp_q[b] <= rp_t'(1)) &&
          !(bank_pre_hit[b] && (load_trp != '0)) &&
          !(bank_auto_hit[b] && !(bank_pre_clear[b] && (cfg_timing.trp == '0)));

      bank_en[b] = bank_act_hit[b] || bank_pre_hit[b] || bank_rd_hit[b] || bank_wr_hit[b] ||
          (bank_rcd_q[b] != '0) || (bank_rc_q[b] != '0) || (bank_pre_q[b] != '0) ||
          (bank_rp_q[b] != '0);
    end
  end

  // bank group counters
  always_comb begin
    for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
      group_rrd_d[i] = short_next(group_rrd_q[i], group_act_hit[i], load_trrd_l);
      group_rd_d[i] = short_next(
        group_rd_q[i],
        group_rd_hit[i] || group_wr_hit[i],
        group_rd_hit[i] ? load_tccd_l : load_twtr_l
      );
      group_wr_d[i] = short_next(group_wr_q[i], group_wr_hit[i], load_tccd_l_wr);
      group_rrd_clear[i] = short_clear(group_rrd_q[i], group_act_hit[i], load_trrd_l);
      group_rd_clear[i] = short_clear(
        group_rd_q[i],
        group_rd_hit[i] || group_wr_hit[i],
        group_rd_hit[i] ? load_tccd_l : load_twtr_l
      );
      group_wr_clear[i] = short_clear(group_wr_q[i], group_wr_hit[i], load_tccd_l_wr);
      group_en[i] = group_act_hit[i] || group_rd_hit[i] || group_wr_hit[i] ||
          (group_rrd_q[i] != '0) || (group_rd_q[i] != '0) || (group_wr_q[i] != '0);
    end
  end

  // rank counters
  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      logic   row_here;
      logic   act_here;
      logic   rd_here;
      logic   wr_here;
      logic   any_load;
      long_t  any_value;
      short_t rd_value;
      short_t wr_value;
      logic   busy;

      row_here = rank_row_hit[r] && (sched_tim_row.cmd != CMD_NOP);
      act_here = row_act && rank_row_hit[r];
      rd_here = col_rd && rank_col_hit[r];
      wr_here = col_wr && rank_col_hit[r];

      // power state
      rank_pwr_d[r] = rank_pwr_q[r];
      if (rank_row_hit[r]) begin
        if (row_pde) begin
          rank_pwr_d[r] = PWR_DOWN;
        end else if (row_sre) begin
          rank_pwr_d[r] = PWR_SELF;
        end else if (row_pdx || row_srx) begin
          rank_pwr_d[r] = PWR_AWAKE;
        end
      end

      // activate spacing and window
      rank_rrd_d[r] = short_next(rank_rrd_q[r], act_here, load_trrd_s);
      rank_rrd_clear[r] = short_clear(rank_rrd_q[r], act_here, load_trrd_s);
      rank_faw_ptr_d[r] = act_here ? rank_faw_ptr_q[r] + 1'b1 : rank_faw_ptr_q[r];
      for (int unsigned k = 0; k < FAW_DEPTH; k++) begin
        rank_faw_d[r][k] = short_next(rank_faw_q[r][k],
                                      act_here && (rank_faw_ptr_q[r] == FAW_PTR_W'(k)), load_tfaw);
        rank_faw_clear[r][k] = short_clear(
            rank_faw_q[r][k], act_here && (rank_faw_ptr_q[r] == FAW_PTR_W'(k)), load_tfaw);
      end

      // data bus turnarounds
      if (rd_here) begin
        rd_value = load_tccd_s;
      end else if (col_rd) begin
        rd_value = load_trdrd_rank;
      end else if (wr_here) begin
        rd_value = load_twtr_s;
      end else begin
        rd_value = load_twrrd_rank;
      end
      rank_rd_d[r] = short_next(rank_rd_q[r], col_rd || col_wr, rd_value);
      rank_rd_clear[r] = short_clear(rank_rd_q[r], col_rd || col_wr, rd_value);

      if (col_rd) begin
        wr_value = load_trtw;
      end else if (wr_here) begin
        wr_value = load_tccd_s;
      end else begin
        wr_value = load_twrwr_rank;
      end
      rank_wr_d[r] = short_next(rank_wr_q[r], col_rd || col_wr, wr_value);
      rank_wr_clear[r] = short_clear(rank_wr_q[r], col_rd || col_wr, wr_value);

      // rank-wide blocking
      any_load = rank_row_hit[r] && (row_refab || row_rfmab || row_srx || row_pdx);
      if (row_refab) begin
        any_value = load_trfc;
      end else if (row_rfmab) begin
        any_value = load_trfm;
      end else if (row_srx) begin
        any_value = load_txs;
      end else begin
        any_value = load_txp;
      end
      rank_any_d[r] = long_next(rank_any_q[r], any_load, any_value);
      rank_any_clear[r] = long_clear(rank_any_q[r], any_load, any_value);

      rank_mrw_d[r] = short_next(rank_mrw_q[r], row_mrw && rank_row_hit[r], load_tmrw);
      rank_mrw_clear[r] = short_clear(rank_mrw_q[r], row_mrw && rank_row_hit[r], load_tmrw);
      rank_mrd_d[r] = short_next(rank_mrd_q[r], row_mrw && rank_row_hit[r], load_tmrd);
      rank_mrd_clear[r] = short_clear(rank_mrd_q[r], row_mrw && rank_row_hit[r], load_tmrd);
      rank_zqcal_d[r] = long_next(rank_zqcal_q[r], row_mpc && rank_row_hit[r], load_tzqcal);
      rank_zqcal_clear[r] = long_clear(rank_zqcal_q[r], row_mpc && rank_row_hit[r], load_tzqcal);
      rank_zqlat_d[r] = short_next(rank_zqlat_q[r], row_mpc && rank_row_hit[r], load_tzqlat);
      rank_zqlat_clear[r] = short_clear(rank_zqlat_q[r], row_mpc && rank_row_hit[r], load_tzqlat);
      rank_pd_d[r] = short_next(rank_pd_q[r], (row_pde || row_sre) && rank_row_hit[r], load_tpd);
      rank_pd_clear[r] =
          short_clear(rank_pd_q[r], (row_pde || row_sre) && rank_row_hit[r], load_tpd);

      // same-bank refresh covers one bank index in every group
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        rank_sb_d[r][a] = long_next(
          rank_sb_q[r][a],
          rank_row_hit[r] && (row_refsb || row_rfmsb) && (sched_tim_row.bank == BA_W'(a)),
          row_refsb ? load_trfcsb : load_trfmsb
        );
        rank_sb_clear[r][a] = long_clear(
          rank_sb_q[r][a],
          rank_row_hit[r] && (row_refsb || row_rfmsb) && (sched_tim_row.bank == BA_W'(a)),
          row_refsb ? load_trfcsb : load_trfmsb
        );
      end

      busy = (rank_rrd_q[r] != '0) || (rank_rd_q[r] != '0) || (rank_wr_q[r] != '0) ||
          (rank_any_q[r] != '0) || (rank_mrw_q[r] != '0) || (rank_mrd_q[r] != '0) ||
          (rank_zqcal_q[r] != '0) || (rank_zqlat_q[r] != '0) || (rank_pd_q[r] != '0);
      for (int unsigned k = 0; k < FAW_DEPTH; k++) begin
        busy = busy || (rank_faw_q[r][k] != '0);
      end
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        busy = busy || (rank_sb_q[r][a] != '0);
      end
      rank_en[r] = row_here || col_rd || col_wr || busy;
    end
  end

  // state registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open_q <= '0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_rcd_q[b] <= '0;
        bank_rc_q[b]  <= '0;
        bank_pre_q[b] <= '0;
        bank_rp_q[b]  <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (bank_en[b]) begin
          bank_open_q[b] <= bank_open_d[b];
          bank_rcd_q[b]  <= bank_rcd_d[b];
          bank_rc_q[b]   <= bank_rc_d[b];
          bank_pre_q[b]  <= bank_pre_d[b];
          bank_rp_q[b]   <= bank_rp_d[b];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
        group_rrd_q[i] <= '0;
        group_rd_q[i]  <= '0;
        group_wr_q[i]  <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
        if (group_en[i]) begin
          group_rrd_q[i] <= group_rrd_d[i];
          group_rd_q[i]  <= group_rd_d[i];
          group_wr_q[i]  <= group_wr_d[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_faw_ptr_q <= '0;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        rank_pwr_q[r] <= PWR_AWAKE;
        rank_rrd_q[r] <= '0;
        rank_rd_q[r] <= '0;
        rank_wr_q[r] <= '0;
        rank_any_q[r] <= '0;
        rank_mrw_q[r] <= '0;
        rank_mrd_q[r] <= '0;
        rank_zqcal_q[r] <= '0;
        rank_zqlat_q[r] <= '0;
        rank_pd_q[r] <= '0;
        for (int unsigned k = 0; k < FAW_DEPTH; k++) begin
          rank_faw_q[r][k] <= '0;
        end
        for (int unsigned a = 0; a < NUM_BA; a++) begin
          rank_sb_q[r][a] <= '0;
        end
      end
    end else begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (rank_en[r]) begin
          rank_pwr_q[r] <= rank_pwr_d[r];
          rank_rrd_q[r] <= rank_rrd_d[r];
          rank_faw_q[r] <= rank_faw_d[r];
          rank_faw_ptr_q[r] <= rank_faw_ptr_d[r];
          rank_rd_q[r] <= rank_rd_d[r];
          rank_wr_q[r] <= rank_wr_d[r];
          rank_any_q[r] <= rank_any_d[r];
          rank_mrw_q[r] <= rank_mrw_d[r];
          rank_mrd_q[r] <= rank_mrd_d[r];
          rank_zqcal_q[r] <= rank_zqcal_d[r];
          rank_zqlat_q[r] <= rank_zqlat_d[r];
          rank_pd_q[r] <= rank_pd_d[r];
          rank_sb_q[r] <= rank_sb_d[r];
        end
      end
    end
  end

  // ready terms from the next state
  logic [NUM_BANKS-1:0] bank_act_ok_d;
  logic [NUM_BANKS-1:0] bank_pre_ok_d;
  logic [NUM_BANKS-1:0] bank_rd_ok_d;
  logic [NUM_BANKS-1:0] bank_wr_ok_d;
  logic [NUM_RANKS-1:0] rank_preab_ok_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] rank_presb_ok_d;
  logic [NUM_RANKS-1:0] rank_refab_ok_d;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] rank_refsb_ok_d;
  logic [NUM_RANKS-1:0] rank_mrw_ok_d;
  logic [NUM_RANKS-1:0] rank_mpc_ok_d;
  logic [NUM_RANKS-1:0] rank_pde_ok_d;
  logic [NUM_RANKS-1:0] rank_pdx_ok_d;
  logic [NUM_RANKS-1:0] rank_srx_ok_d;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      logic awake;
      logic open_clear;
      logic sb_clear;
      logic faw_clear;
      logic all_pre_clear;
      logic all_rested;

      awake = (rank_pwr_d[r] == PWR_AWAKE) && rank_any_clear[r];
      // any command but MRW and MPC
      open_clear = awake && rank_mrd_clear[r] && rank_zqlat_clear[r];
      sb_clear = 1'b1;
      for (int unsigned a = 0; a < NUM_BA; a++) begin
        sb_clear = sb_clear && rank_sb_clear[r][a];
      end
      faw_clear = rank_faw_clear[r][rank_faw_ptr_d[r]];
      all_pre_clear = 1'b1;
      all_rested = 1'b1;

      for (int unsigned a = 0; a < NUM_BA; a++) begin
        logic index_pre_clear;
        logic index_rested;
        index_pre_clear = 1'b1;
        index_rested = 1'b1;
        for (int unsigned g = 0; g < NUM_BG; g++) begin
          logic [BANK_SEL_W-1:0] b;
          logic [GROUP_SEL_W-1:0] i;
          logic rested;
          b = BANK_SEL_W'(r * BANKS_PER_RANK + g * NUM_BA + a);
          i = GROUP_SEL_W'(r * NUM_BG + g);
          rested = !bank_open_d[b] && bank_rp_clear[b];

          bank_act_ok_d[b] = open_clear && !bank_open_d[b] && bank_rc_clear[b] &&
              bank_rp_clear[b] && group_rrd_clear[i] && rank_rrd_clear[r] &&
              faw_clear && rank_sb_clear[r][a];
          bank_pre_ok_d[b] = open_clear && bank_pre_clear[b] && rank_sb_clear[r][a];
          bank_rd_ok_d[b] = open_clear && bank_open_d[b] && bank_rcd_clear[b] &&
              group_rd_clear[i] && rank_rd_clear[r];
          bank_wr_ok_d[b] = open_clear && bank_open_d[b] && bank_rcd_clear[b] &&
              group_wr_clear[i] && rank_wr_clear[r];

          index_pre_clear = index_pre_clear && bank_pre_clear[b];
          index_rested = index_rested && rested;
        end
        rank_presb_ok_d[r][a] = open_clear && index_pre_clear && rank_sb_clear[r][a];
        rank_refsb_ok_d[r][a] = open_clear && index_rested && rank_sb_clear[r][a];
        all_pre_clear = all_pre_clear && index_pre_clear;
        all_rested = all_rested && index_rested;
      end

      rank_preab_ok_d[r] = open_clear && sb_clear && all_pre_clear;
      rank_refab_ok_d[r] = open_clear && sb_clear && all_rested;
      rank_pde_ok_d[r]   = open_clear && sb_clear;
      rank_mrw_ok_d[r]   = awake && sb_clear && rank_mrw_clear[r] && rank_zqlat_clear[r];
      rank_mpc_ok_d[r]   = awake && sb_clear && rank_zqcal_clear[r] && rank_mrd_clear[r];
      rank_pdx_ok_d[r]   = (rank_pwr_d[r] == PWR_DOWN) && rank_pd_clear[r];
      rank_srx_ok_d[r]   = (rank_pwr_d[r] == PWR_SELF) && rank_pd_clear[r];
    end
  end

  // ready registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
      tim_sched_act_ok <= bank_act_ok_d;
      tim_sched_pre_ok <= bank_pre_ok_d;
      tim_sched_rd_ok <= bank_rd_ok_d;
      tim_sched_wr_ok <= bank_wr_ok_d;
      tim_sched_preab_ok <= rank_preab_ok_d;
      tim_sched_presb_ok <= rank_presb_ok_d;
      tim_sched_refab_ok <= rank_refab_ok_d;
      tim_sched_refsb_ok <= rank_refsb_ok_d;
      tim_sched_rfmab_ok <= rank_refab_ok_d;
      tim_sched_rfmsb_ok <= rank_refsb_ok_d;
      tim_sched_mrw_ok <= rank_mrw_ok_d;
      tim_sched_mpc_ok <= rank_mpc_ok_d;
      tim_sched_pde_ok <= rank_pde_ok_d;
      tim_sched_pdx_ok <= rank_pdx_ok_d;
      tim_sched_sre_ok <= rank_refab_ok_d;
      tim_sched_srx_ok <= rank_srx_ok_d;
    end
  end

endmodule
