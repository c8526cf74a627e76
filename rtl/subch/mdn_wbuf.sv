module mdn_wbuf
  import mdn_pkg::*;
  import mdn_wbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line requests from the crossbar
    input  logic          host_wbuf_req_valid,
    input  mdn_line_req_t host_wbuf_req,
    output logic          wbuf_host_rd_ready,
    output logic          wbuf_host_wr_ready,

    // write lines past the ordering point, for B responses
    output logic              wbuf_host_wdone_valid,
    output logic              wbuf_host_wdone_port,
    output logic [BTAG_W-1:0] wbuf_host_wdone_btag,

    // forwarded read lines to the return buffer
    output logic                 wbuf_host_fwd_valid,
    input  logic                 host_wbuf_fwd_ready,
    output logic [RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    output logic                 wbuf_host_fwd_poison,
    output logic [LINE_BITS-1:0] wbuf_host_fwd_data,

    // command queue insertion
    output logic                       wbuf_cmdq_rd_ins_valid,
    output logic        [RQ_IDX_W-1:0] wbuf_cmdq_rd_ins_idx,
    output mdn_cq_ins_t                wbuf_cmdq_rd_ins,
    output logic                       wbuf_cmdq_wr_ins_valid,
    output logic        [WQ_IDX_W-1:0] wbuf_cmdq_wr_ins_idx,
    output mdn_cq_ins_t                wbuf_cmdq_wr_ins,
    input  logic        [RQ_DEPTH-1:0] cmdq_wbuf_rq_free,
    output logic        [WQ_DEPTH-1:0] wbuf_cmdq_wr_ready,

    // registered grant of a WR or WRA
    input logic                sched_wbuf_wr_pick_valid,
    input logic [WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx,

    // write data fetch, timed by the PHY port
    input  logic                 phy_wbuf_fetch_valid,
    input  logic [ WQ_IDX_W-1:0] phy_wbuf_fetch_idx,
    output logic                 wbuf_enc_valid,
    output logic [LINE_BITS-1:0] wbuf_enc_data,
    output logic                 wbuf_enc_poison,

    // decoded lines: fills, and corrected host reads for write-back
    input logic        dec_wbuf_valid,
    // the error report fields go to the error manager, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input mdn_rdline_t dec_wbuf_line,
    /* verilator lint_on UNUSEDSIGNAL */

    // status
    output logic wbuf_pwr_busy,
    output logic wbuf_evt_fwd,
    output logic wbuf_evt_merge
);

  // entry table
  mdn_wbuf_entry_t [  WQ_DEPTH-1:0]                 entry_q;
  logic            [  WQ_DEPTH-1:0][LINE_BYTES-1:0] entry_strb_q;
  logic            [  WQ_DEPTH-1:0]                 entry_valid;
  logic            [  WQ_DEPTH-1:0]                 entry_complete;
  logic            [  WQ_DEPTH-1:0]                 entry_picked;
  logic            [  WQ_DEPTH-1:0]                 entry_wb;
  logic            [  WQ_DEPTH-1:0]                 entry_poison;
  logic            [  WQ_DEPTH-1:0]                 entry_release;
  logic            [  WQ_DEPTH-1:0]                 entry_busy;
  logic            [  WQ_DEPTH-1:0]                 entry_pick;
  logic            [  WQ_DEPTH-1:0]                 entry_fetch;
  logic            [  WQ_DEPTH-1:0]                 entry_fill;
  logic            [  WQ_DEPTH-1:0]                 entry_free_first;
  logic            [  WQ_DEPTH-1:0]                 fwd_order_wait;
  logic            [  WQ_DEPTH-1:0]                 entry_ready_q;

  // ordering point
  logic                                             req_rd_s1;
  logic                                             req_wr_s1;
  logic                                             wb_go_s1;
  mdn_coord_t                                       coord_s1;
  logic            [  WQ_DEPTH-1:0]                 match_s1;
  logic            [  WQ_DEPTH-1:0]                 hit_s1;
  logic                                             hit_any_s1;
  logic            [  WQ_IDX_W-1:0]                 hit_idx_s1;
  logic                                             open_s1;
  logic                                             full_s1;
  logic                                             merge_s1;
  logic                                             alloc_s1;
  logic            [  WQ_DEPTH-1:0]                 alloc_vec_s1;
  logic            [  WQ_IDX_W-1:0]                 alloc_idx_s1;
  logic            [  WQ_DEPTH-1:0]                 merge_vec_s1;
  logic            [  WQ_DEPTH-1:0]                 supersede_s1;
  logic                                             wb_pass_s1;
  logic                                             write_pass_s1;
  logic                                             fwd_alloc_s1;
  mdn_wbuf_fwd_t                                    fwd_slot_s1;
  logic                                             rq_ins_s1;
  logic            [  RQ_IDX_W-1:0]                 rq_idx_s1;
  mdn_rtag_t                                        rq_tag_s1;
  logic            [LINE_BYTES-1:0]                 strb_s1;

  // read-queue indices
  logic            [  RQ_DEPTH-1:0]                 rq_mask;
  logic            [  RQ_DEPTH-1:0]                 rq_avail;
  logic                                             rq_prev_valid_q;
  logic            [  RQ_IDX_W-1:0]                 rq_prev_idx_q;

  // insertion and done registers
  logic                                             rd_ins_valid_q;
  logic            [  RQ_IDX_W-1:0]                 rd_ins_idx_q;
  mdn_cq_ins_t                                      rd_ins_q;
  logic                                             wr_ins_valid_q;
  logic            [  WQ_IDX_W-1:0]                 wr_ins_idx_q;
  mdn_cq_ins_t                                      wr_ins_q;
  logic                                             wdone_valid_q;
  logic                                             wdone_port_q;
  logic            [    BTAG_W-1:0]                 wdone_btag_q;
  logic                                             evt_fwd_q;
  logic                                             evt_merge_q;

  // RAM write port
  logic                                             s2_valid_q;
  logic                                             s2_valid_d;
  mdn_wbuf_wr_t                                     s2_q;
  mdn_wbuf_wr_t                                     s2_d;
  logic            [FILL_CNT_W-1:0]                 fill_count_q;
  logic            [FILL_CNT_W-1:0]                 fill_count_d;
  logic                                             fill_head_q;
  logic                                             fill_tail;
  mdn_wbuf_fill_t  [FILL_DEPTH-1:0]                 fill_mem_q;
  mdn_wbuf_fill_t                                   fill_head;
  logic                                             fill_valid;
  logic                                             s2_wait_q;
  logic                                             fwd_order_fill_valid;
  mdn_wbuf_fill_t                                   fwd_order_fill;
  logic                                             fwd_order_fill_pending;
  logic                                             fill_load;
  logic                                             fill_write;
  logic                                             s2_write;
  logic                                             fwd_fill_write;
  logic                                             s2_load;
  logic                                             ram_wr_en;
  logic            [  WQ_IDX_W-1:0]                 ram_wr_addr;
  logic            [ LINE_BITS-1:0]                 ram_wr_data;
  logic            [LINE_BYTES-1:0]                 ram_wr_be;
  logic            [  WQ_IDX_W-1:0]                 fill_entry;
  logic                                             fill_bad;
  logic                                             fwd_ram_rd_en;
  logic            [  WQ_IDX_W-1:0]                 fwd_ram_rd_addr;
  logic            [ LINE_BITS-1:0]                 ram_fwd_rd_data;

  // write-back
  logic                                             wb_valid_q;
  mdn_wbuf_wb_t                                     wb_q;
  logic                                             wb_load;
  logic                                             wb_valid_d;
  logic                                             wb_slot_q;
  logic                                             wb_slot_d;
  logic            [  RB_SLOTS-1:0]                 rd_clean_q;
  logic                                             rd_clean_en;

  // readies
  logic                                             fwd_order_free_one;
  logic                                             fwd_order_free_two;
  logic                                             fwd_order_busy;
  logic                                             host_rd_ready_q;
  logic                                             host_wr_ready_q;
  logic                                             write_port_ok;
  logic                                             entry_ok;
  logic                                             fwd_ok;
  logic                                             rq_rd_ok;
  logic                                             rq_wr_ok;

  // entry views
  always_comb begin
    for (int unsigned e = 0; e < WQ_DEPTH; e++) begin
      entry_valid[e] = entry_q[e].valid;
      entry_complete[e] = entry_q[e].complete;
      entry_picked[e] = entry_q[e].picked;
      entry_wb[e] = entry_q[e].wb;
      entry_poison[e] = entry_q[e].fill_bad & ~&entry_strb_q[e];
      entry_release[e] = entry_q[e].valid & entry_q[e].fetched & ~fwd_order_wait[e];
      entry_busy[e] = s2_valid_q & (s2_q.entry == WQ_IDX_W'(e));
      entry_pick[e] = sched_wbuf_wr_pick_valid & (sched_wbuf_wr_pick_idx == WQ_IDX_W'(e));
      entry_fetch[e] = phy_wbuf_fetch_valid & (phy_wbuf_fetch_idx == WQ_IDX_W'(e));
      entry_fill[e] = (fill_write | fwd_fill_write) & (fill_entry == WQ_IDX_W'(e));
    end
  end

  always_comb begin
    entry_free_first = '0;
    alloc_idx_s1 = '0;
    for (int unsigned e = WQ_DEPTH; e > 0; e--) begin
      if (!entry_q[e-1].valid) begin
        entry_free_first = '0;
        entry_free_first[e-1] = 1'b1;
        alloc_idx_s1 = WQ_IDX_W'(e - 1);
      end
    end
  end


  // ordering point lookup
  assign req_rd_s1 = host_wbuf_req_valid & ~host_wbuf_req.write & host_rd_ready_q;
  assign req_wr_s1 = host_wbuf_req_valid & host_wbuf_req.write & host_wr_ready_q;
  assign wb_go_s1  = wb_slot_q & wb_valid_q;
  assign coord_s1  = wb_go_s1 ? wb_q.coord : host_wbuf_req.coord;

  // Only the youngest entry of a line can hit. An older entry held by a waiting
  // forward can outlive it, and its data is stale by then.
  always_comb begin
    hit_idx_s1 = '0;
    for (int unsigned e = 0; e < WQ_DEPTH; e++) begin
      match_s1[e] = entry_q[e].valid & ~entry_release[e] & (entry_q[e].coord == coord_s1);
      hit_s1[e]   = match_s1[e] & entry_q[e].youngest;
      if (hit_s1[e]) hit_idx_s1 |= WQ_IDX_W'(e);
    end
  end

  assign hit_any_s1 = |hit_s1;
  assign open_s1 = |(hit_s1 & ~entry_picked & ~entry_pick & ~fwd_order_wait & ~entry_wb);
  assign full_s1 = &host_wbuf_req.strb;

  // request outcome
  assign wb_pass_s1 = wb_go_s1 & ~|match_s1;
  assign merge_s1 = req_wr_s1 & open_s1;
  assign alloc_s1 = (req_wr_s1 & ~open_s1) | wb_pass_s1;
  assign write_pass_s1 = req_wr_s1 | wb_pass_s1;
  assign alloc_vec_s1 = alloc_s1 ? entry_free_first : '0;
  assign merge_vec_s1 = merge_s1 ? hit_s1 : '0;
  assign supersede_s1 = alloc_s1 ? hit_s1 : '0;
  assign strb_s1 = wb_go_s1 ? '1 : host_wbuf_req.strb;

  assign fwd_alloc_s1 = hit_any_s1 & (req_rd_s1 | (req_wr_s1 & ~open_s1 & ~full_s1));
  assign fwd_slot_s1 = '{
          valid: 1'b1,
          fill: req_wr_s1,
          src: hit_idx_s1,
          dst: alloc_idx_s1,
          slot: host_wbuf_req.slot
      };

  assign rq_ins_s1 = ~hit_any_s1 & (req_rd_s1 | (req_wr_s1 & ~full_s1));
  always_comb begin
    rq_tag_s1.src = req_wr_s1 ? SRC_FILL : SRC_HOST;
    rq_tag_s1.idx = '0;
    if (req_wr_s1) rq_tag_s1.idx[WQ_IDX_W-1:0] = alloc_idx_s1;
    else rq_tag_s1.idx[RB_SLOT_W-1:0] = host_wbuf_req.slot;
  end

  // read-queue index, masking insertions the queue has not shown yet
  always_comb begin
    rq_mask = '0;
    if (rd_ins_valid_q) rq_mask[rd_ins_idx_q] = 1'b1;
    if (rq_prev_valid_q) rq_mask[rq_prev_idx_q] = 1'b1;
    rq_avail  = cmdq_wbuf_rq_free & ~rq_mask;
    rq_idx_s1 = '0;
    for (int unsigned r = RQ_DEPTH; r > 0; r--) begin
      if (rq_avail[r-1]) rq_idx_s1 = RQ_IDX_W'(r - 1);
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_prev_valid_q <= 1'b0;
    end else begin
      rq_prev_valid_q <= rd_ins_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_ins_valid_q) rq_prev_idx_q <= rd_ins_idx_q;
  end

  // entry state
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_entry
    mdn_wbuf_entry_t entry_d;
    logic            entry_en;
    logic            strb_en;

    always_comb begin
      entry_d = entry_q[e];
      if (alloc_vec_s1[e]) begin
        entry_d.valid = 1'b1;
        entry_d.youngest = 1'b1;
        entry_d.wb = wb_go_s1;
        entry_d.complete = wb_go_s1 | full_s1;
        entry_d.fill_bad = 1'b0;
        entry_d.picked = 1'b0;
        entry_d.fetched = 1'b0;
        entry_d.coord = coord_s1;
      end else begin
        if (supersede_s1[e]) entry_d.youngest = 1'b0;
        if (entry_pick[e]) entry_d.picked = 1'b1;
        if (entry_fetch[e]) entry_d.fetched = 1'b1;
        if (entry_fill[e]) begin
          entry_d.complete = 1'b1;
          entry_d.fill_bad = fill_bad;
        end
        if (entry_release[e]) entry_d.valid = 1'b0;
      end
    end

    assign entry_en = alloc_vec_s1[e] | supersede_s1[e] | entry_pick[e] | entry_fetch[e] |
                      entry_fill[e] | entry_release[e];
    assign strb_en = alloc_vec_s1[e] | merge_vec_s1[e];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[e] <= '0;
        entry_strb_q[e] <= '0;
      end else begin
        if (entry_en) entry_q[e] <= entry_d;
        if (strb_en) entry_strb_q[e] <= alloc_vec_s1[e] ? strb_s1 : entry_strb_q[e] | strb_s1;
      end
    end

    // ready to issue next cycle: complete, not picked, no masked write pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_ready_q[e] <= 1'b0;
      end else begin
        entry_ready_q[e] <= entry_q[e].valid & entry_q[e].complete & ~entry_q[e].picked &
                         ~entry_pick[e] & ~alloc_vec_s1[e] &
                         ~(s2_valid_d & (s2_d.entry == WQ_IDX_W'(unsigned'(e))));
      end
    end
  end

  // RAM write port: decoded fill, then s2, then forwarded fill. A held s2 line
  // takes the port after one cycle even ahead of a fill, so a merge accepted before
  // the pick is written before the fetch two cycles after it. The fill waits in the
  // queue instead, because the decoder cannot be stalled.
  assign fill_valid = fill_count_q != '0;
  assign fill_head = fill_mem_q[fill_head_q];
  assign s2_write = s2_valid_q & (s2_wait_q | ~fill_valid);
  assign fill_write = fill_valid & ~s2_write;
  assign fwd_fill_write = fwd_order_fill_valid & ~fill_valid & ~s2_valid_q;
  assign fill_entry = fill_valid ? fill_head.entry : fwd_order_fill.entry;
  assign fill_bad = fill_valid ? fill_head.bad : fwd_order_fill.bad;

  assign ram_wr_en = fill_write | s2_write | fwd_fill_write;
  assign ram_wr_addr = s2_write ? s2_q.entry : fill_entry;
  assign ram_wr_be = s2_write ? s2_q.strb : ~entry_strb_q[fill_entry];

  always_comb begin
    if (s2_write) ram_wr_data = s2_q.data;
    else if (fill_write) ram_wr_data = fill_head.data;
    else ram_wr_data = fwd_order_fill.data;
  end

  // s2 holds one accepted line until the port is free
  assign s2_load = req_wr_s1 | wb_pass_s1;

  always_comb begin
    s2_valid_d = s2_valid_q;
    s2_d = s2_q;
    if (s2_load) begin
      s2_valid_d = 1'b1;
      s2_d.entry = merge_s1 ? hit_idx_s1 : alloc_idx_s1;
      s2_d.strb  = strb_s1;
      s2_d.data  = wb_go_s1 ? wb_q.data : host_wbuf_req.data;
    end else if (s2_write) begin
      s2_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_wait_q  <= 1'b0;
    end else begin
      if (s2_load || s2_write) s2_valid_q <= s2_valid_d;
      s2_wait_q <= s2_valid_q & ~s2_write;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load) begin
      s2_q.entry <= s2_d.entry;
      s2_q.strb  <= s2_d.strb;
      s2_q.data  <= s2_d.data;
    end
  end

  // decoded fill queue; two lines suffice because host writes stop while a fill waits
  assign fill_load = dec_wbuf_valid & (dec_wbuf_line.tag.src == SRC_FILL);
  assign fill_tail = fill_head_q ^ fill_count_q[0];
  assign fill_count_d = fill_count_q + FILL_CNT_W'(fill_load) - FILL_CNT_W'(fill_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
      fill_head_q  <= 1'b0;
    end else begin
      if (fill_load || fill_write) fill_count_q <= fill_count_d;
      if (fill_write) fill_head_q <= ~fill_head_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load) begin
      fill_mem_q[fill_tail].entry <= dec_wbuf_line.tag.idx[WQ_IDX_W-1:0];
      fill_mem_q[fill_tail].bad <= (dec_wbuf_line.status == ECC_UNCORR) |
                                   (dec_wbuf_line.status == ECC_FATAL);
      fill_mem_q[fill_tail].data <= dec_wbuf_line.data;
    end
  end

  mdn_ram_1r1w #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(LINE_BITS)
  ) u_data (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_be  (ram_wr_be),
      .rd_en  (fwd_ram_rd_en),
      .rd_addr(fwd_ram_rd_addr),
      .rd_data(ram_fwd_rd_data)
  );

  // forwards, fetch and the RAM read port
  mdn_wbuf_fwd u_fwd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .order_fwd_alloc_valid (fwd_alloc_s1),
      .order_fwd_alloc       (fwd_slot_s1),
      .fwd_order_free_one    (fwd_order_free_one),
      .fwd_order_free_two    (fwd_order_free_two),
      .order_fwd_complete    (entry_complete),
      .order_fwd_busy        (entry_busy),
      .order_fwd_poison      (entry_poison),
      .fwd_order_wait        (fwd_order_wait),
      .fwd_order_fill_valid  (fwd_order_fill_valid),
      .fwd_order_fill        (fwd_order_fill),
      .order_fwd_fill_taken  (fwd_fill_write),
      .fwd_order_fill_pending(fwd_order_fill_pending),
      .phy_wbuf_fetch_valid  (phy_wbuf_fetch_valid),
      .phy_wbuf_fetch_idx    (phy_wbuf_fetch_idx),
      .wbuf_enc_valid        (wbuf_enc_valid),
      .wbuf_enc_data         (wbuf_enc_data),
      .wbuf_enc_poison       (wbuf_enc_poison),
      .fwd_ram_rd_en         (fwd_ram_rd_en),
      .fwd_ram_rd_addr       (fwd_ram_rd_addr),
      .ram_fwd_rd_data       (ram_fwd_rd_data),
      .wbuf_host_fwd_valid   (wbuf_host_fwd_valid),
      .host_wbuf_fwd_ready   (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot    (wbuf_host_fwd_slot),
      .wbuf_host_fwd_poison  (wbuf_host_fwd_poison),
      .wbuf_host_fwd_data    (wbuf_host_fwd_data),
      .fwd_order_busy        (fwd_order_busy)
  );

  // correction write-back, dropped once any write passes after its read
  assign wb_load = dec_wbuf_valid & (dec_wbuf_line.tag.src == SRC_HOST) &
                   (dec_wbuf_line.status == ECC_CORRECTED) &
                   rd_clean_q[dec_wbuf_line.tag.idx[RB_SLOT_W-1:0]] & ~wb_valid_q & ~write_pass_s1;
  assign wb_valid_d = wb_load | (wb_valid_q & ~wb_go_s1 & ~write_pass_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_load) begin
      wb_q.coord <= dec_wbuf_line.coord;
      wb_q.data  <= dec_wbuf_line.data;
    end
  end

  // any write clears every mark, a superset of the same-line rule
  assign rd_clean_en = write_pass_s1 | (rq_ins_s1 & req_rd_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_clean_q <= '0;
    end else if (rd_clean_en) begin
      if (write_pass_s1) rd_clean_q <= '0;
      else rd_clean_q[host_wbuf_req.slot] <= 1'b1;
    end
  end

  // registered readies
  assign write_port_ok = ~fwd_order_fill_pending & (fill_count_d == '0);
  assign entry_ok = ($countones(~entry_valid) >= 2) | (~&entry_valid & ~alloc_s1);
  assign fwd_ok = fwd_order_free_two | (fwd_order_free_one & ~fwd_alloc_s1);
  assign rq_rd_ok = $countones(rq_avail) >= int'(RQ_RESERVE) + 1 + int'(rq_ins_s1);
  assign rq_wr_ok = $countones(rq_avail) >= 1 + int'(rq_ins_s1);
  assign wb_slot_d = wb_valid_d & write_port_ok & entry_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_slot_q <= 1'b0;
      host_rd_ready_q <= 1'b0;
      host_wr_ready_q <= 1'b0;
    end else begin
      wb_slot_q <= wb_slot_d;
      host_rd_ready_q <= ~wb_slot_d & fwd_ok & rq_rd_ok;
      host_wr_ready_q <= ~wb_slot_d & entry_ok & fwd_ok & rq_wr_ok & write_port_ok;
    end
  end

  // insertion, done and event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ins_valid_q <= 1'b0;
      wr_ins_valid_q <= 1'b0;
      wdone_valid_q <= 1'b0;
      evt_fwd_q <= 1'b0;
      evt_merge_q <= 1'b0;
    end else begin
      rd_ins_valid_q <= rq_ins_s1;
      wr_ins_valid_q <= alloc_s1;
      wdone_valid_q <= req_wr_s1;
      evt_fwd_q <= req_rd_s1 & hit_any_s1;
      evt_merge_q <= merge_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_ins_s1) begin
      rd_ins_idx_q   <= rq_idx_s1;
      rd_ins_q.coord <= coord_s1;
      rd_ins_q.prio  <= host_wbuf_req.prio;
      rd_ins_q.tag   <= rq_tag_s1;
    end
    if (alloc_s1) begin
      wr_ins_idx_q <= alloc_idx_s1;
      wr_ins_q.coord <= coord_s1;
      wr_ins_q.prio <= wb_go_s1 ? '0 : host_wbuf_req.prio;
      wr_ins_q.tag.src <= wb_go_s1 ? SRC_WB : SRC_HOST;
      wr_ins_q.tag.idx <= '0;
      wr_ins_q.tag.idx[WQ_IDX_W-1:0] <= alloc_idx_s1;
    end
    if (req_wr_s1) begin
      wdone_port_q <= host_wbuf_req.port;
      wdone_btag_q <= host_wbuf_req.btag;
    end
  end

  // outputs
  assign wbuf_host_rd_ready = host_rd_ready_q;
  assign wbuf_host_wr_ready = host_wr_ready_q;
  assign wbuf_host_wdone_valid = wdone_valid_q;
  assign wbuf_host_wdone_port = wdone_port_q;
  assign wbuf_host_wdone_btag = wdone_btag_q;
  assign wbuf_cmdq_rd_ins_valid = rd_ins_valid_q;
  assign wbuf_cmdq_rd_ins_idx = rd_ins_idx_q;
  assign wbuf_cmdq_rd_ins = rd_ins_q;
  assign wbuf_cmdq_wr_ins_valid = wr_ins_valid_q;
  assign wbuf_cmdq_wr_ins_idx = wr_ins_idx_q;
  assign wbuf_cmdq_wr_ins = wr_ins_q;
  assign wbuf_cmdq_wr_ready = entry_ready_q;
  assign wbuf_evt_fwd = evt_fwd_q;
  assign wbuf_evt_merge = evt_merge_q;
  assign wbuf_pwr_busy = |entry_valid | s2_valid_q | fill_valid | wb_valid_q | fwd_order_busy |
                         rd_ins_valid_q | wr_ins_valid_q | wdone_valid_q;

endmodule
