module tb;
  import mdn_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  longint                         cycle = 0;

  // configuration
  mdn_sched_cfg_t                 cfg_sched;
  mdn_timing_cfg_t                cfg_timing;
  logic                           cfg_two_ranks;

  // ordering point side
  logic                           rd_ins_valid;
  logic            [RQ_IDX_W-1:0] rd_ins_idx;
  mdn_cq_ins_t                    rd_ins;
  logic                           wr_ins_valid;
  logic            [WQ_IDX_W-1:0] wr_ins_idx;
  mdn_cq_ins_t                    wr_ins;
  logic            [RQ_DEPTH-1:0] rq_free;
  logic            [WQ_DEPTH-1:0] wr_ready;
  logic                           wr_pick_valid;
  logic            [WQ_IDX_W-1:0] wr_pick_idx;

  // timing
  mdn_slot_t                      tim_row;
  mdn_slot_t                      tim_col;
  logic [NUM_BANKS-1:0] act_ok, pre_ok, rd_ok, wr_ok;
  logic [NUM_RANKS-1:0]
      preab_ok, refab_ok, rfmab_ok, mrw_ok, mpc_ok, pde_ok, pdx_ok, sre_ok, srx_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] presb_ok, refsb_ok, rfmsb_ok;

  // PHY side
  mdn_slot_t                   phy_row;
  mdn_slot_t                   phy_col;
  mdn_rtag_t                   phy_col_tag;

  // sources
  logic                        init_valid = 1'b0;
  mdn_rowreq_t                 init_req = '0;
  logic                        init_gnt;
  logic                        ref_valid;
  mdn_rowreq_t                 ref_req;
  logic        [NUM_BANKS-1:0] ref_lock;
  logic                        ref_gnt;
  logic                        rh_valid = 1'b0;
  mdn_rowreq_t                 rh_req = '0;
  logic        [NUM_BANKS-1:0] rh_lock = '0;
  logic                        rh_gnt;
  logic                        pwr_valid;
  mdn_rowreq_t                 pwr_req;
  logic        [NUM_BANKS-1:0] pwr_lock = '0;
  logic                        pwr_gnt;
  logic        [NUM_RANKS-1:0] rank_asleep;
  logic                        quiesce;
  logic                        upd_req;
  logic                        upd_ack;
  logic        [NUM_RANKS-1:0] rank_busy;
  logic                        sched_empty;
  logic                        turnaround;

  mdn_sched u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg_sched               (cfg_sched),
      .cfg_two_ranks           (cfg_two_ranks),
      .cfg_sb_mode             (1'b0),
      .wbuf_cmdq_rd_ins_valid  (rd_ins_valid),
      .wbuf_cmdq_rd_ins_idx    (rd_ins_idx),
      .wbuf_cmdq_rd_ins        (rd_ins),
      .wbuf_cmdq_wr_ins_valid  (wr_ins_valid),
      .wbuf_cmdq_wr_ins_idx    (wr_ins_idx),
      .wbuf_cmdq_wr_ins        (wr_ins),
      .cmdq_wbuf_rq_free       (rq_free),
      .wbuf_cmdq_wr_ready      (wr_ready),
      .sched_wbuf_wr_pick_valid(wr_pick_valid),
      .sched_wbuf_wr_pick_idx  (wr_pick_idx),
      .sched_tim_row           (tim_row),
      .sched_tim_col           (tim_col),
      .tim_sched_act_ok        (act_ok),
      .tim_sched_pre_ok        (pre_ok),
      .tim_sched_rd_ok         (rd_ok),
      .tim_sched_wr_ok         (wr_ok),
      .tim_sched_preab_ok      (preab_ok),
      .tim_sched_presb_ok      (presb_ok),
      .tim_sched_refab_ok      (refab_ok),
      .tim_sched_refsb_ok      (refsb_ok),
      .tim_sched_rfmab_ok      (rfmab_ok),
      .tim_sched_rfmsb_ok      (rfmsb_ok),
      .tim_sched_mrw_ok        (mrw_ok),
      .tim_sched_mpc_ok        (mpc_ok),
      .tim_sched_pde_ok        (pde_ok),
      .tim_sched_pdx_ok        (pdx_ok),
      .tim_sched_sre_ok        (sre_ok),
      .tim_sched_srx_ok        (srx_ok),
      .sched_phy_row           (phy_row),
      .sched_phy_col           (phy_col),
      .sched_phy_col_tag       (phy_col_tag),
      .init_sched_req_valid    (init_valid),
      .init_sched_req          (init_req),
      .sched_init_gnt          (init_gnt),
      .ref_sched_req_valid     (ref_valid),
      .ref_sched_req           (ref_req),
      .ref_sched_lock          (ref_lock),
      .sched_ref_gnt           (ref_gnt),
      .rh_sched_req_valid      (rh_valid),
      .rh_sched_req            (rh_req),
      .rh_sched_lock           (rh_lock),
      .sched_rh_gnt            (rh_gnt),
      .pwr_sched_req_valid     (pwr_valid),
      .pwr_sched_req           (pwr_req),
      .pwr_sched_lock          (pwr_lock),
      .sched_pwr_gnt           (pwr_gnt),
      .pwr_sched_rank_asleep   (rank_asleep),
      .pwr_sched_quiesce       (quiesce),
      .phy_sched_phyupd_req    (upd_req),
      .sched_phy_phyupd_ack    (upd_ack),
      .sched_pwr_rank_busy     (rank_busy),
      .sched_pwr_empty         (sched_empty),
      .sched_evt_turnaround    (turnaround)
  );

  longint model_open_banks;
  longint model_cmds;

`ifdef MDN_TB_REAL_TIMING
  mdn_timing u_timing (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_timing        (cfg_timing),
      .sched_tim_row     (tim_row),
      .sched_tim_col     (tim_col),
      .tim_sched_act_ok  (act_ok),
      .tim_sched_pre_ok  (pre_ok),
      .tim_sched_rd_ok   (rd_ok),
      .tim_sched_wr_ok   (wr_ok),
      .tim_sched_preab_ok(preab_ok),
      .tim_sched_presb_ok(presb_ok),
      .tim_sched_refab_ok(refab_ok),
      .tim_sched_refsb_ok(refsb_ok),
      .tim_sched_rfmab_ok(rfmab_ok),
      .tim_sched_rfmsb_ok(rfmsb_ok),
      .tim_sched_mrw_ok  (mrw_ok),
      .tim_sched_mpc_ok  (mpc_ok),
      .tim_sched_pde_ok  (pde_ok),
      .tim_sched_pdx_ok  (pdx_ok),
      .tim_sched_sre_ok  (sre_ok),
      .tim_sched_srx_ok  (srx_ok)
  );

  logic [NUM_BANKS-1:0] chk_act_ok, chk_pre_ok, chk_rd_ok, chk_wr_ok;
  logic [NUM_RANKS-1:0] chk_preab_ok, chk_refab_ok, chk_rfmab_ok, chk_mrw_ok, chk_mpc_ok;
  logic [NUM_RANKS-1:0] chk_pde_ok, chk_pdx_ok, chk_sre_ok, chk_srx_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] chk_presb_ok, chk_refsb_ok, chk_rfmsb_ok;

  mdn_sched_tb_dram u_dram (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_timing        (cfg_timing),
      .sched_tim_row     (tim_row),
      .sched_tim_col     (tim_col),
      .tim_sched_act_ok  (chk_act_ok),
      .tim_sched_pre_ok  (chk_pre_ok),
      .tim_sched_rd_ok   (chk_rd_ok),
      .tim_sched_wr_ok   (chk_wr_ok),
      .tim_sched_preab_ok(chk_preab_ok),
      .tim_sched_presb_ok(chk_presb_ok),
      .tim_sched_refab_ok(chk_refab_ok),
      .tim_sched_refsb_ok(chk_refsb_ok),
      .tim_sched_rfmab_ok(chk_rfmab_ok),
      .tim_sched_rfmsb_ok(chk_rfmsb_ok),
      .tim_sched_mrw_ok  (chk_mrw_ok),
      .tim_sched_mpc_ok  (chk_mpc_ok),
      .tim_sched_pde_ok  (chk_pde_ok),
      .tim_sched_pdx_ok  (chk_pdx_ok),
      .tim_sched_sre_ok  (chk_sre_ok),
      .tim_sched_srx_ok  (chk_srx_ok),
      .dram_open_banks   (model_open_banks),
      .dram_cmd_count    (model_cmds)
  );
`else
  mdn_sched_tb_dram u_dram (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_timing        (cfg_timing),
      .sched_tim_row     (tim_row),
      .sched_tim_col     (tim_col),
      .tim_sched_act_ok  (act_ok),
      .tim_sched_pre_ok  (pre_ok),
      .tim_sched_rd_ok   (rd_ok),
      .tim_sched_wr_ok   (wr_ok),
      .tim_sched_preab_ok(preab_ok),
      .tim_sched_presb_ok(presb_ok),
      .tim_sched_refab_ok(refab_ok),
      .tim_sched_refsb_ok(refsb_ok),
      .tim_sched_rfmab_ok(rfmab_ok),
      .tim_sched_rfmsb_ok(rfmsb_ok),
      .tim_sched_mrw_ok  (mrw_ok),
      .tim_sched_mpc_ok  (mpc_ok),
      .tim_sched_pde_ok  (pde_ok),
      .tim_sched_pdx_ok  (pdx_ok),
      .tim_sched_sre_ok  (sre_ok),
      .tim_sched_srx_ok  (srx_ok),
      .dram_open_banks   (model_open_banks),
      .dram_cmd_count    (model_cmds)
  );
`endif

  // ordering point model
  typedef struct {
    bit         valid;
    mdn_coord_t coord;
    mdn_rtag_t  tag;
    longint     seq;
    longint     t_ins;
    int         fill_of;
  } rd_entry_t;

  typedef struct {
    bit         alive;
    bit         queued;
    mdn_coord_t coord;
    longint     seq;
    longint     t_ins;
    bit         complete;
    longint     complete_at;
    int         fill_rd;
    longint     merge_until;
    longint     retire_at;
  } wr_entry_t;

  typedef struct {
    bit                write;
    bit                partial;
    mdn_coord_t        coord;
    logic [PRIO_W-1:0] prio;
  } req_t;

  rd_entry_t                 rd_tab        [ RQ_DEPTH];
  wr_entry_t                 wr_tab        [ WQ_DEPTH];
  req_t                      req_q         [        $];
  longint                    seq_next;
  logic      [ WQ_DEPTH-1:0] wr_ready_prev;
  logic      [NUM_RANKS-1:0] asleep_prev;
  longint                    lock_since    [NUM_BANKS];

  // statistics
  longint n_rd, n_wr, n_act, n_pre, n_rda, n_wra, n_fwd, n_snipe, n_turn, max_lat;
  longint n_ref, n_upd_cycles, last_progress;
  longint lat_bound;
  longint win_start, win_cols, win_acts, win_rows;
  bit    measuring;

  // knobs
  string test_case;
  int rd_pct, wr_pct, partial_pct, rows, cols, bank_span, prio_rand;
  int merge_pct, snipe_pct, ref_period, upd_pct, pwr_en, policy_switch;
  longint traffic_cycles;
  bit     traffic_on;
  bit     seq_mode;
  longint seq_line;

  function automatic bit same_line(mdn_coord_t a, mdn_coord_t b);
    return a == b;
  endfunction

  function automatic int bank_of(mdn_coord_t c);
    return int'(c.rank) * BANKS_PER_RANK + int'(c.bg) * NUM_BA + int'(c.bank);
  endfunction

  function automatic mdn_coord_t rand_coord();
    mdn_coord_t c;
    int b;
    b = $urandom_range(bank_span - 1);
    c = '0;
    c.rank = cfg_two_ranks ? RANK_W'($urandom_range(1)) : '0;
    c.bg = BG_W'(b / NUM_BA);
    c.bank = BA_W'(b % NUM_BA);
    c.row = ROW_W'($urandom_range(rows - 1));
    c.col = COL_W'($urandom_range(cols - 1));
    return c;
  endfunction

  function automatic mdn_coord_t seq_coord(longint line);
    mdn_coord_t c;
    c = '0;
    c.bg = BG_W'(line % NUM_BG);
    c.col = COL_W'((line / NUM_BG) % (1 << COL_W));
    c.row = ROW_W'(line / (NUM_BG * (1 << COL_W)));
    return c;
  endfunction

  function automatic int free_rd(int skip);
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (!rd_tab[i].valid && rq_free[i] && i != skip) return i;
    end
    return -1;
  endfunction

  function automatic int free_wr();
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (!wr_tab[i].alive) return i;
    end
    return -1;
  endfunction

  function automatic bit line_has_write(mdn_coord_t c);
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wr_tab[i].alive && same_line(wr_tab[i].coord, c)) return 1;
    end
    return 0;
  endfunction

  function automatic int pending();
    int n;
    n = req_q.size();
    for (int i = 0; i < RQ_DEPTH; i++) n += rd_tab[i].valid ? 1 : 0;
    for (int i = 0; i < WQ_DEPTH; i++) n += wr_tab[i].queued ? 1 : 0;
    return n;
  endfunction

  task automatic clear_model();
    for (int i = 0; i < RQ_DEPTH; i++) rd_tab[i].valid = 0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wr_tab[i].alive  = 0;
      wr_tab[i].queued = 0;
    end
    req_q.delete();
    for (int b = 0; b < NUM_BANKS; b++) lock_since[b] = -1;
  endtask

  task automatic drive_idle();
    rd_ins_valid = 1'b0;
    rd_ins_idx = '0;
    rd_ins = '0;
    wr_ins_valid = 1'b0;
    wr_ins_idx = '0;
    wr_ins = '0;
  endtask

  // a read into the queue at entry idx
  task automatic put_read(int idx, mdn_coord_t c, logic [PRIO_W-1:0] prio, mdn_src_e src,
                          int fill_of);
    rd_ins_valid = 1'b1;
    rd_ins_idx = RQ_IDX_W'(idx);
    rd_ins.coord = c;
    rd_ins.prio = prio;
    rd_ins.tag.src = src;
    rd_ins.tag.idx = TAG_IDX_W'((src == SRC_FILL) ? fill_of : idx);
    rd_tab[idx].valid = 1;
    rd_tab[idx].coord = c;
    rd_tab[idx].tag = rd_ins.tag;
    rd_tab[idx].seq = seq_next;
    rd_tab[idx].t_ins = cycle;
    rd_tab[idx].fill_of = fill_of;
    seq_next++;
  endtask

  // take one request from the queue when its entries are free
  task automatic drive_request();
    req_t r;
    int   ri;
    int   wi;
    if (req_q.size() == 0) return;
    r = req_q[0];
    if (!r.write) begin
      if (line_has_write(r.coord)) begin
        void'(req_q.pop_front());
        n_fwd++;
        return;
      end
      // the host keeps one read entry for fills
      ri = free_rd(-1);
      if (ri < 0 || free_rd(ri) < 0) return;
      void'(req_q.pop_front());
      put_read(ri, r.coord, r.prio, SRC_HOST, -1);
    end else begin
      bit partial;
      wi = free_wr();
      if (wi < 0) return;
      partial = r.partial && !line_has_write(r.coord);
      ri = partial ? free_rd(-1) : -1;
      if (partial && ri < 0) return;
      void'(req_q.pop_front());
      wr_ins_valid = 1'b1;
      wr_ins_idx = WQ_IDX_W'(wi);
      wr_ins.coord = r.coord;
      wr_ins.prio = r.prio;
      wr_ins.tag.src = SRC_HOST;
      wr_ins.tag.idx = TAG_IDX_W'(wi);
      if (partial) put_read(ri, r.coord, r.prio, SRC_FILL, wi);
      wr_tab[wi].alive = 1;
      wr_tab[wi].queued = 1;
      wr_tab[wi].coord = r.coord;
      wr_tab[wi].seq = seq_next;
      wr_tab[wi].t_ins = cycle;
      wr_tab[wi].complete = !partial;
      wr_tab[wi].complete_at = -1;
      wr_tab[wi].fill_rd = ri;
      wr_tab[wi].merge_until = -1;
      wr_tab[wi].retire_at = -1;
      seq_next++;
    end
  endtask

  task automatic push(bit write, bit partial, mdn_coord_t c, int prio);
    req_t r;
    r.write = write;
    r.partial = partial;
    r.coord = c;
    r.prio = PRIO_W'(prio);
    req_q.push_back(r);
  endtask

  // a column command in this cycle
  task automatic observe_col();
    int idx;
    if (phy_col.cmd == CMD_NOP) begin
      if (wr_pick_valid) $fatal(1, "write pick without a WR");
      return;
    end
    last_progress = cycle;
    if (measuring) win_cols++;
    if (phy_col.cmd inside {CMD_RD, CMD_RDA}) begin
      if (wr_pick_valid) $fatal(1, "write pick with a RD");
      idx = -1;
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (rd_tab[i].valid && rd_tab[i].tag == phy_col_tag &&
            rd_tab[i].coord.rank == phy_col.rank && rd_tab[i].coord.bg == phy_col.bg &&
            rd_tab[i].coord.bank == phy_col.bank && rd_tab[i].coord.row == phy_col.row &&
            {rd_tab[i].coord.col, 4'b0} == phy_col.col)
          idx = i;
      end
      if (idx < 0)
        $fatal(
            1,
            "RD matches no queued read (tag %0d/%0d) at cycle %0d",
            phy_col_tag.src,
            phy_col_tag.idx,
            cycle
        );
      if (cycle - rd_tab[idx].t_ins > max_lat) max_lat = cycle - rd_tab[idx].t_ins;
      rd_tab[idx].valid = 0;
      if (rd_tab[idx].fill_of >= 0) begin
        wr_tab[rd_tab[idx].fill_of].complete_at = cycle + longint'(cfg_timing.trl) + 6;
      end
      n_rd++;
      if (phy_col.cmd == CMD_RDA) n_rda++;
    end else begin
      if (!wr_pick_valid) $fatal(1, "WR without a write pick");
      idx = int'(wr_pick_idx);
      if (phy_col_tag.idx != TAG_IDX_W'(idx)) $fatal(1, "WR tag is not the write entry");
      if (!wr_tab[idx].queued) $fatal(1, "WR of write entry %0d that is not queued", idx);
      if (!wr_ready_prev[idx]) $fatal(1, "WR of entry %0d picked while not ready", idx);
      if (wr_tab[idx].coord.rank != phy_col.rank || wr_tab[idx].coord.bg != phy_col.bg ||
          wr_tab[idx].coord.bank != phy_col.bank || wr_tab[idx].coord.row != phy_col.row ||
          {wr_tab[idx].coord.col, 4'b0} != phy_col.col)
        $fatal(1, "WR coordinates differ from write entry %0d", idx);
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (rd_tab[i].valid && same_line(
                rd_tab[i].coord, wr_tab[idx].coord
            ) && rd_tab[i].seq < wr_tab[idx].seq)
          $fatal(1, "WR of entry %0d before an older read of its line", idx);
      end
      for (int i = 0; i < WQ_DEPTH; i++) begin
        if (wr_tab[i].queued && same_line(
                wr_tab[i].coord, wr_tab[idx].coord
            ) && wr_tab[i].seq < wr_tab[idx].seq)
          $fatal(1, "WR of entry %0d before an older write of its line", idx);
      end
      if (cycle - wr_tab[idx].t_ins > max_lat) max_lat = cycle - wr_tab[idx].t_ins;
      wr_tab[idx].queued = 0;
      wr_tab[idx].retire_at = cycle + longint'(cfg_timing.twl) + 2;
      n_wr++;
      if (phy_col.cmd == CMD_WRA) n_wra++;
    end
  endtask

  task automatic observe_row();
    if (phy_row.cmd == CMD_NOP) return;
    if (measuring) win_rows++;
    if (phy_row.cmd == CMD_ACT) begin
      n_act++;
      if (measuring) win_acts++;
    end
    if (phy_row.cmd == CMD_PREPB) n_pre++;
    if (phy_row.cmd inside {CMD_ACT, CMD_PREPB}) begin
      int b;
      b = int'(phy_row.rank) * BANKS_PER_RANK + int'(phy_row.bg) * NUM_BA + int'(phy_row.bank);
      if (phy_row.cmd == CMD_ACT && lock_since[b] >= 0 && lock_since[b] < cycle)
        $fatal(1, "ACT to locked bank %0d at cycle %0d", b, cycle);
    end
  endtask

  task automatic check_cycle();
    // read entries free in the same cycles as the model
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rq_free[i] == rd_tab[i].valid)
        $fatal(
            1,
            "rq_free[%0d] is %0b, model valid %0b at cycle %0d",
            i,
            rq_free[i],
            rd_tab[i].valid,
            cycle
        );
    end
    if (upd_ack && (phy_row.cmd != CMD_NOP || phy_col.cmd != CMD_NOP))
      $fatal(1, "command issued while the PHY update is acknowledged");
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (asleep_prev[r] && phy_row.cmd != CMD_NOP && int'(phy_row.rank) == r &&
          !(phy_row.cmd inside {CMD_PDX, CMD_SRX}))
        $fatal(1, "%s to rank %0d in power-down", phy_row.cmd.name(), r);
      if (asleep_prev[r] && phy_col.cmd != CMD_NOP && int'(phy_col.rank) == r)
        $fatal(1, "column command to rank %0d in power-down", r);
    end
    if (phy_col.cmd != CMD_NOP) begin
      int b;
      b = int'(phy_col.rank) * BANKS_PER_RANK + int'(phy_col.bg) * NUM_BA + int'(phy_col.bank);
      if (lock_since[b] >= 0 && lock_since[b] < cycle)
        $fatal(1, "column command to locked bank %0d", b);
    end
    if (cfg_sched.page_policy == PAGE_OPEN && policy_switch == 0 &&
        phy_col.cmd inside {CMD_RDA, CMD_WRA})
      $fatal(1, "auto-precharge under the open page policy");
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rd_tab[i].valid && cycle - rd_tab[i].t_ins > lat_bound)
        $fatal(1, "read entry %0d waited more than %0d cycles", i, lat_bound);
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wr_tab[i].queued && cycle - wr_tab[i].t_ins > lat_bound)
        $fatal(1, "write entry %0d waited more than %0d cycles", i, lat_bound);
    end
    if (pending() > 0 && cycle - last_progress > 4000)
      $fatal(1, "no column command for 4000 cycles with %0d requests pending", pending());
  endtask

  // write entry data and retirement
  task automatic update_writes();
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (!wr_tab[i].alive) continue;
      if (!wr_tab[i].complete && wr_tab[i].complete_at >= 0 && cycle >= wr_tab[i].complete_at)
        wr_tab[i].complete = 1;
      if (!wr_tab[i].queued && wr_tab[i].retire_at >= 0 && cycle >= wr_tab[i].retire_at)
        wr_tab[i].alive = 0;
      if (wr_tab[i].queued && wr_tab[i].complete && merge_pct > 0 && $urandom_range(99) < merge_pct)
        wr_tab[i].merge_until = cycle + $urandom_range(1, 3);
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      wr_ready[i] = wr_tab[i].alive && wr_tab[i].queued && wr_tab[i].complete &&
                    cycle >= wr_tab[i].merge_until;
    end
  endtask

  // refresh stand-in: lock a rank, let its banks close, then REFab
  longint ref_next [NUM_RANKS];
  int     ref_rank;

  task automatic update_refresh();
    if (ref_valid && ref_gnt) begin
      ref_valid = 1'b0;
      ref_lock  = '0;
      for (int b = 0; b < NUM_BANKS; b++) lock_since[b] = -1;
      n_ref++;
    end
    if (ref_period > 0 && !ref_valid) begin
      for (int r = 0; r < (cfg_two_ranks ? 2 : 1); r++) begin
        if (!ref_valid && cycle >= ref_next[r]) begin
          ref_valid = 1'b1;
          ref_req = '0;
          ref_req.cmd = CMD_REFAB;
          ref_req.forced = 1'b1;
          ref_req.rank = RANK_W'(r);
          for (int b = 0; b < BANKS_PER_RANK; b++) begin
            ref_lock[r*BANKS_PER_RANK+b]   = 1'b1;
            lock_since[r*BANKS_PER_RANK+b] = cycle;
          end
          ref_next[r] = cycle + ref_period;
        end
      end
    end
  endtask

  // power stand-in: rank 1 sleeps when idle and wakes when it has work
  longint idle_count;

  task automatic update_power();
    if (pwr_valid && pwr_gnt) begin
      pwr_valid = 1'b0;
      rank_asleep[1] = (pwr_req.cmd == CMD_PDE);
    end
    if (pwr_en == 0 || !cfg_two_ranks || NUM_RANKS < 2) return;
    idle_count = rank_busy[1] ? 0 : idle_count + 1;
    if (!pwr_valid && !rank_asleep[1] && idle_count > 20 && !ref_lock[BANKS_PER_RANK]) begin
      pwr_valid = 1'b1;
      pwr_req = '0;
      pwr_req.cmd = CMD_PDE;
      pwr_req.rank = 1'b1;
    end else if (!pwr_valid && rank_asleep[1] && (rank_busy[1] || ref_lock[BANKS_PER_RANK])) begin
      pwr_valid = 1'b1;
      pwr_req = '0;
      pwr_req.cmd = CMD_PDX;
      pwr_req.rank = 1'b1;
    end
    if (pwr_valid && pwr_req.cmd == CMD_PDE && (rank_busy[1] || ref_lock[BANKS_PER_RANK]))
      pwr_valid = 1'b0;
  endtask

  bit upd_prev_forced;
  bit upd_ack_prev;

  task automatic update_phyupd();
    if (upd_ack && !upd_ack_prev && upd_prev_forced)
      $fatal(1, "PHY update acknowledged with a forced refresh pending");
    if (upd_ack) n_upd_cycles++;
    upd_prev_forced = ref_valid && ref_req.forced;
    upd_ack_prev = upd_ack;
    if (upd_pct == 0) return;
    if (!upd_req && $urandom_range(999) < upd_pct) upd_req = 1'b1;
    else if (upd_req && upd_ack && $urandom_range(9) == 0) upd_req = 1'b0;
  endtask

  // same-cycle inserts behind a close or ACT of the granted bank
  longint n_snipe_pre, n_snipe_act, n_snipe_auto;

  task automatic snipe();
    int ri;
    int kind;
    mdn_coord_t c;
    if (snipe_pct == 0 || rd_ins_valid) return;
    if (!(phy_row.cmd inside {CMD_PREPB, CMD_ACT}) && !(phy_col.cmd inside {CMD_RDA, CMD_WRA}))
      return;
    if ($urandom_range(99) >= snipe_pct) return;
    c = '0;
    if (phy_col.cmd inside {CMD_RDA, CMD_WRA}) begin
      c.rank = phy_col.rank;
      c.bg   = phy_col.bg;
      c.bank = phy_col.bank;
      c.row  = phy_col.row;
      kind   = 2;
    end else begin
      c.rank = phy_row.rank;
      c.bg   = phy_row.bg;
      c.bank = phy_row.bank;
      // behind a PRE, a read to the row it closes
      c.row  = (phy_row.cmd == CMD_ACT) ? phy_row.row : ROW_W'(u_dram.bank_row[bank_of(c)]);
      kind   = (phy_row.cmd == CMD_ACT) ? 1 : 0;
    end
    c.col = COL_W'($urandom_range(cols - 1));
    if (line_has_write(c)) return;
    ri = free_rd(-1);
    if (ri < 0 || free_rd(ri) < 0) return;
    put_read(ri, c, 0, SRC_HOST, -1);
    n_snipe++;
    if (kind == 0) n_snipe_pre++;
    if (kind == 1) n_snipe_act++;
    if (kind == 2) n_snipe_auto++;
  endtask

  task automatic generate_traffic();
    if (!traffic_on || req_q.size() > 2) return;
    if (seq_mode) begin
      push(0, 0, seq_coord(seq_line), 0);
      seq_line++;
      return;
    end
    if ($urandom_range(99) < rd_pct) push(0, 0, rand_coord(), prio_rand ? $urandom_range(3) : 0);
    else if ($urandom_range(99) < wr_pct)
      push(1, $urandom_range(99) < partial_pct, rand_coord(), prio_rand ? $urandom_range(3) : 0);
  endtask

  // one cycle of the testbench, in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n) begin
      check_cycle();
      observe_row();
      observe_col();
      if (turnaround) n_turn++;
      update_refresh();
      update_power();
      update_phyupd();
      update_writes();
      drive_idle();
      drive_request();
      snipe();
      if (policy_switch > 0 && $urandom_range(policy_switch - 1) == 0)
        cfg_sched.page_policy = mdn_page_e'($urandom_range(2));
      generate_traffic();
    end
    wr_ready_prev = wr_ready;
    asleep_prev   = rank_asleep;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // configuration
  task automatic set_timing();
`ifdef MDN_FORMAL_SIZE
    cfg_timing = '0;
    cfg_timing.trcd = 4;
    cfg_timing.trp = 4;
    cfg_timing.tras = 7;
    cfg_timing.trc = 8;
    cfg_timing.trtp = 2;
    cfg_timing.twr = 8;
    cfg_timing.tccd_l = 3;
    cfg_timing.tccd_l_wr = 6;
    cfg_timing.tccd_s = 2;
    cfg_timing.trrd_l = 3;
    cfg_timing.trrd_s = 2;
    cfg_timing.twtr_l = 8;
    cfg_timing.twtr_s = 4;
    cfg_timing.tfaw = 8;
    cfg_timing.trtw = 6;
    cfg_timing.trdrd_rank = 3;
    cfg_timing.twrwr_rank = 3;
    cfg_timing.twrrd_rank = 4;
    cfg_timing.trfc = 15;
    cfg_timing.twl = 5;
    cfg_timing.trl = 6;
`else
    // DDR5-4800 values in controller cycles of four tCK
    cfg_timing = '0;
    cfg_timing.trcd = 10;
    cfg_timing.trp = 10;
    cfg_timing.tras = 20;
    cfg_timing.trc = 30;
    cfg_timing.trtp = 5;
    cfg_timing.twr = 30;
    cfg_timing.tccd_l = 3;
    cfg_timing.tccd_l_wr = 12;
    cfg_timing.tccd_s = 2;
    cfg_timing.trrd_l = 3;
    cfg_timing.trrd_s = 2;
    cfg_timing.twtr_l = 13;
    cfg_timing.twtr_s = 6;
    cfg_timing.tfaw = 8;
    cfg_timing.trtw = 6;
    cfg_timing.trdrd_rank = 3;
    cfg_timing.twrwr_rank = 3;
    cfg_timing.twrrd_rank = 4;
    cfg_timing.trfc = 178;
    cfg_timing.twl = 10;
    cfg_timing.trl = 11;
`endif
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic dump();
    $display("cycle %0d write mode %0b quiesce %0b locks %h asleep %b", cycle, u_dut.mode_write_q,
             quiesce, ref_lock, rank_asleep);
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (rd_tab[i].valid)
        $display(
            "  read %0d r%0d bg%0d b%0d row %0d col %0d since %0d hit %0b open %0b urgent %0b",
            i,
            rd_tab[i].coord.rank,
            rd_tab[i].coord.bg,
            rd_tab[i].coord.bank,
            rd_tab[i].coord.row,
            rd_tab[i].coord.col,
            rd_tab[i].t_ins,
            u_dut.cmdq_entry_hit[i],
            u_dut.cmdq_entry_open[i],
            u_dut.cmdq_entry_urgent[i]
        );
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wr_tab[i].queued)
        $display(
            "  write %0d r%0d bg%0d b%0d row %0d col %0d since %0d ready %0b issuable %0b hit %0b",
            i,
            wr_tab[i].coord.rank,
            wr_tab[i].coord.bg,
            wr_tab[i].coord.bank,
            wr_tab[i].coord.row,
            wr_tab[i].coord.col,
            wr_tab[i].t_ins,
            wr_ready[i],
            u_dut.cmdq_entry_issuable[RQ_DEPTH+i],
            u_dut.cmdq_entry_hit[RQ_DEPTH+i]
        );
    end
  endtask

  task automatic wait_drained(longint limit);
    longint start;
    int snipe_keep;
    start = cycle;
    snipe_keep = snipe_pct;
    snipe_pct = 0;
    while (pending() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        dump();
        $fatal(1, "not drained after %0d cycles", limit);
      end
    end
    snipe_pct = snipe_keep;
    wait_cycles(4);
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    drive_idle();
    ref_valid = 1'b0;
    ref_lock = '0;
    pwr_valid = 1'b0;
    rank_asleep = '0;
    upd_req = 1'b0;
    wr_ready = '0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  function automatic mdn_coord_t at(int rank, int bg, int bank, int row, int col);
    mdn_coord_t c;
    c.rank = RANK_W'(rank);
    c.bg   = BG_W'(bg);
    c.bank = BA_W'(bank);
    c.row  = ROW_W'(row);
    c.col  = COL_W'(col);
    return c;
  endfunction

  `include "mdn_sched_tb_cases.svh"

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "random";
    if (!$value$plusargs("rd_pct=%d", rd_pct)) rd_pct = 50;
    if (!$value$plusargs("wr_pct=%d", wr_pct)) wr_pct = 60;
    if (!$value$plusargs("partial_pct=%d", partial_pct)) partial_pct = 20;
    if (!$value$plusargs("rows=%d", rows)) rows = 4;
    if (!$value$plusargs("cols=%d", cols)) cols = 8;
    if (!$value$plusargs("bank_span=%d", bank_span)) bank_span = BANKS_PER_RANK;
    if (!$value$plusargs("prio_rand=%d", prio_rand)) prio_rand = 1;
    if (!$value$plusargs("merge_pct=%d", merge_pct)) merge_pct = 5;
    if (!$value$plusargs("snipe_pct=%d", snipe_pct)) snipe_pct = 20;
    if (!$value$plusargs("ref_period=%d", ref_period)) ref_period = 0;
    if (!$value$plusargs("upd_pct=%d", upd_pct)) upd_pct = 0;
    if (!$value$plusargs("pwr=%d", pwr_en)) pwr_en = 0;
    if (!$value$plusargs("policy_switch=%d", policy_switch)) policy_switch = 0;
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 20000;
    if (!$value$plusargs("lat_bound=%d", lat_bound)) lat_bound = 6000;
    set_timing();
    cfg_sched = '0;
    cfg_sched.page_policy = PAGE_OPEN;
    cfg_sched.page_timeout = 20;
    cfg_sched.wm_high = (WQ_IDX_W + 1)'(WQ_DEPTH * 3 / 4);
    cfg_sched.wm_low = (WQ_IDX_W + 1)'(WQ_DEPTH / 4);
    cfg_sched.batch_min = (WQ_IDX_W + 1)'(WQ_DEPTH / 8 + 1);
    cfg_sched.age_limit = 400;
    cfg_two_ranks = 1'b1;
    traffic_on = 0;
    seq_mode = 0;
    seq_line = 0;
    seq_next = 0;
    quiesce = 1'b0;
    upd_req = 1'b0;
    ref_valid = 1'b0;
    ref_req = '0;
    ref_lock = '0;
    pwr_valid = 1'b0;
    pwr_req = '0;
    rank_asleep = '0;
    wr_ready = '0;
    idle_count = 0;
    measuring = 0;
    {n_rd, n_wr, n_act, n_pre, n_rda, n_wra, n_fwd, n_snipe, n_turn, max_lat} = '0;
    {n_ref, n_upd_cycles, win_cols, win_acts, win_rows} = '0;
    {n_snipe_pre, n_snipe_act, n_snipe_auto} = '0;
    upd_prev_forced = 0;
    upd_ack_prev = 0;
    for (int r = 0; r < NUM_RANKS; r++) ref_next[r] = 200 + r * 97;
    clear_model();
    drive_idle();
    do_reset(5);
    run_case(test_case);
    $display("reads %0d writes %0d ACT %0d PRE %0d RDA %0d WRA %0d forwarded %0d", n_rd, n_wr,
             n_act, n_pre, n_rda, n_wra, n_fwd);
    $display("same-cycle inserts %0d turnarounds %0d refreshes %0d update cycles %0d", n_snipe,
             n_turn, n_ref, n_upd_cycles);
    $display("longest wait %0d cycles, %0d cycles run", max_lat, cycle);
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

endmodule
