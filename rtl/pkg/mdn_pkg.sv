package mdn_pkg;

  // build size
`ifdef MDN_FORMAL_SIZE
  localparam int unsigned NUM_BG = 2;
  localparam int unsigned NUM_BA = 2;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned RB_SLOTS = 8;
  localparam int unsigned TIME_W = 4;
  localparam int unsigned TLONG_W = 4;
  localparam int unsigned ROW_W = 3;
`else
  localparam int unsigned NUM_BG = 8;
  localparam int unsigned NUM_BA = 4;
  localparam int unsigned RQ_DEPTH = 32;
  localparam int unsigned WQ_DEPTH = 32;
  localparam int unsigned RB_SLOTS = 64;
  localparam int unsigned TIME_W = 8;
  localparam int unsigned TLONG_W = 12;
  localparam int unsigned ROW_W = 18;
`endif

  localparam int unsigned NUM_RANKS = 2;
  localparam int unsigned NUM_SUBCH = 2;
  localparam int unsigned NUM_PORTS = 2;

  localparam int unsigned RANK_W = $clog2(NUM_RANKS);
  localparam int unsigned BG_W = $clog2(NUM_BG);
  localparam int unsigned BA_W = $clog2(NUM_BA);
  localparam int unsigned BANKS_PER_RANK = NUM_BG * NUM_BA;
  localparam int unsigned NUM_BANKS = NUM_RANKS * BANKS_PER_RANK;
  localparam int unsigned BANK_IDX_W = RANK_W + BG_W + BA_W;
  localparam int unsigned RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int unsigned WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int unsigned CQ_DEPTH = RQ_DEPTH + WQ_DEPTH;
  localparam int unsigned RB_SLOT_W = $clog2(RB_SLOTS);
  localparam int unsigned TAG_IDX_W = (RB_SLOT_W > WQ_IDX_W) ? RB_SLOT_W : WQ_IDX_W;

  // line column is the burst address, C10..C4 of the device column
  localparam int unsigned COL_W = 7;
  localparam int unsigned DCOL_W = 11;
  localparam int unsigned MR_PAYLOAD_W = 16;

  // host side
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_RUSER_W = 1;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_OFS_W = $clog2(LINE_BYTES);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFS_W;
  localparam int unsigned LINE_ADDR_SEL_W = $clog2(LINE_ADDR_W);
  localparam int unsigned PRIO_W = 2;
  localparam int unsigned BTAG_W = 4;
  localparam int unsigned CAP_W = 15;
  localparam int unsigned CAP_SHIFT = 20;

  // data layout and code
  localparam int unsigned NUM_DEV = 10;
  localparam int unsigned NUM_DATA_DEV = 8;
  localparam int unsigned DEV_W = 4;
  localparam int unsigned BEAT_W = NUM_DEV * 4;
  localparam int unsigned BEATS_PER_CYCLE = 8;
  localparam int unsigned PHY_DATA_W = BEAT_W * BEATS_PER_CYCLE;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned NUM_CW = 8;
  localparam int unsigned CW_W = NUM_DEV * SYM_W;
  localparam int unsigned LINE_CW_W = NUM_CW * CW_W;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned ROW_SLOT = 0;
  localparam int unsigned COL_SLOT = 2;

  // maintenance and power
  localparam int unsigned MRW_LIST_DEPTH = 64;
  localparam int unsigned MRW_IDX_W = $clog2(MRW_LIST_DEPTH);
  localparam int unsigned REF_DEBT_W = 5;
  localparam int unsigned RH_PROB_W = 16;
  localparam int unsigned RAA_W = 10;
  localparam int unsigned IDLE_W = 16;
  localparam int unsigned SCRUB_INT_W = 24;
  localparam int unsigned INIT_DELAY_W = 20;
  localparam int unsigned RD_TIMEOUT_W = 12;
  localparam int unsigned ERR_CNT_W = 8;
  localparam int unsigned EVT_CNT_W = 32;

  // command types on the PHY slots
  typedef enum logic [4:0] {
    CMD_NOP   = 5'd0,
    CMD_ACT   = 5'd1,
    CMD_PREPB = 5'd2,
    CMD_PREAB = 5'd3,
    CMD_PRESB = 5'd4,
    CMD_REFAB = 5'd5,
    CMD_REFSB = 5'd6,
    CMD_RFMAB = 5'd7,
    CMD_RFMSB = 5'd8,
    CMD_RD    = 5'd9,
    CMD_RDA   = 5'd10,
    CMD_WR    = 5'd11,
    CMD_WRA   = 5'd12,
    CMD_MRW   = 5'd13,
    CMD_MRR   = 5'd14,
    CMD_MPC   = 5'd15,
    CMD_SRE   = 5'd16,
    CMD_SRX   = 5'd17,
    CMD_PDE   = 5'd18,
    CMD_PDX   = 5'd19
  } mdn_cmd_e;

  typedef enum logic [1:0] {
    SRC_HOST  = 2'd0,
    SRC_FILL  = 2'd1,
    SRC_SCRUB = 2'd2,
    SRC_WB    = 2'd3
  } mdn_src_e;

  typedef enum logic [1:0] {
    PAGE_OPEN    = 2'd0,
    PAGE_CLOSED  = 2'd1,
    PAGE_TIMEOUT = 2'd2
  } mdn_page_e;

  typedef enum logic [1:0] {
    ECC_OFF     = 2'd0,
    ECC_DETECT  = 2'd1,
    ECC_CORRECT = 2'd2
  } mdn_ecc_mode_e;

  typedef enum logic [1:0] {
    ECC_CLEAN     = 2'd0,
    ECC_CORRECTED = 2'd1,
    ECC_UNCORR    = 2'd2,
    ECC_FATAL     = 2'd3
  } mdn_ecc_status_e;

  typedef enum logic [1:0] {
    RH_OFF   = 2'd0,
    RH_ADJ1  = 2'd1,
    RH_ADJ2  = 2'd2,
    RH_RFM   = 2'd3
  } mdn_rh_resp_e;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } mdn_axi_resp_e;

  typedef enum logic [1:0] {
    MRW_KIND_MRW  = 2'd0,
    MRW_KIND_MPC  = 2'd1,
    MRW_KIND_WAIT = 2'd2,
    MRW_KIND_END  = 2'd3
  } mdn_mrw_kind_e;

  typedef enum logic [2:0] {
    QSTATE_RUN      = 3'd0,
    QSTATE_REQUEST  = 3'd1,
    QSTATE_STOPPED  = 3'd2,
    QSTATE_EXIT     = 3'd3,
    QSTATE_DENIED   = 3'd4,
    QSTATE_CONTINUE = 3'd5
  } mdn_qstate_e;

  // DRAM coordinates of one line within a subchannel
  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BG_W-1:0]   bg;
    logic [BA_W-1:0]   bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } mdn_coord_t;

  // one PHY command slot
  typedef struct packed {
    mdn_cmd_e                cmd;
    logic [RANK_W-1:0]       rank;
    logic [BG_W-1:0]         bg;
    logic [BA_W-1:0]         bank;
    logic [ROW_W-1:0]        row;
    logic [DCOL_W-1:0]       col;
    logic [MR_PAYLOAD_W-1:0] payload;
  } mdn_slot_t;

  // read return tag, carried from the queue through the PHY port and decoder
  typedef struct packed {
    mdn_src_e             src;
    logic [TAG_IDX_W-1:0] idx;
  } mdn_rtag_t;

  // line request from the host side into a subchannel's ordering point
  typedef struct packed {
    logic                  write;
    logic                  port;
    mdn_coord_t            coord;
    logic [PRIO_W-1:0]     prio;
    logic [RB_SLOT_W-1:0]  slot;
    logic [BTAG_W-1:0]     btag;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0]  data;
  } mdn_line_req_t;

  // command queue insertion from the ordering point
  typedef struct packed {
    mdn_coord_t        coord;
    logic [PRIO_W-1:0] prio;
    mdn_rtag_t         tag;
  } mdn_cq_ins_t;

  // row-class command request from a maintenance, init or power source
  typedef struct packed {
    mdn_cmd_e                cmd;
    logic                    forced;
    logic [RANK_W-1:0]       rank;
    logic [BG_W-1:0]         bg;
    logic [BA_W-1:0]         bank;
    logic [ROW_W-1:0]        row;
    logic [MR_PAYLOAD_W-1:0] payload;
  } mdn_rowreq_t;

  // decoded read line with its report
  typedef struct packed {
    mdn_rtag_t            tag;
    mdn_coord_t           coord;
    mdn_ecc_status_e      status;
    logic [DEV_W-1:0]     dev;
    logic [2:0]           cw;
    logic [2*SYM_W-1:0]   synd;
    logic [LINE_BITS-1:0] data;
  } mdn_rdline_t;

  // error report to the error manager and log
  typedef struct packed {
    mdn_ecc_status_e    status;
    mdn_src_e           src;
    mdn_coord_t         coord;
    logic [DEV_W-1:0]   dev;
    logic [2:0]         cw;
    logic [2*SYM_W-1:0] synd;
  } mdn_err_rpt_t;

  // mode-register write list entry
  typedef struct packed {
    mdn_mrw_kind_e           kind;
    logic [13:0]             rsvd;
    logic [MR_PAYLOAD_W-1:0] payload;
  } mdn_mrw_entry_t;

  // timing values, all in controller cycles
  typedef struct packed {
    logic [TIME_W-1:0]  trcd;
    logic [TIME_W-1:0]  trp;
    logic [TIME_W-1:0]  tras;
    logic [TIME_W-1:0]  trc;
    logic [TIME_W-1:0]  trtp;
    logic [TIME_W-1:0]  twr;
    logic [TIME_W-1:0]  tccd_l;
    logic [TIME_W-1:0]  tccd_l_wr;
    logic [TIME_W-1:0]  tccd_s;
    logic [TIME_W-1:0]  trrd_l;
    logic [TIME_W-1:0]  trrd_s;
    logic [TIME_W-1:0]  twtr_l;
    logic [TIME_W-1:0]  twtr_s;
    logic [TIME_W-1:0]  tfaw;
    logic [TIME_W-1:0]  trtw;
    logic [TIME_W-1:0]  trdrd_rank;
    logic [TIME_W-1:0]  twrwr_rank;
    logic [TIME_W-1:0]  twrrd_rank;
    logic [TLONG_W-1:0] trfc;
    logic [TLONG_W-1:0] trfcsb;
    logic [TLONG_W-1:0] trfm;
    logic [TLONG_W-1:0] trfmsb;
    logic [TIME_W-1:0]  txp;
    logic [TLONG_W-1:0] txs;
    logic [TIME_W-1:0]  tpd;
    logic [TIME_W-1:0]  tmrd;
    logic [TIME_W-1:0]  tmrw;
    logic [TLONG_W-1:0] tzqcal;
    logic [TIME_W-1:0]  tzqlat;
    logic [TLONG_W-1:0] trefi;
    logic [TIME_W-1:0]  twl;
    logic [TIME_W-1:0]  trl;
    logic [RD_TIMEOUT_W-1:0] trd_timeout;
  } mdn_timing_cfg_t;

  // address map: each coordinate bit names the line-address bit it takes
  typedef struct packed {
    logic [LINE_ADDR_SEL_W-1:0]             subch_sel;
    logic [RANK_W-1:0][LINE_ADDR_SEL_W-1:0] rank_sel;
    logic [BG_W-1:0][LINE_ADDR_SEL_W-1:0]   bg_sel;
    logic [BA_W-1:0][LINE_ADDR_SEL_W-1:0]   bank_sel;
    logic [COL_W-1:0][LINE_ADDR_SEL_W-1:0]  col_sel;
    logic [ROW_W-1:0][LINE_ADDR_SEL_W-1:0]  row_sel;
    logic                                   xor_en;
    logic                                   two_ranks;
    logic [CAP_W-1:0]                       capacity;
  } mdn_map_cfg_t;

  typedef struct packed {
    mdn_page_e                   page_policy;
    logic [TIME_W-1:0]           page_timeout;
    logic [WQ_IDX_W:0]           wm_high;
    logic [WQ_IDX_W:0]           wm_low;
    logic [WQ_IDX_W:0]           batch_min;
    logic [IDLE_W-1:0]           age_limit;
    logic [2:0][AXI_QOS_W-1:0]   qos_thr;
  } mdn_sched_cfg_t;

  typedef struct packed {
    logic                    sb_mode;
    logic [3:0]              limit;
  } mdn_ref_cfg_t;

  typedef struct packed {
    mdn_rh_resp_e            resp;
    logic [RH_PROB_W-1:0]    prob;
    logic [RAA_W-1:0]        raa_thr;
    logic [RAA_W-1:0]        raa_dec;
  } mdn_rh_cfg_t;

  typedef struct packed {
    mdn_ecc_mode_e           mode;
    logic                    scrub_en;
    logic [SCRUB_INT_W-1:0]  scrub_interval;
    logic [ERR_CNT_W-1:0]    dev_thr;
  } mdn_ecc_cfg_t;

  typedef struct packed {
    logic                    pd_en;
    logic [IDLE_W-1:0]       pd_idle;
    logic                    sr_en;
    logic [SCRUB_INT_W-1:0]  sr_idle;
  } mdn_pwr_cfg_t;

  typedef struct packed {
    logic [INIT_DELAY_W-1:0] reset_hold;
    logic [INIT_DELAY_W-1:0] reset_wait;
    logic [MRW_IDX_W:0]      mrw_count;
    logic                    zq_en;
  } mdn_init_cfg_t;

  // decoded register fields
  typedef struct packed {
    mdn_timing_cfg_t timing;
    mdn_map_cfg_t    map;
    mdn_sched_cfg_t  sched;
    mdn_ref_cfg_t    refresh;
    mdn_rh_cfg_t     rh;
    mdn_ecc_cfg_t    ecc;
    mdn_pwr_cfg_t    pwr;
    mdn_init_cfg_t   init;
  } mdn_cfg_t;

  // failed-device marks of one subchannel
  typedef struct packed {
    logic [NUM_RANKS-1:0]            valid;
    logic [NUM_RANKS-1:0][DEV_W-1:0] dev;
  } mdn_mark_t;

  // event pulses for the status counters
  typedef struct packed {
    logic rd_cas;
    logic wr_cas;
    logic act;
    logic pre;
    logic refresh;
    logic rfm;
    logic corrected;
    logic uncorrectable;
    logic rd_timeout;
    logic turnaround;
    logic fwd;
    logic merge;
    logic rh_drop;
  } mdn_subch_evt_t;

  typedef struct packed {
    logic rd_line;
    logic wr_line;
    logic decerr;
    logic wlast_mismatch;
  } mdn_port_evt_t;

endpackage
