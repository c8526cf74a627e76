package mdn_wbuf_pkg;

  import mdn_pkg::*;

  // waiting forwards, host and fill
`ifdef MDN_FORMAL_SIZE
  localparam int unsigned FWD_DEPTH = 4;
`else
  localparam int unsigned FWD_DEPTH = 8;
`endif
  localparam int unsigned FWD_IDX_W = $clog2(FWD_DEPTH);
  localparam int unsigned FWD_OUT_DEPTH = 2;
  localparam int unsigned FWD_OUT_CNT_W = $clog2(FWD_OUT_DEPTH + 1);

  // decoded fills waiting for the RAM write port
  localparam int unsigned FILL_DEPTH = 2;
  localparam int unsigned FILL_CNT_W = $clog2(FILL_DEPTH + 1);

  // host reads keep this many read-queue entries for internal reads
  localparam int unsigned RQ_RESERVE = 1;

  // per-entry state beside the data RAM
  typedef struct packed {
    logic       valid;
    logic       youngest;
    logic       wb;
    logic       complete;
    logic       fill_bad;
    logic       picked;
    logic       fetched;
    mdn_coord_t coord;
  } mdn_wbuf_entry_t;

  // one waiting forward: a host read to a return slot, or a fill of a newer entry
  typedef struct packed {
    logic                 valid;
    logic                 fill;
    logic [WQ_IDX_W-1:0]  src;
    logic [WQ_IDX_W-1:0]  dst;
    logic [RB_SLOT_W-1:0] slot;
  } mdn_wbuf_fwd_t;

  // masked line update on the RAM write port
  typedef struct packed {
    logic [WQ_IDX_W-1:0]   entry;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0]  data;
  } mdn_wbuf_wr_t;

  // fill line waiting for the RAM write port
  typedef struct packed {
    logic [WQ_IDX_W-1:0]  entry;
    logic                 bad;
    logic [LINE_BITS-1:0] data;
  } mdn_wbuf_fill_t;

  // corrected host line waiting to pass the ordering point
  typedef struct packed {
    mdn_coord_t           coord;
    logic [LINE_BITS-1:0] data;
  } mdn_wbuf_wb_t;

  // forwarded line for the return buffer
  typedef struct packed {
    logic [RB_SLOT_W-1:0] slot;
    logic                 poison;
    logic [LINE_BITS-1:0] data;
  } mdn_wbuf_out_t;

endpackage
