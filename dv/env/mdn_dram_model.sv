package mdn_dram_pkg;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;

  localparam longint NEVER = -64'sd1000000000;
  localparam int unsigned LINE_KEY_W = $bits(mdn_coord_t);

  typedef logic [LINE_KEY_W-1:0] line_key_t;

  // device limits in tCK, taken from the DDR5 data sheet values for the speed bin
  typedef struct {
    int unsigned trcd;
    int unsigned trp;
    int unsigned tras;
    int unsigned trc;
    int unsigned trtp;
    int unsigned twr_pre;
    int unsigned tccd_l;
    int unsigned tccd_l_wr;
    int unsigned tccd_s;
    int unsigned trrd_l;
    int unsigned trrd_s;
    int unsigned twtr_l_rd;
    int unsigned twtr_s_rd;
    int unsigned tfaw;
    int unsigned trtw;
    int unsigned trdrd_rank;
    int unsigned twrwr_rank;
    int unsigned twrrd_rank;
    int unsigned trfc;
    int unsigned trfcsb;
    int unsigned trfm;
    int unsigned trfmsb;
    int unsigned txp;
    int unsigned txs;
    int unsigned tpd;
    int unsigned tmrd;
    int unsigned tmrw;
    int unsigned tzqcal;
    int unsigned tzqlat;
    int unsigned trefi;
  } mdn_dram_tck_t;

  typedef enum int {
    FAULT_NONE,
    FAULT_STUCK,
    FAULT_RANDOM,
    FAULT_WHOLE
  } mdn_fault_e;

  typedef struct {
    mdn_fault_e  kind;
    longint      from_cycle;
    logic [63:0] stuck_mask;
    logic [63:0] stuck_value;
    int unsigned flip_percent;
  } mdn_fault_t;

  typedef struct {
    mdn_cmd_e                cmd;
    logic [MR_PAYLOAD_W-1:0] payload;
    longint                  cycle;
  } mdn_mode_cmd_t;

  // DDR5-4800 16 Gb x4 (CL 40, CWL 38, BL16), tCK 0.4167 ns
  function automatic mdn_dram_tck_t ddr5_4800_tck();
    mdn_dram_tck_t t;
    t.trcd = 40;
    t.trp = 40;
    t.tras = 77;
    t.trc = 117;
    t.trtp = 18;
    t.twr_pre = 38 + 8 + 72;
    t.tccd_l = 12;
    t.tccd_l_wr = 48;
    t.tccd_s = 8;
    t.trrd_l = 12;
    t.trrd_s = 8;
    t.twtr_l_rd = 38 + 8 + 24;
    t.twtr_s_rd = 38 + 8 + 6;
    t.tfaw = 32;
    t.trtw = 40 + 8 + 2 + 2 - 38;
    t.trdrd_rank = 8 + 2;
    t.twrwr_rank = 8 + 2;
    t.twrrd_rank = 10;
    t.trfc = 708;
    t.trfcsb = 312;
    t.trfm = 708;
    t.trfmsb = 312;
    t.txp = 18;
    t.txs = 732;
    t.tpd = 18;
    t.tmrd = 34;
    t.tmrw = 12;
    t.tzqcal = 2400;
    t.tzqlat = 72;
    t.trefi = 9360;
    return t;
  endfunction

  function automatic int unsigned ceil4(int unsigned tck);
    return (tck + 3) / 4;
  endfunction

  // controller cycles for the device limits: column-to-row pairs carry two extra tCK for the slot placement
  function automatic mdn_timing_cfg_t cycles_from_tck(mdn_dram_tck_t t);
    mdn_timing_cfg_t c;
    c = '0;
    c.trcd = TIME_W'(ceil4(t.trcd));
    c.trp = TIME_W'(ceil4(t.trp));
    c.tras = TIME_W'(ceil4(t.tras));
    c.trc = TIME_W'(ceil4(t.trc));
    c.trtp = TIME_W'(ceil4(t.trtp + 2));
    c.twr = TIME_W'(ceil4(t.twr_pre + 2));
    c.tccd_l = TIME_W'(ceil4(t.tccd_l));
    c.tccd_l_wr = TIME_W'(ceil4(t.tccd_l_wr));
    c.tccd_s = TIME_W'(ceil4(t.tccd_s));
    c.trrd_l = TIME_W'(ceil4(t.trrd_l));
    c.trrd_s = TIME_W'(ceil4(t.trrd_s));
    c.twtr_l = TIME_W'(ceil4(t.twtr_l_rd));
    c.twtr_s = TIME_W'(ceil4(t.twtr_s_rd));
    c.tfaw = TIME_W'(ceil4(t.tfaw));
    c.trtw = TIME_W'(ceil4(t.trtw));
    c.trdrd_rank = TIME_W'(ceil4(t.trdrd_rank));
    c.twrwr_rank = TIME_W'(ceil4(t.twrwr_rank));
    c.twrrd_rank = TIME_W'(ceil4(t.twrrd_rank));
    c.trfc = TLONG_W'(ceil4(t.trfc));
    c.trfcsb = TLONG_W'(ceil4(t.trfcsb));
    c.trfm = TLONG_W'(ceil4(t.trfm));
    c.trfmsb = TLONG_W'(ceil4(t.trfmsb));
    c.txp = TIME_W'(ceil4(t.txp));
    c.txs = TLONG_W'(ceil4(t.txs));
    c.tpd = TIME_W'(ceil4(t.tpd));
    c.tmrd = TIME_W'(ceil4(t.tmrd));
    c.tmrw = TIME_W'(ceil4(t.tmrw));
    c.tzqcal = TLONG_W'(ceil4(t.tzqcal));
    c.tzqlat = TIME_W'(ceil4(t.tzqlat));
    c.trefi = TLONG_W'(t.trefi / 4);
    c.twl = TIME_W'(10);
    c.trl = TIME_W'(10);
    c.trd_timeout = RD_TIMEOUT_W'(512);
    return c;
  endfunction

  function automatic longint max_long(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic bit is_row_class(mdn_cmd_e cmd);
    return !(cmd inside {CMD_NOP, CMD_RD, CMD_RDA, CMD_WR, CMD_WRA});
  endfunction

  function automatic bit is_column(mdn_cmd_e cmd);
    return cmd inside {CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
  endfunction

  // GF(2^8) with x^8+x^4+x^3+x^2+1
  function automatic logic [7:0] gf_mul(logic [7:0] a, logic [7:0] b);
    logic [7:0] product = '0;
    logic [7:0] x = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product ^= x;
      x = x[7] ? ((x << 1) ^ 8'h1d) : (x << 1);
    end
    return product;
  endfunction

  function automatic logic [7:0] gf_pow2(int unsigned power);
    logic [7:0] value = 8'h01;
    for (int unsigned i = 0; i < power; i++) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  // device d is the coefficient of x^(9-d)
  function automatic logic [15:0] syndromes(logic [NUM_DEV-1:0][7:0] symbols);
    logic [7:0] s1 = '0;
    logic [7:0] s2 = '0;
    for (int d = 0; d < NUM_DEV; d++) begin
      s1 ^= gf_mul(symbols[d], gf_pow2(9 - d));
      s2 ^= gf_mul(symbols[d], gf_pow2(2 * (9 - d)));
    end
    return {s2, s1};
  endfunction

  // systematic encoder: remainder of m(x) x^2 by (x - a)(x - a^2)
  function automatic logic [15:0] check_symbols(logic [NUM_DATA_DEV-1:0][7:0] message);
    logic [7:0] g1;
    logic [7:0] g0;
    logic [7:0] r1 = '0;
    logic [7:0] r0 = '0;
    logic [7:0] feedback;
    g1 = gf_pow2(1) ^ gf_pow2(2);
    g0 = gf_pow2(3);
    for (int d = 0; d < NUM_DATA_DEV; d++) begin
      feedback = message[d] ^ r1;
      r1 = r0 ^ gf_mul(feedback, g1);
      r0 = gf_mul(feedback, g0);
    end
    return {r1, r0};
  endfunction

  // a line as the PHY carries it, with check symbols or the poison pattern
  function automatic logic [1:0][PHY_DATA_W-1:0] encode_halves(logic [LINE_BITS-1:0] line, bit poison = 0);
    logic [1:0][PHY_DATA_W-1:0] halves;
    logic [NUM_DATA_DEV-1:0][7:0] message;
    logic [15:0] check;
    logic [NUM_DEV-1:0][63:0] device;
    for (int beat = 0; beat < 16; beat++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) device[d][4*beat+:4] = line[32*beat+4*d+:4];
    end
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) message[d] = {device[d][4*(2*k+1)+:4], device[d][4*(2*k)+:4]};
      check = check_symbols(message);
      if (poison) check = ~check;
      {device[8][4*(2*k+1)+:4], device[8][4*(2*k)+:4]} = check[15:8];
      {device[9][4*(2*k+1)+:4], device[9][4*(2*k)+:4]} = check[7:0];
    end
    for (int d = 0; d < NUM_DEV; d++) begin
      for (int beat = 0; beat < 16; beat++) halves[beat/8][40*(beat%8)+4*d+:4] = device[d][4*beat+:4];
    end
    return halves;
  endfunction

  function automatic logic [LINE_BITS-1:0] data_of_halves(logic [1:0][PHY_DATA_W-1:0] halves);
    logic [LINE_BITS-1:0] line;
    for (int beat = 0; beat < 16; beat++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) line[32*beat+4*d+:4] = halves[beat/8][40*(beat%8)+4*d+:4];
    end
    return line;
  endfunction

  class mdn_dram_model;
    int unsigned     subch;
    mdn_timing_cfg_t cfg;
    mdn_dram_tck_t   dev_tck;
    bit              refresh_check;
    bit              sb_mode;
    int              ref_limit;
    bit              check_codewords;
    bit              zero_unwritten;
    int              ranks_in_use;
    bit              init_phase;
    mdn_mode_cmd_t   expected_modes[$];
    int unsigned     expected_ranks[$];
    int unsigned     expected_gaps[$];
    int unsigned     modes_seen;
    longint          last_mode_cycle;
    bit              mode_list_set;
    logic [7:0]      zq_start_op;
    logic [7:0]      zq_latch_op;

    // bank state
    bit          bank_open[NUM_RANKS][NUM_BG][NUM_BA];
    int unsigned bank_row[NUM_RANKS][NUM_BG][NUM_BA];

    // last command stamps in tCK (4 * cycle + slot)
    longint act_bank[NUM_RANKS][NUM_BG][NUM_BA];
    longint pre_bank[NUM_RANKS][NUM_BG][NUM_BA];
    longint rd_bank[NUM_RANKS][NUM_BG][NUM_BA];
    longint wr_bank[NUM_RANKS][NUM_BG][NUM_BA];
    int     autopre_bank[NUM_RANKS][NUM_BG][NUM_BA];
    longint autopre_at[NUM_RANKS][NUM_BG][NUM_BA];
    longint autopre_cycle[NUM_RANKS][NUM_BG][NUM_BA];
    longint act_group[NUM_RANKS][NUM_BG];
    longint rd_group[NUM_RANKS][NUM_BG];
    longint wr_group[NUM_RANKS][NUM_BG];
    longint act_rank[NUM_RANKS];
    longint rd_rank[NUM_RANKS];
    longint wr_rank[NUM_RANKS];
    longint faw_rank[NUM_RANKS][$];
    longint refab_rank[NUM_RANKS];
    longint refsb_rank[NUM_RANKS][NUM_BA];
    longint rfmab_rank[NUM_RANKS];
    longint rfmsb_rank[NUM_RANKS][NUM_BA];
    longint pde_rank[NUM_RANKS];
    longint pdx_rank[NUM_RANKS];
    longint sre_rank[NUM_RANKS];
    longint srx_rank[NUM_RANKS];
    longint mrw_rank[NUM_RANKS];
    longint mode_rank[NUM_RANKS];
    longint refsb_any_rank[NUM_RANKS];
    longint rfmsb_any_rank[NUM_RANKS];
    longint col_group[NUM_RANKS][NUM_BG];
    longint col_rank[NUM_RANKS];
    longint zq_start_rank[NUM_RANKS];
    longint zq_latch_rank[NUM_RANKS];
    longint rd_bus;
    longint wr_bus;
    bit     power_down[NUM_RANKS];
    bit     self_refresh[NUM_RANKS];

    // refresh accounting
    longint      refresh_from_cycle;
    int          debt[NUM_RANKS];
    int unsigned sb_count[NUM_RANKS][NUM_BA];
    longint      interval_count[NUM_RANKS];
    int unsigned refresh_count[NUM_RANKS];

    // device contents, one sparse array per device
    logic [63:0] store[NUM_DEV][line_key_t];
    bit          poisoned[line_key_t];

    mdn_fault_t    faults[NUM_RANKS][NUM_DEV];
    mdn_mode_cmd_t mode_log[NUM_RANKS][$];

    int unsigned command_count[mdn_cmd_e];
    int unsigned reads_corrupted;
    int unsigned last_read_bad_devices;

    function new(int unsigned subch_index);
      subch = subch_index;
      dev_tck = ddr5_4800_tck();
      cfg = cycles_from_tck(dev_tck);
      refresh_check = 0;
      sb_mode = 0;
      ref_limit = 4;
      check_codewords = 1;
      zero_unwritten = 1;
      ranks_in_use = NUM_RANKS;
      zq_start_op = 8'h05;
      zq_latch_op = 8'h04;
      foreach (faults[r, d]) faults[r][d].kind = FAULT_NONE;
      power_on();
    endfunction

    // DRAM reset: bank state and timing history are lost, contents are kept
    function void power_on();
      foreach (bank_open[r, g, b]) begin
        bank_open[r][g][b] = 0;
        bank_row[r][g][b] = 0;
        act_bank[r][g][b] = NEVER;
        pre_bank[r][g][b] = NEVER;
        rd_bank[r][g][b] = NEVER;
        wr_bank[r][g][b] = NEVER;
        autopre_bank[r][g][b] = 0;
        autopre_at[r][g][b] = NEVER;
        autopre_cycle[r][g][b] = NEVER;
      end
      foreach (act_group[r, g]) begin
        act_group[r][g] = NEVER;
        rd_group[r][g] = NEVER;
        wr_group[r][g] = NEVER;
      end
      for (int r = 0; r < NUM_RANKS; r++) begin
        act_rank[r] = NEVER;
        rd_rank[r] = NEVER;
        wr_rank[r] = NEVER;
        faw_rank[r].delete();
        refab_rank[r] = NEVER;
        rfmab_rank[r] = NEVER;
        for (int b = 0; b < NUM_BA; b++) begin
          refsb_rank[r][b] = NEVER;
          rfmsb_rank[r][b] = NEVER;
        end
        pde_rank[r] = NEVER;
        pdx_rank[r] = NEVER;
        sre_rank[r] = NEVER;
        srx_rank[r] = NEVER;
        mrw_rank[r] = NEVER;
        mode_rank[r] = NEVER;
        refsb_any_rank[r] = NEVER;
        rfmsb_any_rank[r] = NEVER;
        col_rank[r] = NEVER;
        for (int g = 0; g < NUM_BG; g++) col_group[r][g] = NEVER;
        zq_start_rank[r] = NEVER;
        zq_latch_rank[r] = NEVER;
        power_down[r] = 0;
        self_refresh[r] = 0;
        debt[r] = 0;
        interval_count[r] = 0;
        for (int b = 0; b < NUM_BA; b++) sb_count[r][b] = 0;
        refresh_count[r] = 0;
        mode_log[r].delete();
      end
      rd_bus = NEVER;
      wr_bus = NEVER;
      init_phase = 1;
      modes_seen = 0;
    endfunction

    // the init sequence as the register programming asks for it, in issue order over both ranks
    function void set_mode_list(mdn_mrw_entry_t entries[$], int unsigned count, bit zq_en, int unsigned ranks);
      expected_modes.delete();
      expected_ranks.delete();
      expected_gaps.delete();
      for (int unsigned r = 0; r < ranks; r++) begin
        int unsigned gap = 0;
        for (int unsigned i = 0; i < count && i < entries.size(); i++) begin
          if (entries[i].kind == MRW_KIND_END) break;
          if (entries[i].kind == MRW_KIND_WAIT) begin
            gap += entries[i].payload;
            continue;
          end
          expected_modes.push_back('{cmd: entries[i].kind == MRW_KIND_MRW ? CMD_MRW : CMD_MPC,
                                     payload: entries[i].payload, cycle: 0});
          expected_ranks.push_back(r);
          expected_gaps.push_back(gap);
          gap = 0;
        end
      end
      if (zq_en) begin
        for (int unsigned r = 0; r < ranks; r++) begin
          expected_modes.push_back('{cmd: CMD_MPC, payload: 16'h0005, cycle: 0});
          expected_ranks.push_back(r);
          expected_gaps.push_back(r == 0 ? 0 : cfg.tzqlat);
          expected_modes.push_back('{cmd: CMD_MPC, payload: 16'h0004, cycle: 0});
          expected_ranks.push_back(r);
          expected_gaps.push_back(cfg.tzqcal);
        end
      end
      ranks_in_use = ranks;
      mode_list_set = 1;
      modes_seen = 0;
    endfunction

    function void check_mode_command(longint cycle, int r, mdn_slot_t s);
      int unsigned i = modes_seen;
      if (!mode_list_set) return;
      if (i >= expected_modes.size()) begin
        fail($sformatf("dram: subch %0d %s to rank %0d at cycle %0d after the init list has ended", subch,
                       s.cmd.name(), r, cycle));
        return;
      end
      if (expected_modes[i].cmd != s.cmd || expected_modes[i].payload != s.payload || expected_ranks[i] != r) begin
        fail($sformatf("dram: subch %0d init command %0d at cycle %0d is %s %04h to rank %0d, expected %s %04h to rank %0d",
                       subch, i, cycle, s.cmd.name(), s.payload, r, expected_modes[i].cmd.name(),
                       expected_modes[i].payload, expected_ranks[i]));
      end
      if (i > 0 && cycle - last_mode_cycle < longint'(expected_gaps[i])) begin
        fail($sformatf("dram: subch %0d init command %0d at cycle %0d only %0d cycles after the previous one, needs %0d",
                       subch, i, cycle, cycle - last_mode_cycle, expected_gaps[i]));
      end
      last_mode_cycle = cycle;
      modes_seen++;
      if (modes_seen == expected_modes.size()) init_phase = 0;
    endfunction

    function bit init_list_done();
      return mode_list_set && modes_seen == expected_modes.size();
    endfunction

    function void start_refresh_check(longint cycle, bit same_bank, int limit);
      refresh_check = 1;
      sb_mode = same_bank;
      ref_limit = limit;
      refresh_from_cycle = cycle;
      for (int r = 0; r < NUM_RANKS; r++) begin
        debt[r] = 0;
        interval_count[r] = 0;
        for (int b = 0; b < NUM_BA; b++) sb_count[r][b] = 0;
      end
    endfunction

    function string where(int r, int g, int b);
      return $sformatf("subch %0d rank %0d bg %0d bank %0d", subch, r, g, b);
    endfunction

    function void need(string name, string place, longint earlier, longint now, int unsigned cycles,
                       int unsigned tck);
      longint cycle_gap;
      if (earlier == NEVER) return;
      cycle_gap = (now >>> 2) - (earlier >>> 2);
      if (cycle_gap < longint'(cycles)) begin
        fail($sformatf("dram: %s violated at cycle %0d (%s): %0d cycles after the earlier command, programmed %0d",
                       name, now >>> 2, place, cycle_gap, cycles));
      end else if (now - earlier < longint'(tck)) begin
        fail($sformatf("dram: %s violated at cycle %0d slot %0d (%s): %0d tCK apart, device needs %0d",
                       name, now >>> 2, now & 3, place, now - earlier, tck));
      end
    endfunction

    // closing of one bank: explicit PRE or the end of an auto-precharge
    function void check_closed_since(int r, int g, int b, longint now, string name);
      need({"tRP before ", name}, where(r, g, b), pre_bank[r][g][b], now, cfg.trp, dev_tck.trp);
      // an auto-precharge takes effect at the later of its column command plus tRTP or tWR and the ACT plus tRAS
      if (autopre_bank[r][g][b] != 0) begin
        longint gap = (now >>> 2) - autopre_cycle[r][g][b];
        if (gap < longint'(cfg.trp)) begin
          fail($sformatf("dram: tRP after auto-precharge violated at cycle %0d (%s, %s): %0d cycles, programmed %0d",
                         now >>> 2, where(r, g, b), name, gap, cfg.trp));
        end else if (now - autopre_at[r][g][b] < longint'(dev_tck.trp)) begin
          fail($sformatf("dram: tRP after auto-precharge violated at cycle %0d (%s, %s): device needs %0d tCK",
                         now >>> 2, where(r, g, b), name, dev_tck.trp));
        end
      end
    endfunction

    function void check_rank_busy(int r, longint now, mdn_cmd_e cmd);
      string name = cmd.name();
      string place = $sformatf("subch %0d rank %0d %s", subch, r, name);
      need("tRFC", place, refab_rank[r], now, cfg.trfc, dev_tck.trfc);
      need("tRFM", place, rfmab_rank[r], now, cfg.trfm, dev_tck.trfm);
      need("tXP", place, pdx_rank[r], now, cfg.txp, dev_tck.txp);
      need("tXS", place, srx_rank[r], now, cfg.txs, dev_tck.txs);
      need("tZQLAT", place, zq_latch_rank[r], now, cfg.tzqlat, dev_tck.tzqlat);
      if (cmd != CMD_MRW) need("tMRD", place, mode_rank[r], now, cfg.tmrd, dev_tck.tmrd);
    endfunction

    function void check_bank_index_busy(int r, int b, longint now, string name);
      string place = $sformatf("subch %0d rank %0d bank index %0d %s", subch, r, b, name);
      need("tRFCsb", place, refsb_rank[r][b], now, cfg.trfcsb, dev_tck.trfcsb);
      need("tRFMsb", place, rfmsb_rank[r][b], now, cfg.trfmsb, dev_tck.trfmsb);
    endfunction

    // refresh debt, advanced once per cycle by the PHY model; the interval count stops in self-refresh
    function void tick(longint cycle);
      if (!refresh_check) return;
      for (int r = 0; r < ranks_in_use; r++) begin
        if (self_refresh[r]) continue;
        interval_count[r]++;
        if (interval_count[r] < longint'(cfg.trefi)) continue;
        interval_count[r] = 0;
        raise_debt(r, cycle);
      end
    endfunction

    // the model starts counting a few cycles after the controller, so its debt is never above the controller's
    function void raise_debt(int r, longint cycle);
      begin
        debt[r]++;
        if (debt[r] > ref_limit) begin
          fail($sformatf("dram: subch %0d rank %0d refresh postponed beyond the limit of %0d at cycle %0d (debt %0d)",
                         subch, r, ref_limit, cycle, debt[r]));
        end
      end
    endfunction

    function void pay_refresh(int r, longint cycle);
      if (!refresh_check) return;
      debt[r]--;
      refresh_count[r]++;
      if (debt[r] < -(ref_limit + 1)) begin
        fail($sformatf("dram: subch %0d rank %0d refresh pulled in beyond the limit of %0d at cycle %0d (debt %0d)",
                       subch, r, ref_limit, cycle, debt[r]));
      end
    endfunction

    function void check_all_closed(int r, longint now, string name);
      for (int g = 0; g < NUM_BG; g++) begin
        for (int b = 0; b < NUM_BA; b++) begin
          if (bank_open[r][g][b]) begin
            fail($sformatf("dram: %s at cycle %0d with %s open", name, now >>> 2, where(r, g, b)));
          end
          check_closed_since(r, g, b, now, name);
        end
      end
    endfunction

    function void check_index_closed(int r, int b, longint now, string name);
      for (int g = 0; g < NUM_BG; g++) begin
        if (bank_open[r][g][b]) begin
          fail($sformatf("dram: %s at cycle %0d with %s open", name, now >>> 2, where(r, g, b)));
        end
        check_closed_since(r, g, b, now, name);
      end
    endfunction

    function void close_bank(int r, int g, int b, longint now);
      if (bank_open[r][g][b]) begin
        need("tRAS", where(r, g, b), act_bank[r][g][b], now, cfg.tras, dev_tck.tras);
        need("tRTP", where(r, g, b), rd_bank[r][g][b], now, cfg.trtp, dev_tck.trtp);
        need("tWR", where(r, g, b), wr_bank[r][g][b], now, cfg.twr, dev_tck.twr_pre);
        pre_bank[r][g][b] = now;
        autopre_bank[r][g][b] = 0;
      end
      bank_open[r][g][b] = 0;
    endfunction

    // one command slot, called in slot order for every cycle
    function void command(longint cycle, int slot, mdn_slot_t s);
      longint now = 4 * cycle + slot;
      int r = int'(s.rank);
      int g = int'(s.bg);
      int b = int'(s.bank);
      string name = s.cmd.name().substr(4, s.cmd.name().len() - 1);
      bit all_done;

      if (s.cmd == CMD_NOP) begin
        if (s != '0) fail($sformatf("dram: subch %0d cycle %0d slot %0d: empty slot with nonzero fields", subch,
                                    cycle, slot));
        return;
      end
      if (slot != ROW_SLOT && slot != COL_SLOT) begin
        fail($sformatf("dram: subch %0d cycle %0d: %s in slot %0d", subch, cycle, name, slot));
        return;
      end
      if (is_column(s.cmd) && slot != COL_SLOT) begin
        fail($sformatf("dram: subch %0d cycle %0d: column command %s in slot %0d", subch, cycle, name, slot));
      end
      if (is_row_class(s.cmd) && slot != ROW_SLOT) begin
        fail($sformatf("dram: subch %0d cycle %0d: row command %s in slot %0d", subch, cycle, name, slot));
      end
      if (r >= NUM_RANKS) begin
        fail($sformatf("dram: subch %0d cycle %0d: %s to rank %0d", subch, cycle, name, r));
        return;
      end
      if (command_count.exists(s.cmd)) command_count[s.cmd]++;
      else command_count[s.cmd] = 1;

      // power states
      if (self_refresh[r] && s.cmd != CMD_SRX) begin
        fail($sformatf("dram: subch %0d cycle %0d: %s to rank %0d in self-refresh", subch, cycle, name, r));
      end
      if (power_down[r] && s.cmd != CMD_PDX) begin
        fail($sformatf("dram: subch %0d cycle %0d: %s to rank %0d in power-down", subch, cycle, name, r));
      end
      if (!(s.cmd inside {CMD_PDX, CMD_SRX})) check_rank_busy(r, now, s.cmd);
      if (init_phase && !(s.cmd inside {CMD_MRW, CMD_MPC})) begin
        if (mode_list_set) fail($sformatf("dram: subch %0d %s at cycle %0d during the init sequence", subch, name,
                                          cycle));
        init_phase = 0;
      end
      if (s.cmd inside {CMD_MRW, CMD_MPC}) begin
        check_all_closed(r, now, name);
        if (init_phase) check_mode_command(cycle, r, s);
      end

      case (s.cmd)
        CMD_ACT: begin
          if (bank_open[r][g][b]) fail($sformatf("dram: ACT at cycle %0d to open %s (row %0h)", cycle,
                                                 where(r, g, b), bank_row[r][g][b]));
          check_closed_since(r, g, b, now, "ACT");
          check_bank_index_busy(r, b, now, "ACT");
          need("tRC", where(r, g, b), act_bank[r][g][b], now, cfg.trc, dev_tck.trc);
          need("tRRD_L", where(r, g, b), act_group[r][g], now, cfg.trrd_l, dev_tck.trrd_l);
          need("tRRD_S", where(r, g, b), act_rank[r], now, cfg.trrd_s, dev_tck.trrd_s);
          if (faw_rank[r].size() == 4) need("tFAW", where(r, g, b), faw_rank[r][0], now, cfg.tfaw, dev_tck.tfaw);
          bank_open[r][g][b] = 1;
          bank_row[r][g][b] = int'(s.row);
          act_bank[r][g][b] = now;
          act_group[r][g] = now;
          act_rank[r] = now;
          faw_rank[r].push_back(now);
          if (faw_rank[r].size() > 4) void'(faw_rank[r].pop_front());
        end
        CMD_PREPB: close_bank(r, g, b, now);
        CMD_PREAB: begin
          for (int gg = 0; gg < NUM_BG; gg++) begin
            for (int bb = 0; bb < NUM_BA; bb++) close_bank(r, gg, bb, now);
          end
        end
        CMD_PRESB: for (int gg = 0; gg < NUM_BG; gg++) close_bank(r, gg, b, now);
        CMD_REFAB, CMD_RFMAB: begin
          check_all_closed(r, now, name);
          for (int bb = 0; bb < NUM_BA; bb++) check_bank_index_busy(r, bb, now, name);
          if (s.cmd == CMD_REFAB) begin
            refab_rank[r] = now;
            if (sb_mode && refresh_check) fail($sformatf("dram: REFab at cycle %0d in same-bank mode", cycle));
            pay_refresh(r, cycle);
          end else begin
            rfmab_rank[r] = now;
          end
        end
        CMD_REFSB, CMD_RFMSB: begin
          check_index_closed(r, b, now, name);
          check_bank_index_busy(r, b, now, name);
          need("tRFCsb to the next same-bank command", $sformatf("subch %0d rank %0d", subch, r),
               refsb_any_rank[r], now, cfg.trfcsb, dev_tck.trfcsb);
          need("tRFMsb to the next same-bank command", $sformatf("subch %0d rank %0d", subch, r),
               rfmsb_any_rank[r], now, cfg.trfmsb, dev_tck.trfmsb);
          if (s.cmd == CMD_REFSB) begin
            refsb_rank[r][b] = now;
            refsb_any_rank[r] = now;
            if (refresh_check) begin
              if (!sb_mode) fail($sformatf("dram: REFsb at cycle %0d in all-bank mode", cycle));
              all_done = 1;
              sb_count[r][b]++;
              for (int bb = 0; bb < NUM_BA; bb++) if (sb_count[r][bb] == 0) all_done = 0;
              if (all_done) begin
                for (int bb = 0; bb < NUM_BA; bb++) sb_count[r][bb]--;
                pay_refresh(r, cycle);
              end
            end
          end else begin
            rfmsb_rank[r][b] = now;
            rfmsb_any_rank[r] = now;
          end
        end
        CMD_RD, CMD_RDA, CMD_WR, CMD_WRA: column(cycle, now, s);
        CMD_MRW: begin
          need("tMRW", $sformatf("subch %0d rank %0d", subch, r), mrw_rank[r], now, cfg.tmrw, dev_tck.tmrw);
          mrw_rank[r] = now;
          mode_rank[r] = now;
          mode_log[r].push_back('{cmd: s.cmd, payload: s.payload, cycle: cycle});
        end
        CMD_MPC: begin
          mode_log[r].push_back('{cmd: s.cmd, payload: s.payload, cycle: cycle});
          mode_rank[r] = now;
          if (s.payload[7:0] == zq_start_op) begin
            zq_start_rank[r] = now;
          end else if (s.payload[7:0] == zq_latch_op) begin
            need("tZQCAL", $sformatf("subch %0d rank %0d", subch, r), zq_start_rank[r], now, cfg.tzqcal,
                 dev_tck.tzqcal);
            zq_latch_rank[r] = now;
          end
        end
        CMD_MRR: mode_log[r].push_back('{cmd: s.cmd, payload: s.payload, cycle: cycle});
        CMD_PDE: begin
          power_down[r] = 1;
          pde_rank[r] = now;
        end
        CMD_PDX: begin
          if (!power_down[r]) fail($sformatf("dram: PDX at cycle %0d to rank %0d not in power-down", cycle, r));
          need("tPD", $sformatf("subch %0d rank %0d", subch, r), pde_rank[r], now, cfg.tpd, dev_tck.tpd);
          power_down[r] = 0;
          pdx_rank[r] = now;
        end
        CMD_SRE: begin
          check_all_closed(r, now, "SRE");
          if (refresh_check && debt[r] > 0) begin
            fail($sformatf("dram: SRE at cycle %0d on rank %0d with refresh debt %0d", cycle, r, debt[r]));
          end
          self_refresh[r] = 1;
          sre_rank[r] = now;
        end
        CMD_SRX: begin
          if (!self_refresh[r]) fail($sformatf("dram: SRX at cycle %0d to rank %0d not in self-refresh", cycle, r));
          if (refresh_check) raise_debt(r, cycle);
          need("tPD", $sformatf("subch %0d rank %0d", subch, r), sre_rank[r], now, cfg.tpd, dev_tck.tpd);
          self_refresh[r] = 0;
          srx_rank[r] = now;
        end
        default: fail($sformatf("dram: subch %0d cycle %0d: unknown command %0d", subch, cycle, s.cmd));
      endcase
    endfunction

    function void column(longint cycle, longint now, mdn_slot_t s);
      int r = int'(s.rank);
      int g = int'(s.bg);
      int b = int'(s.bank);
      bit read = s.cmd inside {CMD_RD, CMD_RDA};
      string place = where(r, g, b);

      if (s.col[3:0] != '0) fail($sformatf("dram: %s at cycle %0d with column %0h not burst aligned", s.cmd.name(),
                                          cycle, s.col));
      if (!bank_open[r][g][b]) begin
        fail($sformatf("dram: %s at cycle %0d to closed %s", s.cmd.name(), cycle, place));
        return;
      end
      if (int'(s.row) != bank_row[r][g][b]) begin
        fail($sformatf("dram: %s at cycle %0d to %s names row %0h, open row is %0h", s.cmd.name(), cycle,
                       place, s.row, bank_row[r][g][b]));
      end
      need("tRCD", place, act_bank[r][g][b], now, cfg.trcd, dev_tck.trcd);
      need("tCCD_L", place, col_group[r][g], now, cfg.tccd_l, dev_tck.tccd_l);
      need("tCCD_S", place, col_rank[r], now, cfg.tccd_s, dev_tck.tccd_s);
      col_group[r][g] = now;
      col_rank[r] = now;
      if (read) begin
        need("tWTR_L", place, wr_group[r][g], now, cfg.twtr_l, dev_tck.twtr_l_rd);
        need("tWTR_S", place, wr_rank[r], now, cfg.twtr_s, dev_tck.twtr_s_rd);
        for (int other = 0; other < NUM_RANKS; other++) begin
          if (other == r) continue;
          need("read-to-read rank switch", place, rd_rank[other], now, cfg.trdrd_rank, dev_tck.trdrd_rank);
          need("write-to-read rank switch", place, wr_rank[other], now, cfg.twrrd_rank, dev_tck.twrrd_rank);
        end
        rd_bank[r][g][b] = now;
        rd_group[r][g] = now;
        rd_rank[r] = now;
        rd_bus = now;
      end else begin
        need("tCCD_L_WR", place, wr_group[r][g], now, cfg.tccd_l_wr, dev_tck.tccd_l_wr);
        need("tRTW", place, rd_bus, now, cfg.trtw, dev_tck.trtw);
        for (int other = 0; other < NUM_RANKS; other++) begin
          if (other == r) continue;
          need("write-to-write rank switch", place, wr_rank[other], now, cfg.twrwr_rank, dev_tck.twrwr_rank);
        end
        wr_bank[r][g][b] = now;
        wr_group[r][g] = now;
        wr_rank[r] = now;
        wr_bus = now;
      end
      if (s.cmd inside {CMD_RDA, CMD_WRA}) begin
        bank_open[r][g][b] = 0;
        autopre_bank[r][g][b] = read ? 1 : 2;
        autopre_cycle[r][g][b] = max_long((now >>> 2) + longint'(read ? cfg.trtp : cfg.twr),
                                          (act_bank[r][g][b] >>> 2) + longint'(cfg.tras));
        autopre_at[r][g][b] = max_long(now + longint'(read ? dev_tck.trtp : dev_tck.twr_pre),
                                       act_bank[r][g][b] + longint'(dev_tck.tras));
      end
    endfunction

    function line_key_t key_of(int r, int g, int b, int unsigned row, int unsigned col);
      mdn_coord_t coord;
      coord.rank = RANK_W'(r);
      coord.bg = BG_W'(g);
      coord.bank = BA_W'(b);
      coord.row = ROW_W'(row);
      coord.col = COL_W'(col);
      return line_key_t'(coord);
    endfunction

    // device nibbles of one burst, beats 0-15, from the two PHY halves
    function void write_line(longint cycle, line_key_t key, logic [1:0][PHY_DATA_W-1:0] halves);
      logic [NUM_DEV-1:0][63:0] device;
      for (int d = 0; d < NUM_DEV; d++) begin
        for (int beat = 0; beat < 16; beat++) begin
          device[d][4*beat+:4] = halves[beat/8][40*(beat%8)+4*d+:4];
        end
        store[d][key] = device[d];
      end
      if (check_codewords) classify_write(cycle, key, device);
    endfunction

    function void classify_write(longint cycle, line_key_t key, logic [NUM_DEV-1:0][63:0] device);
      bit clean = 1;
      bit poison = 1;
      logic [NUM_DEV-1:0][7:0] symbols;
      for (int k = 0; k < NUM_CW; k++) begin
        for (int d = 0; d < NUM_DEV; d++) symbols[d] = {device[d][4*(2*k+1)+:4], device[d][4*(2*k)+:4]};
        if (syndromes(symbols) != '0) clean = 0;
        symbols[8] = ~symbols[8];
        symbols[9] = ~symbols[9];
        if (syndromes(symbols) != '0) poison = 0;
      end
      if (clean) begin
        if (poisoned.exists(key)) poisoned.delete(key);
      end else if (poison) begin
        poisoned[key] = 1;
      end else begin
        fail($sformatf("dram: subch %0d write at cycle %0d to line %0h has check symbols that are neither the code nor the poison pattern",
                       subch, cycle, key));
      end
    endfunction

    function logic [1:0][PHY_DATA_W-1:0] read_line(longint cycle, line_key_t key);
      logic [1:0][PHY_DATA_W-1:0] halves;
      logic [63:0] clean_value;
      logic [63:0] value;
      mdn_coord_t coord = mdn_coord_t'(key);
      int r = int'(coord.rank);
      last_read_bad_devices = 0;
      for (int d = 0; d < NUM_DEV; d++) begin
        if (store[d].exists(key)) clean_value = store[d][key];
        else clean_value = zero_unwritten ? '0 : 64'($urandom) << 32 | 64'($urandom);
        value = apply_fault(cycle, r, d, clean_value);
        if (value != clean_value) last_read_bad_devices++;
        for (int beat = 0; beat < 16; beat++) halves[beat/8][40*(beat%8)+4*d+:4] = value[4*beat+:4];
      end
      if (last_read_bad_devices != 0) reads_corrupted++;
      return halves;
    endfunction

    function logic [63:0] apply_fault(longint cycle, int r, int d, logic [63:0] value);
      mdn_fault_t f = faults[r][d];
      logic [63:0] result = value;
      if (f.kind == FAULT_NONE || cycle < f.from_cycle) return value;
      case (f.kind)
        FAULT_STUCK: result = (value & ~f.stuck_mask) | (f.stuck_value & f.stuck_mask);
        FAULT_RANDOM: begin
          int unsigned position = $urandom % 64;
          if (chance(f.flip_percent)) result[position] = ~result[position];
        end
        FAULT_WHOLE: for (int beat = 0; beat < 16; beat++) result[4*beat+:4] ^= 4'(1 + $urandom % 15);
        default: ;
      endcase
      return result;
    endfunction

    function void inject(int r, int d, mdn_fault_e kind, longint from_cycle, logic [63:0] mask = '1,
                         logic [63:0] value = '0, int unsigned percent = 100);
      faults[r][d].kind = kind;
      faults[r][d].from_cycle = from_cycle;
      faults[r][d].stuck_mask = mask;
      faults[r][d].stuck_value = value;
      faults[r][d].flip_percent = percent;
    endfunction

    function void clear_faults();
      foreach (faults[r, d]) faults[r][d].kind = FAULT_NONE;
    endfunction

    // line contents as stored, for backdoor checks
    function logic [LINE_BITS-1:0] peek_line(line_key_t key);
      logic [LINE_BITS-1:0] line;
      for (int beat = 0; beat < 16; beat++) begin
        for (int d = 0; d < NUM_DATA_DEV; d++) begin
          line[32*beat+4*d+:4] = store[d].exists(key) ? store[d][key][4*beat+:4] : 4'h0;
        end
      end
      return line;
    endfunction

    function void poke_line(line_key_t key, logic [LINE_BITS-1:0] line, bit poison = 0);
      logic [1:0][PHY_DATA_W-1:0] halves = encode_halves(line, poison);
      for (int d = 0; d < NUM_DEV; d++) begin
        for (int beat = 0; beat < 16; beat++) store[d][key][4*beat+:4] = halves[beat/8][40*(beat%8)+4*d+:4];
      end
    endfunction

  endclass

  class mdn_phy_model;
    virtual mdn_dfi_if vif;
    mdn_dram_model     dram;
    int unsigned       subch;

    // knobs
    int unsigned rd_delay;
    int unsigned gap_percent;
    int unsigned gap_max;
    int unsigned init_delay;
    int unsigned lp_delay;
    int unsigned ctrlupd_delay;
    int unsigned phyupd_interval;
    int unsigned phyupd_length;

    longint cycle;
    bit     check_enable;

    typedef struct {
      longint                     due;
      line_key_t                  key;
      logic [1:0][PHY_DATA_W-1:0] data;
    } burst_t;

    burst_t write_queue[$];
    burst_t enable_queue[$];
    burst_t return_queue[$];
    logic [PHY_DATA_W-1:0] write_half;

    longint next_free;
    int     return_half;
    longint return_at;
    bit     init_busy;
    longint init_done_at;
    bit     previous_init_start;
    logic   previous_phyupd_req;
    logic   previous_lp_req;
    bit     previous_reset_n;
    int unsigned reads_returned;
    int unsigned writes_taken;

    function new(virtual mdn_dfi_if dfi, int unsigned subch_index);
      vif = dfi;
      subch = subch_index;
      dram = new(subch_index);
      rd_delay = 2;
      gap_percent = 0;
      gap_max = 2;
      init_delay = 20;
      lp_delay = 4;
      ctrlupd_delay = 2;
      phyupd_interval = 0;
      phyupd_length = 8;
      cycle = 0;
      check_enable = 1;
      next_free = 0;
      return_half = 0;
    endfunction

    function void drive_idle();
      vif.rddata_valid = 1'b0;
      vif.rddata = '0;
      vif.init_complete = 1'b0;
      vif.lp_ack = 1'b0;
      vif.ctrlupd_ack = 1'b0;
      vif.phyupd_req = 1'b0;
    endfunction

    task run();
      drive_idle();
      fork
        forever begin
          @(posedge vif.clk);
          sample();
          cycle++;
          @(negedge vif.clk);
          drive();
        end
        handshakes();
      join_none
    endtask

    // outputs of cycle "cycle", seen at the edge that ends it
    function void sample();
      longint command_cycle = cycle;
      dram.tick(command_cycle);

      // outputs settle at the first rising edge of the reset
      if (command_cycle < 2) return;

      if (vif.reset_n !== 1'b1) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (vif.cmd[slot].cmd != CMD_NOP) begin
            fail($sformatf("phy: subch %0d %s at cycle %0d while the DRAM reset is asserted", subch,
                           vif.cmd[slot].cmd.name(), command_cycle));
          end
        end
        if (previous_reset_n === 1'b1) begin
          write_queue.delete();
          enable_queue.delete();
          dram.power_on();
        end
        previous_reset_n = vif.reset_n;
        return;
      end
      if (previous_reset_n !== 1'b1) dram.power_on();
      previous_reset_n = 1'b1;

      if (vif.phyupd_ack === 1'b1 || vif.lp_ack === 1'b1) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (vif.cmd[slot].cmd != CMD_NOP) begin
            fail($sformatf("phy: subch %0d %s at cycle %0d with %s high", subch, vif.cmd[slot].cmd.name(),
                           command_cycle, vif.phyupd_ack === 1'b1 ? "dfi_phyupd_ack" : "dfi_lp_ack"));
          end
        end
      end
      if (vif.ctrlupd_req !== 1'b0) fail($sformatf("phy: subch %0d dfi_ctrlupd_req not low at cycle %0d", subch,
                                                  command_cycle));
      if (vif.phyupd_ack === 1'b1 && vif.phyupd_req !== 1'b1 && previous_phyupd_req !== 1'b1) begin
        fail($sformatf("phy: subch %0d dfi_phyupd_ack high at cycle %0d, later than the cycle after the request fell",
                       subch, command_cycle));
      end
      previous_phyupd_req = vif.phyupd_req;
      if (vif.lp_req === 1'b1 && previous_lp_req !== 1'b1) begin
        for (int r = 0; r < dram.ranks_in_use; r++) begin
          if (!dram.self_refresh[r]) fail($sformatf("phy: subch %0d dfi_lp_req rose at cycle %0d with rank %0d out of self-refresh",
                                                   subch, command_cycle, r));
        end
      end
      previous_lp_req = vif.lp_req;

      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        mdn_slot_t s = vif.cmd[slot];
        if ($isunknown(s)) begin
          fail($sformatf("phy: subch %0d slot %0d unknown at cycle %0d", subch, slot, command_cycle));
          continue;
        end
        dram.command(command_cycle, slot, s);
        if (is_column(s.cmd) && slot == COL_SLOT && s.rank < NUM_RANKS) begin
          int r = int'(s.rank);
          int g = int'(s.bg);
          int b = int'(s.bank);
          burst_t burst;
          burst.key = dram.key_of(r, g, b, dram.bank_row[r][g][b], int'(s.col[DCOL_W-1:4]));
          if (s.cmd inside {CMD_WR, CMD_WRA}) begin
            burst.due = command_cycle + longint'(dram.cfg.twl);
            write_queue.push_back(burst);
          end else begin
            burst.due = command_cycle + longint'(dram.cfg.trl);
            burst.data = dram.read_line(command_cycle, burst.key);
            enable_queue.push_back(burst);
            burst.due += longint'(rd_delay);
            if (burst.due < next_free) burst.due = next_free;
            return_queue.push_back(burst);
            next_free = burst.due + 2;
          end
        end
      end

      // write data window
      if (write_queue.size() != 0 && write_queue[0].due == command_cycle) begin
        if (vif.wrdata_en !== 1'b1) fail($sformatf("phy: subch %0d wrdata_en low at cycle %0d, first data cycle of a WR",
                                               subch, command_cycle));
        write_half = vif.wrdata;
      end else if (write_queue.size() != 0 && write_queue[0].due + 1 == command_cycle) begin
        logic [1:0][PHY_DATA_W-1:0] halves;
        if (vif.wrdata_en !== 1'b1) fail($sformatf("phy: subch %0d wrdata_en low at cycle %0d, second data cycle of a WR",
                                               subch, command_cycle));
        halves[0] = write_half;
        halves[1] = vif.wrdata;
        dram.write_line(command_cycle, write_queue[0].key, halves);
        writes_taken++;
        void'(write_queue.pop_front());
      end else if (vif.wrdata_en === 1'b1 && check_enable) begin
        fail($sformatf("phy: subch %0d wrdata_en high at cycle %0d with no WR due", subch, command_cycle));
      end

      // read enable window
      if (enable_queue.size() != 0 && enable_queue[0].due == command_cycle) begin
        if (vif.rddata_en !== 1'b1) fail($sformatf("phy: subch %0d rddata_en low at cycle %0d, first cycle of a RD",
                                               subch, command_cycle));
      end else if (enable_queue.size() != 0 && enable_queue[0].due + 1 == command_cycle) begin
        void'(enable_queue.pop_front());
        if (vif.rddata_en !== 1'b1) fail($sformatf("phy: subch %0d rddata_en low at cycle %0d, second cycle of a RD",
                                               subch, command_cycle));
      end else if (vif.rddata_en === 1'b1 && check_enable) begin
        fail($sformatf("phy: subch %0d rddata_en high at cycle %0d with no RD due", subch, command_cycle));
      end

      if (write_queue.size() != 0 && write_queue[0].due < command_cycle) begin
        fail($sformatf("phy: subch %0d write data of cycle %0d missed", subch, write_queue[0].due));
        void'(write_queue.pop_front());
      end
    endfunction

    // inputs for cycle "cycle"
    function void drive();
      vif.rddata_valid = 1'b0;
      vif.rddata = 'x;
      if (return_queue.size() != 0 && return_queue[0].due <= cycle) begin
        if (return_half == 1 && gap_percent != 0 && chance(gap_percent) && return_at + longint'(gap_max) > cycle) begin
          return;
        end
        vif.rddata_valid = 1'b1;
        vif.rddata = return_queue[0].data[return_half];
        if (return_half == 0) begin
          return_half = 1;
          return_at = cycle;
        end else begin
          return_half = 0;
          reads_returned++;
          void'(return_queue.pop_front());
          if (return_queue.size() != 0 && return_queue[0].due <= cycle) return_queue[0].due = cycle + 1;
        end
      end
    endfunction

    task handshakes();
      fork
        forever begin
          @(posedge vif.clk);
          if (vif.init_start === 1'b1 && previous_init_start !== 1'b1 && vif.init_complete !== 1'b1) begin
            repeat (init_delay) @(negedge vif.clk);
            vif.init_complete = 1'b1;
          end
          previous_init_start = vif.init_start;
        end
        forever begin
          @(posedge vif.clk);
          if (vif.lp_req === 1'b1 && vif.lp_ack !== 1'b1) begin
            repeat (lp_delay) @(negedge vif.clk);
            vif.lp_ack = 1'b1;
          end else if (vif.lp_req !== 1'b1 && vif.lp_ack === 1'b1) begin
            @(negedge vif.clk);
            vif.lp_ack = 1'b0;
          end
        end
        forever begin
          @(posedge vif.clk);
          if (vif.ctrlupd_req === 1'b1 && vif.ctrlupd_ack !== 1'b1) begin
            repeat (ctrlupd_delay) @(negedge vif.clk);
            vif.ctrlupd_ack = 1'b1;
          end else if (vif.ctrlupd_req !== 1'b1 && vif.ctrlupd_ack === 1'b1) begin
            @(negedge vif.clk);
            vif.ctrlupd_ack = 1'b0;
          end
        end
        forever begin
          @(posedge vif.clk);
          if (phyupd_interval != 0 && vif.init_complete === 1'b1) begin
            repeat (phyupd_interval) @(negedge vif.clk);
            vif.phyupd_req = 1'b1;
            while (vif.phyupd_ack !== 1'b1) @(posedge vif.clk);
            repeat (phyupd_length) @(negedge vif.clk);
            vif.phyupd_req = 1'b0;
            while (vif.phyupd_ack === 1'b1) @(posedge vif.clk);
          end
        end
      join_none
    endtask

    function bit idle();
      return write_queue.size() == 0 && enable_queue.size() == 0 && return_queue.size() == 0;
    endfunction

  endclass

endpackage
