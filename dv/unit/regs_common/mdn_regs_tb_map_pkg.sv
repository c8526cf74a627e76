package mdn_regs_tb_map_pkg;
  import mdn_pkg::*;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1,
    ACC_W1C
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     offset;
    logic [31:0]     reset;
    access_e access;
    logic [31:0]     mask;
    bit              static_field;
  } reg_desc_t;

  function automatic logic [31:0] bytes4(int unsigned b3, int unsigned b2, int unsigned b1,
                                         int unsigned b0);
    return (32'(b3) << 24) | (32'(b2) << 16) | (32'(b1) << 8) | 32'(b0);
  endfunction

  function automatic void add(ref reg_desc_t map[$], input string name, input logic [11:0] offset,
                              input logic [31:0] reset, input access_e access,
                              input logic [31:0] mask, input bit static_field);
    reg_desc_t d;
    d.name = name;
    d.offset = offset;
    d.reset = reset;
    d.access = access;
    d.mask = mask;
    d.static_field = static_field;
    map.push_back(d);
  endfunction

  function automatic void build_map(ref reg_desc_t map[$]);
    string subch_names[13] = '{
        "RD_CAS",
        "WR_CAS",
        "ACT",
        "PRE",
        "REFRESH",
        "RFM",
        "CORRECTED",
        "UNCORRECTABLE",
        "RD_TIMEOUT",
        "TURNAROUND",
        "FWD",
        "MERGE",
        "RH_DROP"
    };
    string port_names[4] = '{"RD_LINE", "WR_LINE", "DECERR", "WLAST_MISMATCH"};
    map.delete();

    add(map, "ID", 12'h000, 32'h4D444E35, ACC_RO, 0, 0);
    add(map, "VERSION", 12'h004, 32'h00010000, ACC_RO, 0, 0);
    add(map, "BUILD", 12'h008,
        (32'd2 << 24) | (32'd4 << 20) | (32'd8 << 16) | (32'd32 << 8) | 32'd32, ACC_RO, 0, 0);
    add(map, "INIT_CTRL", 12'h010, 0, ACC_W1, 32'h1, 0);
    add(map, "INIT_STATUS", 12'h014, 0, ACC_RO, 0, 0);
    add(map, "STATUS", 12'h020, 0, ACC_RO, 0, 0);
    add(map, "PWR_STATUS", 12'h024, (32'd1 << 16) | (32'd1 << 17), ACC_RO, 0, 0);
    add(map, "MARK", 12'h030, 0, ACC_RW, 32'h8F8F8F8F, 0);
    add(map, "INT_RAW", 12'h040, 0, ACC_RO, 0, 0);
    add(map, "INT_ENABLE", 12'h044, 0, ACC_RW, 32'h00030307, 0);
    add(map, "INT_STATUS", 12'h048, 0, ACC_W1C, 32'h00030307, 0);

    add(map, "TIM_ROW", 12'h100, bytes4(30, 20, 10, 10), ACC_RW, 32'hFFFFFFFF, 1);
    add(map, "TIM_ACT", 12'h104, bytes4(0, 8, 2, 3), ACC_RW, 32'h00FFFFFF, 1);
    add(map, "TIM_CCD", 12'h108, bytes4(0, 2, 12, 3), ACC_RW, 32'h00FFFFFF, 1);
    add(map, "TIM_RECOV", 12'h10C, bytes4(13, 18, 30, 5), ACC_RW, 32'hFFFFFFFF, 1);
    add(map, "TIM_BUS", 12'h110, bytes4(3, 3, 3, 4), ACC_RW, 32'hFFFFFFFF, 1);
    add(map, "TIM_PWR", 12'h114, bytes4(3, 9, 5, 5), ACC_RW, 32'hFFFFFFFF, 1);
    add(map, "TIM_LAT", 12'h118, bytes4(0, 18, 10, 10), ACC_RW, 32'h00FFFFFF, 1);
    add(map, "TIM_RFC", 12'h11C, (32'd78 << 16) | 32'd177, ACC_RW, 32'h0FFF0FFF, 1);
    add(map, "TIM_RFM", 12'h120, (32'd78 << 16) | 32'd177, ACC_RW, 32'h0FFF0FFF, 1);
    add(map, "TIM_LONG", 12'h124, (32'd600 << 16) | 32'd183, ACC_RW, 32'h0FFF0FFF, 1);
    add(map, "TIM_REFI", 12'h128, (32'd512 << 16) | 32'd2340, ACC_RW, 32'h0FFF0FFF, 1);

    add(map, "MAP_BG", 12'h140, bytes4(0, 2, 1, 0), ACC_RW, 32'h003F3F3F, 1);
    add(map, "MAP_BA", 12'h144, bytes4(13, 12, 4, 3), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_COL0", 12'h148, bytes4(8, 7, 6, 5), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_COL1", 12'h14C, bytes4(0, 11, 10, 9), ACC_RW, 32'h003F3F3F, 1);
    add(map, "MAP_ROW0", 12'h150, bytes4(17, 16, 15, 14), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_ROW1", 12'h154, bytes4(21, 20, 19, 18), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_ROW2", 12'h158, bytes4(25, 24, 23, 22), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_ROW3", 12'h15C, bytes4(29, 28, 27, 26), ACC_RW, 32'h3F3F3F3F, 1);
    add(map, "MAP_ROW4", 12'h160, bytes4(0, 0, 63, 63), ACC_RW, 32'h00003F3F, 1);
    add(map, "MAP_CTRL", 12'h164, 32'h1, ACC_RW, 32'h3, 1);
    add(map, "MAP_CAP", 12'h168, 32'd1024, ACC_RW, 32'h7FFF, 1);

    add(map, "ECC_MODE", 12'h180, 32'd2, ACC_RW, 32'h3, 1);
    add(map, "REF_CTRL", 12'h184, (32'd4 << 8) | 32'd1, ACC_RW, 32'h0F01, 1);
    add(map, "INIT_CFG", 12'h188, 32'd1 << 8, ACC_RW, 32'h017F, 1);
    add(map, "INIT_HOLD", 12'h18C, 32'd120000, ACC_RW, 32'h000FFFFF, 1);
    add(map, "INIT_WAIT", 12'h190, 32'd600000, ACC_RW, 32'h000FFFFF, 1);

    add(map, "SCHED_PAGE", 12'h1C0, (32'd32 << 8) | 32'd2, ACC_RW, 32'hFF03, 0);
    add(map, "SCHED_WM", 12'h1C4, bytes4(0, 8, 2, 30), ACC_RW, 32'h003F3F3F, 0);
    add(map, "SCHED_AGE", 12'h1C8, 32'd1024, ACC_RW, 32'hFFFF, 0);
    add(map, "SCHED_QOS", 12'h1CC, (32'd12 << 8) | (32'd8 << 4) | 32'd4, ACC_RW, 32'h0FFF, 0);
    add(map, "RH_CTRL", 12'h1D0, (32'h0100 << 16) | 32'd2, ACC_RW, 32'hFFFF0003, 0);
    add(map, "RH_RAA", 12'h1D4, (32'd64 << 16) | 32'd320, ACC_RW, 32'h03FF03FF, 0);
    add(map, "SCRUB_CTRL", 12'h1D8, 32'd1, ACC_RW, 32'h1, 0);
    add(map, "SCRUB_INT", 12'h1DC, 32'd48000, ACC_RW, 32'h00FFFFFF, 0);
    add(map, "DEV_THR", 12'h1E0, 32'd16, ACC_RW, 32'hFF, 0);
    add(map, "PWR_CTRL", 12'h1E4, (32'd64 << 16) | 32'd3, ACC_RW, 32'hFFFF0003, 0);
    add(map, "PWR_SR_IDLE", 12'h1E8, 32'd600000, ACC_RW, 32'h00FFFFFF, 0);

    for (int unsigned g = 0; g < 4; g++) begin
      for (int unsigned w = 0; w < 3; w++) begin
        add(map, $sformatf("DEV_CNT_%0d_%0d_%0d", g / 2, g % 2, w), 12'(12'h200 + 16 * g + 4 * w),
            0, ACC_RW, (w == 2) ? 32'h0000FFFF : 32'hFFFFFFFF, 0);
      end
    end

    add(map, "ERRLOG_HEAD0", 12'h300, 0, ACC_RO, 0, 0);
    add(map, "ERRLOG_HEAD1", 12'h304, 0, ACC_RO, 0, 0);
    add(map, "ERRLOG_HEAD2", 12'h308, 0, ACC_RO, 0, 0);
    add(map, "ERRLOG_POP", 12'h30C, 0, ACC_W1, 32'h1, 0);
    add(map, "ERRLOG_STATUS", 12'h310, 0, ACC_RO, 0, 0);
    add(map, "ERRLOG_OVF", 12'h314, 0, ACC_RO, 0, 0);

    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned f = 0; f < 13; f++) begin
        add(map, $sformatf("EVT_S%0d_%s", s, subch_names[f]), 12'(12'h400 + 64 * s + 4 * f), 0,
            ACC_RO, 0, 0);
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned f = 0; f < 4; f++) begin
        add(map, $sformatf("EVT_P%0d_%s", p, port_names[f]), 12'(12'h480 + 32 * p + 4 * f), 0,
            ACC_RO, 0, 0);
      end
    end

    for (int unsigned i = 0; i < 64; i++) begin
      add(map, $sformatf("MRW_LIST_%0d", i), 12'(12'h800 + 4 * i), 32'hC0000000, ACC_RW,
          32'hFFFFFFFF, 1);
    end
  endfunction

  function automatic logic [31:0] field(input logic [31:0] value, input int unsigned lsb,
                                        input int unsigned width);
    return (value >> lsb) & ((32'h1 << width) - 1);
  endfunction

  // decoded fields as the register tables describe them
  function automatic mdn_cfg_t expected_cfg(ref logic [31:0] model[int]);
    mdn_cfg_t c;
    c = '0;
    c.timing.trcd = TIME_W'(field(model['h100], 0, 8));
    c.timing.trp = TIME_W'(field(model['h100], 8, 8));
    c.timing.tras = TIME_W'(field(model['h100], 16, 8));
    c.timing.trc = TIME_W'(field(model['h100], 24, 8));
    c.timing.trrd_l = TIME_W'(field(model['h104], 0, 8));
    c.timing.trrd_s = TIME_W'(field(model['h104], 8, 8));
    c.timing.tfaw = TIME_W'(field(model['h104], 16, 8));
    c.timing.tccd_l = TIME_W'(field(model['h108], 0, 8));
    c.timing.tccd_l_wr = TIME_W'(field(model['h108], 8, 8));
    c.timing.tccd_s = TIME_W'(field(model['h108], 16, 8));
    c.timing.trtp = TIME_W'(field(model['h10C], 0, 8));
    c.timing.twr = TIME_W'(field(model['h10C], 8, 8));
    c.timing.twtr_l = TIME_W'(field(model['h10C], 16, 8));
    c.timing.twtr_s = TIME_W'(field(model['h10C], 24, 8));
    c.timing.trtw = TIME_W'(field(model['h110], 0, 8));
    c.timing.trdrd_rank = TIME_W'(field(model['h110], 8, 8));
    c.timing.twrwr_rank = TIME_W'(field(model['h110], 16, 8));
    c.timing.twrrd_rank = TIME_W'(field(model['h110], 24, 8));
    c.timing.txp = TIME_W'(field(model['h114], 0, 8));
    c.timing.tpd = TIME_W'(field(model['h114], 8, 8));
    c.timing.tmrd = TIME_W'(field(model['h114], 16, 8));
    c.timing.tmrw = TIME_W'(field(model['h114], 24, 8));
    c.timing.twl = TIME_W'(field(model['h118], 0, 8));
    c.timing.trl = TIME_W'(field(model['h118], 8, 8));
    c.timing.tzqlat = TIME_W'(field(model['h118], 16, 8));
    c.timing.trfc = TLONG_W'(field(model['h11C], 0, 12));
    c.timing.trfcsb = TLONG_W'(field(model['h11C], 16, 12));
    c.timing.trfm = TLONG_W'(field(model['h120], 0, 12));
    c.timing.trfmsb = TLONG_W'(field(model['h120], 16, 12));
    c.timing.txs = TLONG_W'(field(model['h124], 0, 12));
    c.timing.tzqcal = TLONG_W'(field(model['h124], 16, 12));
    c.timing.trefi = TLONG_W'(field(model['h128], 0, 12));
    c.timing.trd_timeout = RD_TIMEOUT_W'(field(model['h128], 16, 12));

    for (int unsigned i = 0; i < BG_W; i++) c.map.bg_sel[i] = 6'(field(model['h140], 8 * i, 6));
    for (int unsigned i = 0; i < BA_W; i++) c.map.bank_sel[i] = 6'(field(model['h144], 8 * i, 6));
    c.map.subch_sel   = 6'(field(model['h144], 16, 6));
    c.map.rank_sel[0] = 6'(field(model['h144], 24, 6));
    for (int unsigned i = 0; i < COL_W; i++) begin
      c.map.col_sel[i] = 6'(field(model[int'('h148+4*(i/4))], 8 * (i % 4), 6));
    end
    for (int unsigned i = 0; i < ROW_W; i++) begin
      c.map.row_sel[i] = 6'(field(model[int'('h150+4*(i/4))], 8 * (i % 4), 6));
    end
    c.map.two_ranks = model['h164][0];
    c.map.xor_en = model['h164][1];
    c.map.capacity = CAP_W'(field(model['h168], 0, 15));

    c.ecc.mode = mdn_ecc_mode_e'(field(model['h180], 0, 2));
    c.refresh.sb_mode = model['h184][0];
    c.refresh.limit = 4'(field(model['h184], 8, 4));
    c.init.mrw_count = 7'(field(model['h188], 0, 7));
    c.init.zq_en = model['h188][8];
    c.init.reset_hold = 20'(field(model['h18C], 0, 20));
    c.init.reset_wait = 20'(field(model['h190], 0, 20));

    c.sched.page_policy = mdn_page_e'(field(model['h1C0], 0, 2));
    c.sched.page_timeout = TIME_W'(field(model['h1C0], 8, 8));
    c.sched.wm_high = (WQ_IDX_W + 1)'(field(model['h1C4], 0, 6));
    c.sched.wm_low = (WQ_IDX_W + 1)'(field(model['h1C4], 8, 6));
    c.sched.batch_min = (WQ_IDX_W + 1)'(field(model['h1C4], 16, 6));
    c.sched.age_limit = IDLE_W'(field(model['h1C8], 0, 16));
    for (int unsigned i = 0; i < 3; i++) c.sched.qos_thr[i] = 4'(field(model['h1CC], 4 * i, 4));
    c.rh.resp = mdn_rh_resp_e'(field(model['h1D0], 0, 2));
    c.rh.prob = 16'(field(model['h1D0], 16, 16));
    c.rh.raa_thr = 10'(field(model['h1D4], 0, 10));
    c.rh.raa_dec = 10'(field(model['h1D4], 16, 10));
    c.ecc.scrub_en = model['h1D8][0];
    c.ecc.scrub_interval = 24'(field(model['h1DC], 0, 24));
    c.ecc.dev_thr = 8'(field(model['h1E0], 0, 8));
    c.pwr.pd_en = model['h1E4][0];
    c.pwr.sr_en = model['h1E4][1];
    c.pwr.pd_idle = 16'(field(model['h1E4], 16, 16));
    c.pwr.sr_idle = 24'(field(model['h1E8], 0, 24));
    return c;
  endfunction

endpackage
