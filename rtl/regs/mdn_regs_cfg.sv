module mdn_regs_cfg
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    // only the field bits of each word are decoded here, the interrupt enables not at all
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [CFG_NUM-1:0][REG_DATA_W-1:0] core_cfg_words,
    // verilator lint_on UNUSEDSIGNAL
    output mdn_cfg_t                               regs_cfg
);

  always_comb begin
    regs_cfg = '0;

    regs_cfg.timing.trcd = core_cfg_words[CFG_TIM_ROW][0+:TIME_W];
    regs_cfg.timing.trp = core_cfg_words[CFG_TIM_ROW][8+:TIME_W];
    regs_cfg.timing.tras = core_cfg_words[CFG_TIM_ROW][16+:TIME_W];
    regs_cfg.timing.trc = core_cfg_words[CFG_TIM_ROW][24+:TIME_W];
    regs_cfg.timing.trrd_l = core_cfg_words[CFG_TIM_ACT][0+:TIME_W];
    regs_cfg.timing.trrd_s = core_cfg_words[CFG_TIM_ACT][8+:TIME_W];
    regs_cfg.timing.tfaw = core_cfg_words[CFG_TIM_ACT][16+:TIME_W];
    regs_cfg.timing.tccd_l = core_cfg_words[CFG_TIM_CCD][0+:TIME_W];
    regs_cfg.timing.tccd_l_wr = core_cfg_words[CFG_TIM_CCD][8+:TIME_W];
    regs_cfg.timing.tccd_s = core_cfg_words[CFG_TIM_CCD][16+:TIME_W];
    regs_cfg.timing.trtp = core_cfg_words[CFG_TIM_RECOV][0+:TIME_W];
    regs_cfg.timing.twr = core_cfg_words[CFG_TIM_RECOV][8+:TIME_W];
    regs_cfg.timing.twtr_l = core_cfg_words[CFG_TIM_RECOV][16+:TIME_W];
    regs_cfg.timing.twtr_s = core_cfg_words[CFG_TIM_RECOV][24+:TIME_W];
    regs_cfg.timing.trtw = core_cfg_words[CFG_TIM_BUS][0+:TIME_W];
    regs_cfg.timing.trdrd_rank = core_cfg_words[CFG_TIM_BUS][8+:TIME_W];
    regs_cfg.timing.twrwr_rank = core_cfg_words[CFG_TIM_BUS][16+:TIME_W];
    regs_cfg.timing.twrrd_rank = core_cfg_words[CFG_TIM_BUS][24+:TIME_W];
    regs_cfg.timing.txp = core_cfg_words[CFG_TIM_PWR][0+:TIME_W];
    regs_cfg.timing.tpd = core_cfg_words[CFG_TIM_PWR][8+:TIME_W];
    regs_cfg.timing.tmrd = core_cfg_words[CFG_TIM_PWR][16+:TIME_W];
    regs_cfg.timing.tmrw = core_cfg_words[CFG_TIM_PWR][24+:TIME_W];
    regs_cfg.timing.twl = core_cfg_words[CFG_TIM_LAT][0+:TIME_W];
    regs_cfg.timing.trl = core_cfg_words[CFG_TIM_LAT][8+:TIME_W];
    regs_cfg.timing.tzqlat = core_cfg_words[CFG_TIM_LAT][16+:TIME_W];
    regs_cfg.timing.trfc = core_cfg_words[CFG_TIM_RFC][0+:TLONG_W];
    regs_cfg.timing.trfcsb = core_cfg_words[CFG_TIM_RFC][16+:TLONG_W];
    regs_cfg.timing.trfm = core_cfg_words[CFG_TIM_RFM][0+:TLONG_W];
    regs_cfg.timing.trfmsb = core_cfg_words[CFG_TIM_RFM][16+:TLONG_W];
    regs_cfg.timing.txs = core_cfg_words[CFG_TIM_LONG][0+:TLONG_W];
    regs_cfg.timing.tzqcal = core_cfg_words[CFG_TIM_LONG][16+:TLONG_W];
    regs_cfg.timing.trefi = core_cfg_words[CFG_TIM_REFI][0+:TLONG_W];
    regs_cfg.timing.trd_timeout = core_cfg_words[CFG_TIM_REFI][16+:RD_TIMEOUT_W];

    for (int unsigned i = 0; i < BG_W; i++) begin
      regs_cfg.map.bg_sel[i] = LINE_ADDR_SEL_W'(core_cfg_words[CFG_MAP_BG][SEL_FIELD_W*i+:SEL_FIELD_W]);
    end
    for (int unsigned i = 0; i < BA_W; i++) begin
      regs_cfg.map.bank_sel[i] = LINE_ADDR_SEL_W'(core_cfg_words[CFG_MAP_BA][SEL_FIELD_W*i+:SEL_FIELD_W]);
    end
    regs_cfg.map.subch_sel   = core_cfg_words[CFG_MAP_BA][16+:LINE_ADDR_SEL_W];
    regs_cfg.map.rank_sel[0] = core_cfg_words[CFG_MAP_BA][24+:LINE_ADDR_SEL_W];
    for (int unsigned i = 0; i < COL_W; i++) begin
      regs_cfg.map.col_sel[i] =
          LINE_ADDR_SEL_W'(core_cfg_words[CFG_MAP_COL0+i/4][SEL_FIELD_W*(i%4)+:SEL_FIELD_W]);
    end
    for (int unsigned i = 0; i < ROW_W; i++) begin
      regs_cfg.map.row_sel[i] =
          LINE_ADDR_SEL_W'(core_cfg_words[CFG_MAP_ROW0+i/4][SEL_FIELD_W*(i%4)+:SEL_FIELD_W]);
    end
    regs_cfg.map.two_ranks = core_cfg_words[CFG_MAP_CTRL][0];
    regs_cfg.map.xor_en = core_cfg_words[CFG_MAP_CTRL][1];
    regs_cfg.map.capacity = core_cfg_words[CFG_MAP_CAP][0+:CAP_W];

    regs_cfg.sched.page_policy = mdn_page_e'(core_cfg_words[CFG_SCHED_PAGE][1:0]);
    regs_cfg.sched.page_timeout = core_cfg_words[CFG_SCHED_PAGE][8+:TIME_W];
    regs_cfg.sched.wm_high = core_cfg_words[CFG_SCHED_WM][0+:(WQ_IDX_W+1)];
    regs_cfg.sched.wm_low = core_cfg_words[CFG_SCHED_WM][8+:(WQ_IDX_W+1)];
    regs_cfg.sched.batch_min = core_cfg_words[CFG_SCHED_WM][16+:(WQ_IDX_W+1)];
    regs_cfg.sched.age_limit = core_cfg_words[CFG_SCHED_AGE][0+:IDLE_W];
    for (int unsigned i = 0; i < 3; i++) begin
      regs_cfg.sched.qos_thr[i] = core_cfg_words[CFG_SCHED_QOS][AXI_QOS_W*i+:AXI_QOS_W];
    end

    regs_cfg.refresh.sb_mode = core_cfg_words[CFG_REF_CTRL][0];
    regs_cfg.refresh.limit = core_cfg_words[CFG_REF_CTRL][11:8];

    regs_cfg.rh.resp = mdn_rh_resp_e'(core_cfg_words[CFG_RH_CTRL][1:0]);
    regs_cfg.rh.prob = core_cfg_words[CFG_RH_CTRL][16+:RH_PROB_W];
    regs_cfg.rh.raa_thr = core_cfg_words[CFG_RH_RAA][0+:RAA_W];
    regs_cfg.rh.raa_dec = core_cfg_words[CFG_RH_RAA][16+:RAA_W];

    regs_cfg.ecc.mode = mdn_ecc_mode_e'(core_cfg_words[CFG_ECC_MODE][1:0]);
    regs_cfg.ecc.scrub_en = core_cfg_words[CFG_SCRUB_CTRL][0];
    regs_cfg.ecc.scrub_interval = core_cfg_words[CFG_SCRUB_INT][0+:SCRUB_INT_W];
    regs_cfg.ecc.dev_thr = core_cfg_words[CFG_DEV_THR][0+:ERR_CNT_W];

    regs_cfg.pwr.pd_en = core_cfg_words[CFG_PWR_CTRL][0];
    regs_cfg.pwr.sr_en = core_cfg_words[CFG_PWR_CTRL][1];
    regs_cfg.pwr.pd_idle = core_cfg_words[CFG_PWR_CTRL][16+:IDLE_W];
    regs_cfg.pwr.sr_idle = core_cfg_words[CFG_PWR_SR_IDLE][0+:SCRUB_INT_W];

    regs_cfg.init.reset_hold = core_cfg_words[CFG_INIT_HOLD][0+:INIT_DELAY_W];
    regs_cfg.init.reset_wait = core_cfg_words[CFG_INIT_WAIT][0+:INIT_DELAY_W];
    regs_cfg.init.mrw_count = core_cfg_words[CFG_INIT_CFG][0+:(MRW_IDX_W+1)];
    regs_cfg.init.zq_en = core_cfg_words[CFG_INIT_CFG][8];
  end

endmodule
