package mdn_host_pkg;
  import mdn_pkg::*;

  localparam int unsigned SIZE_W = 3;
  localparam int unsigned MAX_SIZE = LINE_OFS_W;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned LINEQ_DEPTH = 2;
  localparam int unsigned AWQ_DEPTH = 2;
  localparam int unsigned BTAG_SLOTS = 2 ** BTAG_W;
  localparam int unsigned BURST_LINES_W = AXI_LEN_W + 1;
  localparam int unsigned ROUT_DEPTH = 2;
  localparam int unsigned ROUT_CNT_W = 2;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } mdn_burst_e;

  // mapped line
  typedef struct packed {
    logic       subch;
    mdn_coord_t coord;
    logic       decerr;
  } mdn_map_line_t;

  // read line waiting for the crossbar
  typedef struct packed {
    logic                 subch;
    mdn_coord_t           coord;
    logic [PRIO_W-1:0]    prio;
    logic [RB_SLOT_W-1:0] slot;
  } mdn_host_rdline_t;

  // write line waiting for the crossbar
  typedef struct packed {
    logic                  subch;
    mdn_coord_t            coord;
    logic [PRIO_W-1:0]     prio;
    logic [BTAG_W-1:0]     btag;
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_BITS-1:0]  data;
  } mdn_host_wrline_t;

  // accepted write burst
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [SIZE_W-1:0]     size;
    mdn_burst_e            burst;
    logic [PRIO_W-1:0]     prio;
    logic [BTAG_W-1:0]     btag;
  } mdn_host_aw_t;

  // burst walk position
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]    beats_left;
    logic [SIZE_W-1:0]     size;
    mdn_burst_e            burst;
    logic [AXI_LEN_W-1:0]  len;
  } mdn_burst_pos_t;

  // one run of beats within a line
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [BEATS_W-1:0]     beats;
    logic                   last;
    logic [AXI_ADDR_W-1:0]  next_addr;
  } mdn_line_run_t;

  // read line context kept with its return slot
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] beat_max;
    logic                 last;
    logic                 decerr;
  } mdn_rbuf_alloc_t;

  // per-slot response
  typedef struct packed {
    mdn_axi_resp_e resp;
    logic          poison;
    logic          zero;
  } mdn_rbuf_resp_t;

  // line on its way to an R channel
  typedef struct packed {
    logic [RB_SLOT_W-1:0] slot;
    logic [AXI_ID_W-1:0]  id;
    logic [AXI_LEN_W-1:0] beat_max;
    logic                 last;
    mdn_rbuf_resp_t       resp;
  } mdn_rout_meta_t;

  // decoded or forwarded line held for the RAM write port
  typedef struct packed {
    logic [RB_SLOT_W-1:0] slot;
    mdn_rbuf_resp_t       resp;
  } mdn_rbuf_hold_t;

  // next run of beats of a burst that fall in one line
  function automatic mdn_line_run_t mdn_next_run(mdn_burst_pos_t pos);
    mdn_line_run_t                  run;
    logic          [    SIZE_W-1:0] size;
    logic          [AXI_ADDR_W-1:0] size_mask;
    logic          [AXI_ADDR_W-1:0] aligned;
    logic          [  LINE_OFS_W:0] line_room;
    logic          [   BEATS_W-1:0] to_line_end;
    logic          [PAGE_OFS_W-1:0] wrap_bytes;
    logic          [PAGE_OFS_W-1:0] wrap_mask;
    logic          [PAGE_OFS_W-1:0] step;
    logic          [PAGE_OFS_W-1:0] page_next;
    logic                           one_line;

    size = (pos.size > SIZE_W'(MAX_SIZE)) ? SIZE_W'(MAX_SIZE) : pos.size;
    size_mask = (AXI_ADDR_W'(1'b1) << size) - AXI_ADDR_W'(1'b1);
    aligned = pos.addr & ~size_mask;
    line_room = (LINE_OFS_W + 1)'(LINE_BYTES) - (LINE_OFS_W + 1)'(aligned[LINE_OFS_W-1:0]);
    to_line_end = BEATS_W'(line_room >> size);
    wrap_bytes = (PAGE_OFS_W'(pos.len[3:0]) + PAGE_OFS_W'(1'b1)) << size;
    wrap_mask = wrap_bytes - PAGE_OFS_W'(1'b1);
    one_line = pos.burst == BURST_FIXED
        || (pos.burst == BURST_WRAP && wrap_bytes <= PAGE_OFS_W'(LINE_BYTES));

    if (one_line || pos.beats_left <= to_line_end) begin
      run.beats = pos.beats_left;
    end else begin
      run.beats = to_line_end;
    end
    run.last = run.beats == pos.beats_left;
    run.line_addr = aligned[AXI_ADDR_W-1:LINE_OFS_W];

    step = PAGE_OFS_W'(run.beats) << size;
    page_next = aligned[PAGE_OFS_W-1:0] + step;
    run.next_addr = {aligned[AXI_ADDR_W-1:PAGE_OFS_W], page_next};
    if (pos.burst == BURST_WRAP) begin
      run.next_addr[PAGE_OFS_W-1:0] = (aligned[PAGE_OFS_W-1:0] & ~wrap_mask)
          | (page_next & wrap_mask);
    end
    return run;
  endfunction

endpackage
