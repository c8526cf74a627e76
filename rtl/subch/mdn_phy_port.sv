module mdn_phy_port
  import mdn_pkg::*;
(
    input logic clk,
    // the bound checker samples rst_n in its disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input mdn_timing_cfg_t cfg_timing,

    // issued commands from the scheduler's registered grant
    input mdn_slot_t sched_phy_row,
    input mdn_slot_t sched_phy_col,
    input mdn_rtag_t sched_phy_col_tag,

    // write data fetch and encoded write data
    output logic                 phy_wbuf_fetch_valid,
    output logic [ WQ_IDX_W-1:0] phy_wbuf_fetch_idx,
    input  logic                 enc_phy_valid,
    input  logic [LINE_CW_W-1:0] enc_phy_cw,

    // joined read lines to the decoder
    output logic                       phy_dec_valid,
    output logic       [LINE_CW_W-1:0] phy_dec_cw,
    output mdn_rtag_t                  phy_dec_tag,
    output mdn_coord_t                 phy_dec_coord,
    output logic                       phy_dec_fatal,
    output logic                       phy_fatal,

    // init, power and update handshakes
    input  logic init_phy_dram_rst_n,
    input  logic init_phy_init_start,
    output logic phy_init_complete,
    input  logic pwr_phy_lp_req,
    output logic phy_pwr_lp_ack,
    output logic phy_sched_phyupd_req,
    input  logic sched_phy_phyupd_ack,

    // DFI-style PHY port
    output mdn_slot_t [ NUM_SLOTS-1:0] dfi_cmd,
    output logic                       dfi_wrdata_en,
    output logic      [PHY_DATA_W-1:0] dfi_wrdata,
    output logic                       dfi_rddata_en,
    input  logic                       dfi_rddata_valid,
    input  logic      [PHY_DATA_W-1:0] dfi_rddata,
    output logic                       dfi_reset_n,
    output logic                       dfi_init_start,
    input  logic                       dfi_init_complete,
    output logic                       dfi_lp_req,
    input  logic                       dfi_lp_ack,
    output logic                       dfi_ctrlupd_req,
    input  logic                       dfi_ctrlupd_ack,
    input  logic                       dfi_phyupd_req,
    output logic                       dfi_phyupd_ack
);

  // longest twl and trl supported, in cycles
  localparam int unsigned LAT_MAX = 32;
  localparam int unsigned MIN_LAT = 4;
  // one RD every two cycles over LAT_MAX cycles of trl plus as long again of PHY return delay
  localparam int unsigned RD_FIFO_DEPTH = LAT_MAX;
  localparam int unsigned RD_PTR_W = $clog2(RD_FIFO_DEPTH);
  localparam int unsigned HALF_CW = NUM_CW / 2;
  localparam int unsigned NIBBLE_W = SYM_W / 2;
  localparam int unsigned COL_LOW_W = DCOL_W - COL_W;

  typedef struct packed {
    logic                valid;
    logic [WQ_IDX_W-1:0] idx;
  } phy_wr_stage_t;

  typedef struct packed {
    mdn_rtag_t  tag;
    mdn_coord_t coord;
  } phy_rd_entry_t;

  typedef logic [NUM_CW-1:0][NUM_DEV-1:0][SYM_W-1:0] phy_line_t;
  typedef logic [BEATS_PER_CYCLE-1:0][NUM_DEV-1:0][NIBBLE_W-1:0] phy_half_t;

  // codewords 4h..4h+3 to the beats of half h
  function automatic phy_half_t line_to_half(phy_line_t line, int half);
    phy_half_t beats;
    for (int b = 0; b < BEATS_PER_CYCLE; b++) begin
      for (int d = 0; d < NUM_DEV; d++) begin
        beats[b][d] = line[HALF_CW*half+b/2][d][NIBBLE_W*(b%2)+:NIBBLE_W];
      end
    end
    return beats;
  endfunction

  function automatic phy_line_t halves_to_line(phy_half_t first, phy_half_t second);
    phy_line_t line;
    for (int b = 0; b < BEATS_PER_CYCLE; b++) begin
      for (int d = 0; d < NUM_DEV; d++) begin
        line[b/2][d][NIBBLE_W*(b%2)+:NIBBLE_W] = first[b][d];
        line[HALF_CW+b/2][d][NIBBLE_W*(b%2)+:NIBBLE_W] = second[b][d];
      end
    end
    return line;
  endfunction

  mdn_slot_t                         sched_row_clean;
  mdn_slot_t                         sched_col_clean;
  logic                              sched_col_rd;
  logic                              sched_col_wr;
  logic                              slot_en;
  mdn_slot_t                         slot_row_q;
  mdn_slot_t                         slot_col_q;
  mdn_rtag_t                         slot_tag_q;
  logic                              slot_rd_q;
  logic                              slot_wr_q;

  phy_wr_stage_t [      LAT_MAX-1:0] wr_delay_q;
  logic                              wr_delay_en;
  logic          [      LAT_MAX-1:0] wr_delay_valid;
  logic          [       TIME_W-1:0] wr_fetch_tap;
  phy_wr_stage_t                     wr_fetch;
  logic                              wr_fetch_q1;
  logic                              wr_fetch_q2;
  logic                              wr_second_q;
  phy_half_t                         wr_high_q;
  logic                              wrdata_en_q;
  logic          [   PHY_DATA_W-1:0] wrdata_q;
  logic                              wrdata_load;

  logic          [      LAT_MAX-1:0] rd_delay_q;
  logic                              rd_delay_en;
  logic          [       TIME_W-1:0] rd_tap_first;
  logic          [       TIME_W-1:0] rd_tap_second;
  logic                              rddata_en_d;
  logic                              rddata_en_q;

  phy_rd_entry_t [RD_FIFO_DEPTH-1:0] rd_fifo_q;
  logic          [       RD_PTR_W:0] rd_wr_ptr_q;
  logic          [       RD_PTR_W:0] rd_rd_ptr_q;
  logic                              rd_fifo_empty;
  logic                              rd_fifo_full;
  logic                              rd_push;
  logic                              rd_pop;
  phy_rd_entry_t                     rd_push_entry;
  phy_rd_entry_t                     rd_head;

  logic                              rd_half_q;
  phy_half_t                         rd_low_q;
  logic                              rd_accept;
  logic                              rd_join;
  logic                              rd_drain;

  logic          [ RD_TIMEOUT_W-1:0] rd_wait_q;
  logic                              rd_waiting;
  logic                              rd_timeout;
  logic                              fatal_q;

  logic                              dec_valid_q;
  logic                              dec_fatal_q;
  logic          [    LINE_CW_W-1:0] dec_cw_q;
  mdn_rtag_t                         dec_tag_q;
  mdn_coord_t                        dec_coord_q;

  logic                              dram_rst_n_q;
  logic                              init_start_q;
  logic                              init_complete_q;
  logic                              lp_req_q;
  logic                              lp_ack_q;
  logic                              phyupd_req_q;
  logic                              phyupd_ack_q;

  // command slots
  assign sched_row_clean = (sched_phy_row.cmd == CMD_NOP) ? '0 : sched_phy_row;
  assign sched_col_clean = (sched_phy_col.cmd == CMD_NOP) ? '0 : sched_phy_col;
  assign sched_col_rd = (sched_phy_col.cmd == CMD_RD) || (sched_phy_col.cmd == CMD_RDA);
  assign sched_col_wr = (sched_phy_col.cmd == CMD_WR) || (sched_phy_col.cmd == CMD_WRA);
  assign slot_en = (sched_phy_row.cmd != CMD_NOP) || (sched_phy_col.cmd != CMD_NOP) ||
                   (slot_row_q.cmd != CMD_NOP) || (slot_col_q.cmd != CMD_NOP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_row_q <= '0;
      slot_col_q <= '0;
      slot_tag_q <= '0;
      slot_rd_q  <= 1'b0;
      slot_wr_q  <= 1'b0;
    end else if (slot_en) begin
      slot_row_q <= sched_row_clean;
      slot_col_q <= sched_col_clean;
      slot_tag_q <= sched_phy_col_tag;
      slot_rd_q  <= sched_col_rd;
      slot_wr_q  <= sched_col_wr;
    end
  end

  always_comb begin
    dfi_cmd = '0;
    dfi_cmd[ROW_SLOT] = slot_row_q;
    dfi_cmd[COL_SLOT] = slot_col_q;
  end

  // write fetch at C+twl-3: stage i holds the WR of cycle now-1-i
  always_comb begin
    for (int i = 0; i < LAT_MAX; i++) wr_delay_valid[i] = wr_delay_q[i].valid;
  end
  assign wr_delay_en = slot_wr_q || (wr_delay_valid != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_delay_q <= '0;
    end else if (wr_delay_en) begin
      wr_delay_q[0] <= '{valid: slot_wr_q, idx: slot_tag_q.idx[WQ_IDX_W-1:0]};
      for (int i = 1; i < LAT_MAX; i++) wr_delay_q[i] <= wr_delay_q[i-1];
    end
  end

  assign wr_fetch_tap = cfg_timing.twl - TIME_W'(MIN_LAT);

  always_comb begin
    wr_fetch = '0;
    for (int i = 0; i < LAT_MAX; i++) begin
      if (wr_fetch_tap == TIME_W'(i)) wr_fetch = wr_delay_q[i];
    end
  end

  assign phy_wbuf_fetch_valid = wr_fetch.valid;
  assign phy_wbuf_fetch_idx   = wr_fetch.idx;

  // encoded line in C+twl-1, beats out in C+twl and C+twl+1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fetch_q1 <= 1'b0;
      wr_fetch_q2 <= 1'b0;
      wr_second_q <= 1'b0;
      wrdata_en_q <= 1'b0;
    end else begin
      wr_fetch_q1 <= wr_fetch.valid;
      wr_fetch_q2 <= wr_fetch_q1;
      wr_second_q <= wr_fetch_q2;
      wrdata_en_q <= wr_fetch_q2 || wr_second_q;
    end
  end

  assign wrdata_load = wr_fetch_q2 || wr_second_q;

  always_ff @(posedge clk) begin
    if (wr_fetch_q2) wr_high_q <= line_to_half(enc_phy_cw, 1);
    if (wrdata_load) wrdata_q <= wr_fetch_q2 ? line_to_half(enc_phy_cw, 0) : wr_high_q;
  end

  assign dfi_wrdata_en = wrdata_en_q;
  assign dfi_wrdata = wrdata_q;

  // read data enable in C+trl and C+trl+1
  assign rd_delay_en = slot_rd_q || (rd_delay_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_delay_q <= '0;
    else if (rd_delay_en) rd_delay_q <= {rd_delay_q[LAT_MAX-2:0], slot_rd_q};
  end

  assign rd_tap_first  = cfg_timing.trl - TIME_W'(2);
  assign rd_tap_second = cfg_timing.trl - TIME_W'(1);

  always_comb begin
    rddata_en_d = 1'b0;
    for (int i = 0; i < LAT_MAX; i++) begin
      if ((rd_tap_first == TIME_W'(i) || rd_tap_second == TIME_W'(i)) && rd_delay_q[i]) begin
        rddata_en_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rddata_en_q <= 1'b0;
    else rddata_en_q <= rddata_en_d;
  end

  assign dfi_rddata_en = rddata_en_q;

  // outstanding reads in issue order
  assign rd_push_entry.tag = slot_tag_q;
  assign rd_push_entry.coord = '{
          rank: slot_col_q.rank,
          bg: slot_col_q.bg,
          bank: slot_col_q.bank,
          row: slot_col_q.row,
          col: slot_col_q.col[DCOL_W-1:COL_LOW_W]
      };

  assign rd_fifo_empty = (rd_wr_ptr_q == rd_rd_ptr_q);
  assign rd_fifo_full = (rd_wr_ptr_q[RD_PTR_W] != rd_rd_ptr_q[RD_PTR_W]) &&
                        (rd_wr_ptr_q[RD_PTR_W-1:0] == rd_rd_ptr_q[RD_PTR_W-1:0]);
  assign rd_push = slot_rd_q && !rd_fifo_full;
  assign rd_head = rd_fifo_q[rd_rd_ptr_q[RD_PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (rd_push) rd_fifo_q[rd_wr_ptr_q[RD_PTR_W-1:0]] <= rd_push_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wr_ptr_q <= '0;
      rd_rd_ptr_q <= '0;
    end else begin
      if (rd_push) rd_wr_ptr_q <= rd_wr_ptr_q + 1'b1;
      if (rd_pop) rd_rd_ptr_q <= rd_rd_ptr_q + 1'b1;
    end
  end

  // join the two halves of a burst
  assign rd_accept = dfi_rddata_valid && !fatal_q && !rd_fifo_empty;
  assign rd_join = rd_accept && rd_half_q;
  assign rd_drain = fatal_q && !rd_fifo_empty;
  assign rd_pop = rd_join || rd_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_half_q <= 1'b0;
    else if (fatal_q) rd_half_q <= 1'b0;
    else if (rd_accept) rd_half_q <= !rd_half_q;
  end

  always_ff @(posedge clk) begin
    if (rd_accept && !rd_half_q) rd_low_q <= dfi_rddata;
  end

  // read timeout, zero turns it off
  assign rd_waiting = !fatal_q && !rd_fifo_empty && !dfi_rddata_valid;
  assign rd_timeout = rd_waiting && (cfg_timing.trd_timeout != '0) &&
                      ({1'b0, rd_wait_q} + 1'b1 >= {1'b0, cfg_timing.trd_timeout});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_wait_q <= '0;
    else if (rd_waiting) rd_wait_q <= rd_wait_q + 1'b1;
    else if (rd_wait_q != '0) rd_wait_q <= '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fatal_q <= 1'b0;
    else if (rd_timeout) fatal_q <= 1'b1;
  end

  assign phy_fatal = fatal_q;

  // line to the decoder, zero data once failed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= 1'b0;
      dec_fatal_q <= 1'b0;
    end else begin
      dec_valid_q <= rd_pop;
      if (rd_pop) dec_fatal_q <= rd_drain;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pop) begin
      dec_cw_q <= rd_drain ? '0 : halves_to_line(rd_low_q, dfi_rddata);
      dec_tag_q <= rd_head.tag;
      dec_coord_q <= rd_head.coord;
    end
  end

  assign phy_dec_valid = dec_valid_q;
  assign phy_dec_cw = dec_cw_q;
  assign phy_dec_tag = dec_tag_q;
  assign phy_dec_coord = dec_coord_q;
  assign phy_dec_fatal = dec_fatal_q;

  // handshakes through one register each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_rst_n_q <= 1'b0;
      init_start_q <= 1'b0;
      init_complete_q <= 1'b0;
      lp_req_q <= 1'b0;
      lp_ack_q <= 1'b0;
      phyupd_req_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
    end else begin
      dram_rst_n_q <= init_phy_dram_rst_n;
      init_start_q <= init_phy_init_start;
      init_complete_q <= dfi_init_complete;
      lp_req_q <= pwr_phy_lp_req;
      lp_ack_q <= dfi_lp_ack;
      phyupd_req_q <= dfi_phyupd_req;
      phyupd_ack_q <= sched_phy_phyupd_ack;
    end
  end

  assign dfi_reset_n = dram_rst_n_q;
  assign dfi_init_start = init_start_q;
  assign phy_init_complete = init_complete_q;
  assign dfi_lp_req = lp_req_q;
  assign phy_pwr_lp_ack = lp_ack_q;
  assign phy_sched_phyupd_req = phyupd_req_q;
  assign dfi_phyupd_ack = phyupd_ack_q;

  // the controller requests no update of its own
  assign dfi_ctrlupd_req = 1'b0;

  // verilator lint_off UNUSEDSIGNAL
  // the update acknowledge has no request to answer, the low column bits are zero by rule,
  // and enc_phy_valid is implied by the fetch two cycles earlier
  logic phy_unused;
  assign phy_unused = dfi_ctrlupd_ack ^ (^slot_col_q.col[COL_LOW_W-1:0]) ^ (^slot_col_q.payload) ^
                      enc_phy_valid ^ (^cfg_timing);
  // verilator lint_on UNUSEDSIGNAL

endmodule
