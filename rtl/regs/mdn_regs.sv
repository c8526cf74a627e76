// apb_penable and apb_pprot are not used, for the reasons given at the ports
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module mdn_regs
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic clk,
    // each reset is also sampled by the synchronizer of the other domain
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    input logic preset_n,
    // verilator lint_on SYNCASYNCNET

    // APB4
    input  logic        apb_psel,
    // a transfer starts on psel alone, so one found in its access phase after a bus reset is served
    // verilator lint_off UNUSEDSIGNAL
    input  logic        apb_penable,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    // protection attributes are ignored by this slave
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // decoded fields
    output mdn_cfg_t                  regs_cfg,
    output mdn_mark_t [NUM_SUBCH-1:0] regs_mark,

    // init sequencer
    output logic                           regs_init_start,
    input  logic                           init_regs_busy,
    input  logic                           init_regs_done,
    input  logic           [MRW_IDX_W-1:0] init_regs_mrw_idx,
    output mdn_mrw_entry_t                 regs_init_mrw_entry,

    // status and events
    input mdn_subch_evt_t  [NUM_SUBCH-1:0] subch_regs_evt,
    input mdn_port_evt_t   [NUM_PORTS-1:0] host_regs_evt,
    input logic            [NUM_SUBCH-1:0] subch_regs_err_valid,
    input mdn_err_rpt_t    [NUM_SUBCH-1:0] subch_regs_err_rpt,
    input logic            [NUM_SUBCH-1:0] subch_regs_fatal,
    input mdn_pwr_status_t                 pwr_regs_status,

    // interrupts
    output logic irq_error,
    output logic irq_fatal,
    output logic irq_protocol
);

  localparam int unsigned MRW_WORD_W = $bits(mdn_mrw_entry_t);
  localparam int unsigned MAX_MRW_COUNT = MRW_LIST_DEPTH;
  localparam int unsigned MAX_DEV = NUM_DEV - 1;

  // bus side
  logic apb_core_req_q;
  mdn_reg_access_t apb_core_access_q;
  logic [REG_DATA_W-1:0] core_apb_rdata_s2;
  logic core_apb_err_s2;

  mdn_regs_apb u_apb (
      .clk              (clk),
      .rst_n            (rst_n),
      .preset_n         (preset_n),
      .apb_psel         (apb_psel),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .apb_core_req_q   (apb_core_req_q),
      .apb_core_access_q(apb_core_access_q),
      .core_apb_rdata_s2(core_apb_rdata_s2),
      .core_apb_err_s2  (core_apb_err_s2)
  );

  // the bus reset seen from the core
  logic apb_live;

  mdn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_apb_live_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (preset_n),
      .q    (apb_live)
  );

  // storage
  logic [CFG_NUM-1:0][REG_DATA_W-1:0] cfg_q;
  logic [MRW_LIST_DEPTH-1:0][MRW_WORD_W-1:0] mrw_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mark_valid_q;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEV_W-1:0] mark_dev_q;
  logic [DEV_CNT_GROUPS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] dev_cnt_q;
  logic [REG_DATA_W-1:0] int_raw_q;
  logic [NUM_SUBCH-1:0] fatal_q;

  logic [EVT_NUM-1:0] evt_pulse;
  logic [EVT_NUM-1:0][EVT_CNT_W-1:0] evt_count;

  logic log_pop;
  logic log_valid;
  mdn_errlog_entry_t log_head;
  logic [ERRLOG_CNT_W-1:0] log_count;
  logic [ERRLOG_OVF_W-1:0] log_overflow;
  logic [NUM_SUBCH-1:0] log_push;
  logic [NUM_SUBCH-1:0] log_drop;
  logic [NUM_SUBCH-1:0] log_err_valid;

  // access pipeline
  logic req_s1;
  mdn_reg_access_t access_s1;
  logic wr_s2;
  mdn_reg_wr_kind_e wr_kind_s2;
  logic [REG_WORD_IDX_W-1:0] wr_index_s2;
  logic [REG_DATA_W-1:0] wr_data_s2;
  logic [REG_DATA_W-1:0] wr_mask_s2;
  logic wr_s3;
  logic commit_q;

  logic config_state;
  mdn_init_state_e init_state;

  logic dec_hit;
  logic dec_read_only;
  logic dec_static;
  logic dec_reserved;
  logic dec_err;
  mdn_reg_wr_kind_e dec_kind;
  logic [REG_WORD_IDX_W-1:0] dec_index;
  logic [REG_DATA_W-1:0] dec_rdata;
  logic [REG_DATA_W-1:0] dec_rdata_cfg;
  logic [REG_DATA_W-1:0] dec_rdata_mrw;
  logic [REG_DATA_W-1:0] dec_rdata_evt;
  mdn_reg_rd_region_e dec_region;
  logic [RD_REGIONS-1:0][REG_DATA_W-1:0] rd_part_s2;
  mdn_reg_rd_region_e rd_region_s2;
  logic [REG_DATA_W-1:0] dec_mask;

  assign init_state = init_regs_done ? INIT_STATE_DONE :
                      init_regs_busy ? INIT_STATE_RUNNING : INIT_STATE_CONFIG;
  assign config_state = (init_state == INIT_STATE_CONFIG);

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      dec_mask[8*b+:8] = {8{access_s1.strb[b]}};
    end
  end

  // address decode and read mux
  always_comb begin
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
    int unsigned group;
    int unsigned word;
    int unsigned field;

    addr = access_s1.addr;
    wdata = access_s1.wdata;
    strb = access_s1.strb;
    dec_hit = 1'b0;
    dec_read_only = 1'b0;
    dec_static = 1'b0;
    dec_reserved = 1'b0;
    dec_kind = WR_NONE;
    dec_index = '0;
    dec_rdata = '0;
    dec_rdata_cfg = '0;
    dec_rdata_mrw = '0;
    dec_rdata_evt = '0;
    dec_region = RD_MISC;
    group = 0;
    word = 0;
    field = 0;

    for (int unsigned i = 0; i < CFG_NUM; i++) begin
      if (addr == CFG_OFFSET[i]) begin
        dec_hit = 1'b1;
        dec_static = CFG_STATIC[i];
        dec_kind = WR_CFG;
        dec_index = REG_WORD_IDX_W'(i);
        dec_rdata_cfg = cfg_q[i];
        dec_region = RD_CFG;
      end
    end

    case (addr)
      REG_ID_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = REG_ID_RESET;
      end
      REG_VERSION_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = REG_VERSION_RESET;
      end
      REG_BUILD_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = REG_BUILD_RESET;
      end
      REG_INIT_CTRL_OFFSET: begin
        dec_hit = 1'b1;
        if (strb[0] && wdata[INIT_CTRL_START_BIT]) begin
          dec_kind = WR_INIT_START;
          dec_reserved = !config_state;
        end
      end
      REG_INIT_STATUS_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = REG_DATA_W'(init_state);
      end
      REG_STATUS_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata[NUM_SUBCH-1:0] = fatal_q;
        dec_rdata[STATUS_BUSY_BIT] = pwr_regs_status.qactive;
      end
      REG_PWR_STATUS_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata[PWR_POWER_DOWN_POS+:NUM_SUBCH*NUM_RANKS] = pwr_regs_status.power_down;
        dec_rdata[PWR_SELF_REFRESH_POS+:NUM_SUBCH*NUM_RANKS] = pwr_regs_status.self_refresh;
        dec_rdata[PWR_PHY_LP_POS+:NUM_SUBCH] = pwr_regs_status.phy_lp;
        dec_rdata[PWR_Q_STATE_POS+:3] = pwr_regs_status.q_state;
        dec_rdata[PWR_QREQN_BIT] = pwr_regs_status.qreqn;
        dec_rdata[PWR_QACCEPTN_BIT] = pwr_regs_status.qacceptn;
        dec_rdata[PWR_QDENY_BIT] = pwr_regs_status.qdeny;
        dec_rdata[PWR_QACTIVE_BIT] = pwr_regs_status.qactive;
      end
      REG_MARK_OFFSET: begin
        dec_hit  = 1'b1;
        dec_kind = WR_MARK;
        for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
          for (int unsigned r = 0; r < NUM_RANKS; r++) begin
            field = s * NUM_RANKS + r;
            dec_rdata[MARK_FIELD_W*field+:DEV_W] = mark_dev_q[s][r];
            dec_rdata[MARK_FIELD_W*field+MARK_VALID_BIT] = mark_valid_q[s][r];
            if (strb[field] && wdata[MARK_FIELD_W*field+MARK_VALID_BIT] &&
                (wdata[MARK_FIELD_W*field+:DEV_W] > DEV_W'(MAX_DEV))) begin
              dec_reserved = 1'b1;
            end
          end
        end
      end
      REG_INT_RAW_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = int_raw_q;
      end
      REG_INT_STATUS_OFFSET: begin
        dec_hit   = 1'b1;
        dec_kind  = WR_INT_CLEAR;
        dec_rdata = int_raw_q & cfg_q[CFG_INT_ENABLE];
      end
      REG_ERRLOG_HEAD0_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        if (log_valid) begin
          dec_rdata[1:0] = log_head.rpt.status;
          dec_rdata[5:4] = log_head.rpt.src;
          dec_rdata[8+:SUBCH_W] = log_head.subch;
          dec_rdata[12+:RANK_W] = log_head.rpt.coord.rank;
          dec_rdata[16+:DEV_W] = (log_head.rpt.status == ECC_CORRECTED) ? log_head.rpt.dev :
                                                                         ERRLOG_NO_DEV;
          dec_rdata[24+:3] = log_head.rpt.cw;
          dec_rdata[31] = 1'b1;
        end
      end
      REG_ERRLOG_HEAD1_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata[ROW_W-1:0] = log_head.rpt.coord.row;
      end
      REG_ERRLOG_HEAD2_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata[COL_W-1:0] = log_head.rpt.coord.col;
        dec_rdata[8+:BA_W] = log_head.rpt.coord.bank;
        dec_rdata[12+:BG_W] = log_head.rpt.coord.bg;
        dec_rdata[31:16] = log_head.rpt.synd;
      end
      REG_ERRLOG_POP_OFFSET: begin
        dec_hit = 1'b1;
        if (strb[0] && wdata[0]) begin
          dec_kind = WR_LOG_POP;
        end
      end
      REG_ERRLOG_STATUS_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata[ERRLOG_CNT_W-1:0] = log_count;
      end
      REG_ERRLOG_OVF_OFFSET: begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata = log_overflow;
      end
      REG_ECC_MODE_OFFSET: begin
        dec_reserved = strb[0] && (wdata[1:0] == 2'(ECC_MODE_RESERVED));
      end
      REG_SCHED_PAGE_OFFSET: begin
        dec_reserved = strb[0] && (wdata[1:0] == 2'(PAGE_POLICY_RESERVED));
      end
      REG_INIT_CFG_OFFSET: begin
        dec_reserved = strb[0] && (wdata[MRW_IDX_W:0] > (MRW_IDX_W + 1)'(MAX_MRW_COUNT));
      end
      default: begin
      end
    endcase

    // mode-register write list
    if ((addr[REG_ADDR_W-1:8] == REG_MRW_LIST_OFFSET[REG_ADDR_W-1:8]) && (addr[1:0] == 2'd0)) begin
      dec_hit = 1'b1;
      dec_static = 1'b1;
      dec_kind = WR_MRW;
      dec_index = REG_WORD_IDX_W'(addr[7:2]);
      dec_rdata_mrw = mrw_q[addr[7:2]];
      dec_region = RD_MRW;
    end

    // device error counters
    group = 32'(addr[5:4]);
    word  = 32'(addr[3:2]);
    if ((addr[REG_ADDR_W-1:6] == REG_DEV_CNT_OFFSET[REG_ADDR_W-1:6]) && (addr[1:0] == 2'd0) &&
        (word < DEV_CNT_WORDS) && (group < DEV_CNT_GROUPS)) begin
      dec_hit   = 1'b1;
      dec_kind  = WR_DEV_CNT;
      dec_index = REG_WORD_IDX_W'(group * DEV_CNT_WORDS + word);
      for (int unsigned b = 0; b < DEV_CNT_PER_WORD; b++) begin
        if (word * DEV_CNT_PER_WORD + b < NUM_DEV) begin
          dec_rdata[DEV_CNT_W*b+:DEV_CNT_W] = dev_cnt_q[group][word*DEV_CNT_PER_WORD+b];
        end
      end
    end

    // event counters
    field = 32'(addr[5:2]);
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if ((addr[REG_ADDR_W-1:6] == (REG_EVT_SUBCH_OFFSET[REG_ADDR_W-1:6] + 6'(s))) &&
          (addr[1:0] == 2'd0) && (field < EVT_SUBCH_NUM)) begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata_evt = evt_count[s*EVT_SUBCH_NUM+field];
        dec_region = RD_EVT;
      end
    end
    field = 32'(addr[4:2]);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if ((addr[REG_ADDR_W-1:5] == (REG_EVT_PORT_OFFSET[REG_ADDR_W-1:5] + 7'(p))) &&
          (addr[1:0] == 2'd0) && (field < EVT_PORT_NUM)) begin
        dec_hit = 1'b1;
        dec_read_only = 1'b1;
        dec_rdata_evt = evt_count[NUM_SUBCH*EVT_SUBCH_NUM+p*EVT_PORT_NUM+field];
        dec_region = RD_EVT;
      end
    end

    dec_err = !dec_hit ||
              (access_s1.write && (dec_read_only || dec_reserved || (dec_static && !config_state)));
  end

  // pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1 <= 1'b0;
      wr_s2 <= 1'b0;
      wr_s3 <= 1'b0;
      commit_q <= 1'b0;
      core_apb_err_s2 <= 1'b1;
    end else begin
      req_s1 <= apb_core_req_q;
      wr_s2 <= req_s1 && access_s1.write && !dec_err && (dec_kind != WR_NONE);
      // a write commits only while the bus reset has stayed high
      wr_s3 <= wr_s2 && apb_live;
      commit_q <= wr_s3 && apb_live;
      if (req_s1) core_apb_err_s2 <= dec_err;
    end
  end

  // pipeline data, written before it is used
  always_ff @(posedge clk) begin
    if (apb_core_req_q) access_s1 <= apb_core_access_q;
    if (req_s1) begin
      rd_part_s2[RD_MISC] <= dec_rdata;
      rd_part_s2[RD_CFG] <= dec_rdata_cfg;
      rd_part_s2[RD_MRW] <= dec_rdata_mrw;
      rd_part_s2[RD_EVT] <= dec_rdata_evt;
      rd_region_s2 <= dec_region;
      wr_kind_s2 <= dec_kind;
      wr_index_s2 <= dec_index;
      wr_data_s2 <= access_s1.wdata;
      wr_mask_s2 <= dec_mask;
    end
  end

  // the last read mux level sits in front of the bus side's capture, which the error forces to zero
  assign core_apb_rdata_s2 = rd_part_s2[rd_region_s2];

  // configuration words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < CFG_NUM; i++) begin
        cfg_q[i] <= CFG_RESET[i];
      end
    end else begin
      for (int unsigned i = 0; i < CFG_NUM; i++) begin
        if (commit_q && (wr_kind_s2 == WR_CFG) && (wr_index_s2 == REG_WORD_IDX_W'(i))) begin
          cfg_q[i] <= (cfg_q[i] & ~(wr_mask_s2 & CFG_WRITE_MASK[i])) |
                      (wr_data_s2 & wr_mask_s2 & CFG_WRITE_MASK[i]);
        end
      end
    end
  end

  // mode-register write list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < MRW_LIST_DEPTH; i++) begin
        mrw_q[i] <= REG_MRW_LIST_RESET;
      end
    end else begin
      for (int unsigned i = 0; i < MRW_LIST_DEPTH; i++) begin
        if (commit_q && (wr_kind_s2 == WR_MRW) && (wr_index_s2 == REG_WORD_IDX_W'(i))) begin
          mrw_q[i] <= (mrw_q[i] & ~wr_mask_s2) | (wr_data_s2 & wr_mask_s2);
        end
      end
    end
  end

  assign regs_init_mrw_entry = mdn_mrw_entry_t'(mrw_q[init_regs_mrw_idx]);
  assign regs_init_start = commit_q && (wr_kind_s2 == WR_INIT_START);
  assign log_pop = commit_q && (wr_kind_s2 == WR_LOG_POP);

  // device error counters and failed-device marks
  logic [NUM_SUBCH-1:0] dev_marked;

  mdn_regs_dev u_dev (
      .clk                  (clk),
      .rst_n                (rst_n),
      .subch_regs_err_valid (subch_regs_err_valid),
      .subch_regs_err_rpt   (subch_regs_err_rpt),
      .cfg_dev_thr          (regs_cfg.ecc.dev_thr),
      .core_dev_cnt_wr      (commit_q && (wr_kind_s2 == WR_DEV_CNT)),
      .core_dev_mark_wr     (commit_q && (wr_kind_s2 == WR_MARK)),
      .core_dev_wr_index    (wr_index_s2),
      .core_dev_wr_data     (wr_data_s2),
      .core_dev_wr_mask     (wr_mask_s2),
      .dev_core_count_q     (dev_cnt_q),
      .dev_core_mark_valid_q(mark_valid_q),
      .dev_core_mark_dev_q  (mark_dev_q),
      .dev_core_marked      (dev_marked)
  );

  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      regs_mark[s].valid = mark_valid_q[s];
      regs_mark[s].dev   = mark_dev_q[s];
    end
  end

  // error log and event counters
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      log_err_valid[s] = subch_regs_err_valid[s] && (subch_regs_err_rpt[s].status != ECC_CLEAN);
    end
  end

  mdn_regs_errlog u_errlog (
      .clk                 (clk),
      .rst_n               (rst_n),
      .subch_regs_err_valid(log_err_valid),
      .subch_regs_err_rpt  (subch_regs_err_rpt),
      .core_log_pop        (log_pop),
      .log_core_valid      (log_valid),
      .log_core_head       (log_head),
      .log_core_count      (log_count),
      .log_core_overflow_q (log_overflow),
      .log_core_push       (log_push),
      .log_core_drop       (log_drop)
  );

  // counter order follows the register map
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      evt_pulse[s*EVT_SUBCH_NUM+0]  = subch_regs_evt[s].rd_cas;
      evt_pulse[s*EVT_SUBCH_NUM+1]  = subch_regs_evt[s].wr_cas;
      evt_pulse[s*EVT_SUBCH_NUM+2]  = subch_regs_evt[s].act;
      evt_pulse[s*EVT_SUBCH_NUM+3]  = subch_regs_evt[s].pre;
      evt_pulse[s*EVT_SUBCH_NUM+4]  = subch_regs_evt[s].refresh;
      evt_pulse[s*EVT_SUBCH_NUM+5]  = subch_regs_evt[s].rfm;
      evt_pulse[s*EVT_SUBCH_NUM+6]  = subch_regs_evt[s].corrected;
      evt_pulse[s*EVT_SUBCH_NUM+7]  = subch_regs_evt[s].uncorrectable;
      evt_pulse[s*EVT_SUBCH_NUM+8]  = subch_regs_evt[s].rd_timeout;
      evt_pulse[s*EVT_SUBCH_NUM+9]  = subch_regs_evt[s].turnaround;
      evt_pulse[s*EVT_SUBCH_NUM+10] = subch_regs_evt[s].fwd;
      evt_pulse[s*EVT_SUBCH_NUM+11] = subch_regs_evt[s].merge;
      evt_pulse[s*EVT_SUBCH_NUM+12] = subch_regs_evt[s].rh_drop;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      evt_pulse[NUM_SUBCH*EVT_SUBCH_NUM+p*EVT_PORT_NUM+0] = host_regs_evt[p].rd_line;
      evt_pulse[NUM_SUBCH*EVT_SUBCH_NUM+p*EVT_PORT_NUM+1] = host_regs_evt[p].wr_line;
      evt_pulse[NUM_SUBCH*EVT_SUBCH_NUM+p*EVT_PORT_NUM+2] = host_regs_evt[p].decerr;
      evt_pulse[NUM_SUBCH*EVT_SUBCH_NUM+p*EVT_PORT_NUM+3] = host_regs_evt[p].wlast_mismatch;
    end
  end

  mdn_regs_evt u_evt (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_evt_pulse  (evt_pulse),
      .evt_core_count_q(evt_count)
  );

  // interrupts
  logic [REG_DATA_W-1:0] int_set;
  logic [REG_DATA_W-1:0] int_clear;
  logic [REG_DATA_W-1:0] int_raw_d;
  logic [REG_DATA_W-1:0] int_status;
  logic int_raw_en;
  logic fatal_en;
  logic irq_error_q;
  logic irq_fatal_q;
  logic irq_protocol_q;

  always_comb begin
    int_set = '0;
    int_set[INT_LOG_BIT] = (log_push != '0);
    int_set[INT_LOG_OVERFLOW_BIT] = (log_drop != '0);
    int_set[INT_DEV_MARKED_BIT] = (dev_marked != '0);
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      int_set[INT_FATAL_BIT+s] = subch_regs_fatal[s] && !fatal_q[s];
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int_set[INT_WLAST_BIT+p] = host_regs_evt[p].wlast_mismatch;
    end
  end

  assign int_clear = (commit_q && (wr_kind_s2 == WR_INT_CLEAR)) ?
                     (wr_data_s2 & wr_mask_s2 & INT_MASK) : '0;
  assign int_raw_d = (int_raw_q & ~int_clear) | int_set;
  assign int_raw_en = (int_raw_d != int_raw_q);
  assign int_status = int_raw_q & cfg_q[CFG_INT_ENABLE];
  assign fatal_en = (subch_regs_fatal != fatal_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_raw_q <= '0;
      fatal_q <= '0;
      irq_error_q <= 1'b0;
      irq_fatal_q <= 1'b0;
      irq_protocol_q <= 1'b0;
    end else begin
      if (int_raw_en) int_raw_q <= int_raw_d;
      if (fatal_en) fatal_q <= subch_regs_fatal;
      irq_error_q <= ((int_status & INT_ERROR_MASK) != '0);
      irq_fatal_q <= ((int_status & INT_FATAL_MASK) != '0);
      irq_protocol_q <= ((int_status & INT_PROTOCOL_MASK) != '0);
    end
  end

  assign irq_error = irq_error_q;
  assign irq_fatal = irq_fatal_q;
  assign irq_protocol = irq_protocol_q;

  // decoded fields
  mdn_regs_cfg u_cfg (
      .core_cfg_words(cfg_q),
      .regs_cfg      (regs_cfg)
  );

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
