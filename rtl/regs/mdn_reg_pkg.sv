// the register map is shared with software and testbenches, so not every constant is used here
// verilator lint_off UNUSEDPARAM
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-package-parameter"
// verilog_format: on
package mdn_reg_pkg;
  import mdn_pkg::*;

  // bus
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;

  // access pipeline, counted in wait cycles after the launch
  localparam int unsigned REG_WAIT_W = 3;
  localparam int unsigned REG_CORE_CYCLE = 2;
  localparam int unsigned REG_STAGE_CYCLE = 2;
  localparam int unsigned REG_RESP_CYCLE = 5;

  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
    logic [REG_STRB_W-1:0] strb;
  } mdn_reg_access_t;

  // read mux regions, selected one stage after the word mux
  localparam int unsigned RD_REGIONS = 4;

  typedef enum logic [1:0] {
    RD_MISC = 2'd0,
    RD_CFG  = 2'd1,
    RD_MRW  = 2'd2,
    RD_EVT  = 2'd3
  } mdn_reg_rd_region_e;

  // index of a committed word within its kind
  localparam int unsigned REG_WORD_IDX_W = 7;

  // kind of a committed write
  typedef enum logic [2:0] {
    WR_NONE       = 3'd0,
    WR_CFG        = 3'd1,
    WR_MRW        = 3'd2,
    WR_MARK       = 3'd3,
    WR_DEV_CNT    = 3'd4,
    WR_INT_CLEAR  = 3'd5,
    WR_INIT_START = 3'd6,
    WR_LOG_POP    = 3'd7
  } mdn_reg_wr_kind_e;

  // identification and control
  localparam logic [REG_ADDR_W-1:0] REG_ID_OFFSET = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION_OFFSET = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD_OFFSET = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_INIT_CTRL_OFFSET = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_INIT_STATUS_OFFSET = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS_OFFSET = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_PWR_STATUS_OFFSET = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_MARK_OFFSET = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_INT_RAW_OFFSET = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_INT_ENABLE_OFFSET = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_INT_STATUS_OFFSET = 12'h048;

  localparam logic [REG_DATA_W-1:0] REG_ID_RESET = 32'h4D44_4E35;
  localparam logic [REG_DATA_W-1:0] REG_VERSION_RESET = 32'h0001_0000;
  localparam logic [REG_DATA_W-1:0] REG_BUILD_RESET = {
    4'd0, 4'(NUM_RANKS), 4'(NUM_BA), 4'(NUM_BG), 8'(WQ_DEPTH), 8'(RQ_DEPTH)
  };
  localparam logic [REG_DATA_W-1:0] REG_INIT_CTRL_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_INIT_STATUS_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_STATUS_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_PWR_STATUS_RESET = 32'h0003_0000;
  localparam logic [REG_DATA_W-1:0] REG_MARK_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_INT_RAW_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_INT_ENABLE_RESET = 32'h0000_0000;
  localparam logic [REG_DATA_W-1:0] REG_INT_STATUS_RESET = 32'h0000_0000;

  // init state as read from INIT_STATUS
  typedef enum logic [1:0] {
    INIT_STATE_CONFIG  = 2'd0,
    INIT_STATE_RUNNING = 2'd1,
    INIT_STATE_DONE    = 2'd2
  } mdn_init_state_e;

  localparam int unsigned INIT_CTRL_START_BIT = 0;
  localparam int unsigned STATUS_BUSY_BIT = 2;

  // failed-device marks, one byte per subchannel and rank
  localparam int unsigned MARK_FIELD_W = 8;
  localparam int unsigned MARK_VALID_BIT = 7;

  // interrupt sources
  localparam int unsigned INT_LOG_BIT = 0;
  localparam int unsigned INT_LOG_OVERFLOW_BIT = 1;
  localparam int unsigned INT_DEV_MARKED_BIT = 2;
  localparam int unsigned INT_FATAL_BIT = 8;
  localparam int unsigned INT_WLAST_BIT = 16;
  localparam logic [REG_DATA_W-1:0] INT_ERROR_MASK = 32'h0000_0007;
  localparam logic [REG_DATA_W-1:0] INT_FATAL_MASK = 32'h0000_0300;
  localparam logic [REG_DATA_W-1:0] INT_PROTOCOL_MASK = 32'h0003_0000;
  localparam logic [REG_DATA_W-1:0] INT_MASK = INT_ERROR_MASK | INT_FATAL_MASK | INT_PROTOCOL_MASK;

  // power and Q-channel status from the power manager
  typedef struct packed {
    logic                           qactive;
    logic                           qdeny;
    logic                           qacceptn;
    logic                           qreqn;
    logic [2:0]                     q_state;
    logic [NUM_SUBCH-1:0]           phy_lp;
    logic [NUM_SUBCH*NUM_RANKS-1:0] self_refresh;
    logic [NUM_SUBCH*NUM_RANKS-1:0] power_down;
  } mdn_pwr_status_t;

  localparam int unsigned PWR_POWER_DOWN_POS = 0;
  localparam int unsigned PWR_SELF_REFRESH_POS = 4;
  localparam int unsigned PWR_PHY_LP_POS = 8;
  localparam int unsigned PWR_Q_STATE_POS = 12;
  localparam int unsigned PWR_QREQN_BIT = 16;
  localparam int unsigned PWR_QACCEPTN_BIT = 17;
  localparam int unsigned PWR_QDENY_BIT = 18;
  localparam int unsigned PWR_QACTIVE_BIT = 19;

  // configuration words
  localparam int unsigned CFG_NUM = 39;
  localparam int unsigned CFG_IDX_W = $clog2(CFG_NUM);

  localparam int unsigned CFG_INT_ENABLE = 0;
  localparam int unsigned CFG_TIM_ROW = 1;
  localparam int unsigned CFG_TIM_ACT = 2;
  localparam int unsigned CFG_TIM_CCD = 3;
  localparam int unsigned CFG_TIM_RECOV = 4;
  localparam int unsigned CFG_TIM_BUS = 5;
  localparam int unsigned CFG_TIM_PWR = 6;
  localparam int unsigned CFG_TIM_LAT = 7;
  localparam int unsigned CFG_TIM_RFC = 8;
  localparam int unsigned CFG_TIM_RFM = 9;
  localparam int unsigned CFG_TIM_LONG = 10;
  localparam int unsigned CFG_TIM_REFI = 11;
  localparam int unsigned CFG_MAP_BG = 12;
  localparam int unsigned CFG_MAP_BA = 13;
  localparam int unsigned CFG_MAP_COL0 = 14;
  localparam int unsigned CFG_MAP_COL1 = 15;
  localparam int unsigned CFG_MAP_ROW0 = 16;
  localparam int unsigned CFG_MAP_ROW1 = 17;
  localparam int unsigned CFG_MAP_ROW2 = 18;
  localparam int unsigned CFG_MAP_ROW3 = 19;
  localparam int unsigned CFG_MAP_ROW4 = 20;
  localparam int unsigned CFG_MAP_CTRL = 21;
  localparam int unsigned CFG_MAP_CAP = 22;
  localparam int unsigned CFG_ECC_MODE = 23;
  localparam int unsigned CFG_REF_CTRL = 24;
  localparam int unsigned CFG_INIT_CFG = 25;
  localparam int unsigned CFG_INIT_HOLD = 26;
  localparam int unsigned CFG_INIT_WAIT = 27;
  localparam int unsigned CFG_SCHED_PAGE = 28;
  localparam int unsigned CFG_SCHED_WM = 29;
  localparam int unsigned CFG_SCHED_AGE = 30;
  localparam int unsigned CFG_SCHED_QOS = 31;
  localparam int unsigned CFG_RH_CTRL = 32;
  localparam int unsigned CFG_RH_RAA = 33;
  localparam int unsigned CFG_SCRUB_CTRL = 34;
  localparam int unsigned CFG_SCRUB_INT = 35;
  localparam int unsigned CFG_DEV_THR = 36;
  localparam int unsigned CFG_PWR_CTRL = 37;
  localparam int unsigned CFG_PWR_SR_IDLE = 38;

  localparam logic [REG_ADDR_W-1:0] CFG_OFFSET[CFG_NUM] = '{
      12'h044,
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
      12'h118,
      12'h11C,
      12'h120,
      12'h124,
      12'h128,
      12'h140,
      12'h144,
      12'h148,
      12'h14C,
      12'h150,
      12'h154,
      12'h158,
      12'h15C,
      12'h160,
      12'h164,
      12'h168,
      12'h180,
      12'h184,
      12'h188,
      12'h18C,
      12'h190,
      12'h1C0,
      12'h1C4,
      12'h1C8,
      12'h1CC,
      12'h1D0,
      12'h1D4,
      12'h1D8,
      12'h1DC,
      12'h1E0,
      12'h1E4,
      12'h1E8
  };

  localparam logic [REG_DATA_W-1:0] CFG_RESET[CFG_NUM] = '{
      32'h0000_0000,
      32'h1E14_0A0A,
      32'h0008_0203,
      32'h0002_0C03,
      32'h0D12_1E05,
      32'h0303_0304,
      32'h0309_0505,
      32'h0012_0A0A,
      32'h004E_00B1,
      32'h004E_00B1,
      32'h0258_00B7,
      32'h0200_0924,
      32'h0002_0100,
      32'h0D0C_0403,
      32'h0807_0605,
      32'h000B_0A09,
      32'h1110_0F0E,
      32'h1514_1312,
      32'h1918_1716,
      32'h1D1C_1B1A,
      32'h0000_3F3F,
      32'h0000_0001,
      32'h0000_0400,
      32'h0000_0002,
      32'h0000_0401,
      32'h0000_0100,
      32'h0001_D4C0,
      32'h0009_27C0,
      32'h0000_2002,
      32'h0008_021E,
      32'h0000_0400,
      32'h0000_0C84,
      32'h0100_0002,
      32'h0040_0140,
      32'h0000_0001,
      32'h0000_BB80,
      32'h0000_0010,
      32'h0040_0003,
      32'h0009_27C0
  };

  localparam logic [REG_DATA_W-1:0] CFG_WRITE_MASK[CFG_NUM] = '{
      INT_MASK,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h003F_3F3F,
      32'h3F3F_3F3F,
      32'h3F3F_3F3F,
      32'h003F_3F3F,
      32'h3F3F_3F3F,
      32'h3F3F_3F3F,
      32'h3F3F_3F3F,
      32'h3F3F_3F3F,
      32'h0000_3F3F,
      32'h0000_0003,
      32'h0000_7FFF,
      32'h0000_0003,
      32'h0000_0F01,
      32'h0000_017F,
      32'h000F_FFFF,
      32'h000F_FFFF,
      32'h0000_FF03,
      32'h003F_3F3F,
      32'h0000_FFFF,
      32'h0000_0FFF,
      32'hFFFF_0003,
      32'h03FF_03FF,
      32'h0000_0001,
      32'h00FF_FFFF,
      32'h0000_00FF,
      32'hFFFF_0003,
      32'h00FF_FFFF
  };

  localparam logic [CFG_NUM-1:0] CFG_STATIC = {
    11'b000_0000_0000, 5'b1_1111, 11'b111_1111_1111, 11'b111_1111_1111, 1'b0
  };

  localparam logic [REG_ADDR_W-1:0] REG_ECC_MODE_OFFSET = CFG_OFFSET[CFG_ECC_MODE];
  localparam logic [REG_ADDR_W-1:0] REG_INIT_CFG_OFFSET = CFG_OFFSET[CFG_INIT_CFG];
  localparam logic [REG_ADDR_W-1:0] REG_SCHED_PAGE_OFFSET = CFG_OFFSET[CFG_SCHED_PAGE];

  // field positions in the configuration words
  localparam int unsigned SEL_FIELD_W = 8;
  localparam int unsigned TIME_FIELD_W = 8;
  localparam int unsigned TLONG_FIELD_W = 12;
  localparam int unsigned ECC_MODE_RESERVED = 3;
  localparam int unsigned PAGE_POLICY_RESERVED = 3;

  // mode-register write list
  localparam logic [REG_ADDR_W-1:0] REG_MRW_LIST_OFFSET = 12'h800;
  localparam logic [REG_DATA_W-1:0] REG_MRW_LIST_RESET = 32'hC000_0000;

  // device error counters, three words per subchannel and rank
  localparam logic [REG_ADDR_W-1:0] REG_DEV_CNT_OFFSET = 12'h200;
  localparam int unsigned DEV_CNT_GROUP_STRIDE = 16;
  localparam int unsigned DEV_CNT_WORDS = 3;
  localparam int unsigned DEV_CNT_W = 8;
  localparam int unsigned DEV_CNT_PER_WORD = REG_DATA_W / DEV_CNT_W;
  localparam int unsigned DEV_CNT_GROUPS = NUM_SUBCH * NUM_RANKS;
  localparam logic [REG_DATA_W-1:0] REG_DEV_CNT_RESET = 32'h0000_0000;

  // error log
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_HEAD0_OFFSET = 12'h300;
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_HEAD1_OFFSET = 12'h304;
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_HEAD2_OFFSET = 12'h308;
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_POP_OFFSET = 12'h30C;
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_STATUS_OFFSET = 12'h310;
  localparam logic [REG_ADDR_W-1:0] REG_ERRLOG_OVF_OFFSET = 12'h314;
  localparam logic [REG_DATA_W-1:0] REG_ERRLOG_RESET = 32'h0000_0000;

  localparam int unsigned ERRLOG_DEPTH = 8;
  localparam int unsigned ERRLOG_PTR_W = $clog2(ERRLOG_DEPTH);
  localparam int unsigned ERRLOG_CNT_W = ERRLOG_PTR_W + 1;
  localparam int unsigned ERRLOG_OVF_W = 32;
  localparam int unsigned SUBCH_W = $clog2(NUM_SUBCH);
  localparam logic [DEV_W-1:0] ERRLOG_NO_DEV = '1;

  typedef struct packed {
    logic [SUBCH_W-1:0] subch;
    mdn_err_rpt_t       rpt;
  } mdn_errlog_entry_t;

  // event counters
  localparam logic [REG_ADDR_W-1:0] REG_EVT_SUBCH_OFFSET = 12'h400;
  localparam logic [REG_ADDR_W-1:0] REG_EVT_PORT_OFFSET = 12'h480;
  localparam int unsigned EVT_SUBCH_STRIDE = 64;
  localparam int unsigned EVT_PORT_STRIDE = 32;
  localparam int unsigned EVT_SUBCH_NUM = $bits(mdn_subch_evt_t);
  localparam int unsigned EVT_PORT_NUM = $bits(mdn_port_evt_t);
  localparam int unsigned EVT_NUM = NUM_SUBCH * EVT_SUBCH_NUM + NUM_PORTS * EVT_PORT_NUM;
  localparam int unsigned EVT_IDX_W = $clog2(EVT_NUM);
  localparam logic [REG_DATA_W-1:0] REG_EVT_RESET = 32'h0000_0000;

endpackage
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
// verilator lint_on UNUSEDPARAM
