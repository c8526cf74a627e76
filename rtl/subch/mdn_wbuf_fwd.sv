module mdn_wbuf_fwd
  import mdn_pkg::*;
  import mdn_wbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // new forward from the ordering point
    input  logic          order_fwd_alloc_valid,
    input  mdn_wbuf_fwd_t order_fwd_alloc,
    output logic          fwd_order_free_one,
    output logic          fwd_order_free_two,

    // entry state
    input  logic [WQ_DEPTH-1:0] order_fwd_complete,
    input  logic [WQ_DEPTH-1:0] order_fwd_busy,
    input  logic [WQ_DEPTH-1:0] order_fwd_poison,
    output logic [WQ_DEPTH-1:0] fwd_order_wait,

    // forwarded fill for the RAM write port
    output logic           fwd_order_fill_valid,
    output mdn_wbuf_fill_t fwd_order_fill,
    input  logic           order_fwd_fill_taken,
    output logic           fwd_order_fill_pending,

    // write data fetch
    input  logic                 phy_wbuf_fetch_valid,
    input  logic [ WQ_IDX_W-1:0] phy_wbuf_fetch_idx,
    output logic                 wbuf_enc_valid,
    output logic [LINE_BITS-1:0] wbuf_enc_data,
    output logic                 wbuf_enc_poison,

    // RAM read port
    output logic                 fwd_ram_rd_en,
    output logic [ WQ_IDX_W-1:0] fwd_ram_rd_addr,
    input  logic [LINE_BITS-1:0] ram_fwd_rd_data,

    // forwarded lines to the return buffer
    output logic                 wbuf_host_fwd_valid,
    input  logic                 host_wbuf_fwd_ready,
    output logic [RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    output logic                 wbuf_host_fwd_poison,
    output logic [LINE_BITS-1:0] wbuf_host_fwd_data,

    output logic fwd_order_busy
);

  mdn_wbuf_fwd_t  [    FWD_DEPTH-1:0] slot_q;
  logic           [    FWD_DEPTH-1:0] slot_free;
  logic           [    FWD_DEPTH-1:0] slot_alloc;
  logic           [    FWD_DEPTH-1:0] slot_eligible;
  logic           [    FWD_DEPTH-1:0] slot_eligible_upper;
  logic           [    FWD_DEPTH-1:0] slot_issue;
  logic           [    FWD_DEPTH-1:0] slot_en;
  logic           [    FWD_IDX_W-1:0] issue_idx;
  logic                               issue_any;
  logic           [    FWD_IDX_W-1:0] rotate_q;
  logic                               issue_fill;
  logic           [     WQ_IDX_W-1:0] issue_src;
  logic           [     WQ_IDX_W-1:0] issue_dst;
  logic           [    RB_SLOT_W-1:0] issue_rb_slot;

  logic                               rd_host_q;
  logic                               rd_fill_q;
  logic           [    RB_SLOT_W-1:0] rd_slot_q;
  logic           [     WQ_IDX_W-1:0] rd_dst_q;
  logic                               rd_poison_q;
  logic                               rd_en;

  mdn_wbuf_out_t  [FWD_OUT_DEPTH-1:0] out_q;
  logic           [FWD_OUT_CNT_W-1:0] out_count_q;
  logic                               out_head_q;
  logic                               out_push;
  logic                               out_pop;
  logic                               out_room;
  logic                               out_tail;

  logic                               fill_valid_q;
  mdn_wbuf_fill_t                     fill_q;
  logic                               fill_room;

  logic                               enc_valid_q;
  logic                               enc_poison_q;

  // slot allocation
  always_comb begin
    for (int unsigned f = 0; f < FWD_DEPTH; f++) begin
      slot_free[f] = ~slot_q[f].valid;
    end
  end

  always_comb begin
    slot_alloc = '0;
    for (int unsigned f = 0; f < FWD_DEPTH; f++) begin
      if (slot_free[f] && slot_alloc == '0) slot_alloc[f] = order_fwd_alloc_valid;
    end
  end

  assign fwd_order_free_one = |slot_free;
  assign fwd_order_free_two = $countones(slot_free) >= 2;

  // entries with a waiting forward
  always_comb begin
    fwd_order_wait = '0;
    for (int unsigned f = 0; f < FWD_DEPTH; f++) begin
      if (slot_q[f].valid) fwd_order_wait[slot_q[f].src] = 1'b1;
    end
  end

  // issue once the source line is complete and written
  assign out_room  = (out_count_q + FWD_OUT_CNT_W'(rd_host_q)) < FWD_OUT_CNT_W'(FWD_OUT_DEPTH);
  assign fill_room = ~fill_valid_q & ~rd_fill_q;

  always_comb begin
    for (int unsigned f = 0; f < FWD_DEPTH; f++) begin
      slot_eligible[f] = slot_q[f].valid & order_fwd_complete[slot_q[f].src] &
                         ~order_fwd_busy[slot_q[f].src] &
                         (slot_q[f].fill ? fill_room : out_room);
      slot_eligible_upper[f] = slot_eligible[f] & (FWD_IDX_W'(f) >= rotate_q);
    end
  end

  // round robin from the slot after the last issue
  always_comb begin
    issue_idx = '0;
    issue_any = 1'b0;
    for (int unsigned f = FWD_DEPTH; f > 0; f--) begin
      if (slot_eligible[f-1]) begin
        issue_idx = FWD_IDX_W'(f - 1);
        issue_any = 1'b1;
      end
    end
    for (int unsigned f = FWD_DEPTH; f > 0; f--) begin
      if (slot_eligible_upper[f-1]) issue_idx = FWD_IDX_W'(f - 1);
    end
  end

  // the fetch owns the read port in its cycle
  assign rd_en = issue_any & ~phy_wbuf_fetch_valid;
  assign issue_fill = slot_q[issue_idx].fill;
  assign issue_src = slot_q[issue_idx].src;
  assign issue_dst = slot_q[issue_idx].dst;
  assign issue_rb_slot = slot_q[issue_idx].slot;

  always_comb begin
    slot_issue = '0;
    slot_issue[issue_idx] = rd_en;
  end

  assign slot_en = slot_alloc | slot_issue;

  for (genvar f = 0; f < FWD_DEPTH; f++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_q[f] <= '0;
      end else if (slot_en[f]) begin
        slot_q[f] <= slot_alloc[f] ? order_fwd_alloc : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else if (rd_en) begin
      rotate_q <= issue_idx + 1'b1;
    end
  end

  // RAM read port
  assign fwd_ram_rd_en   = phy_wbuf_fetch_valid | rd_en;
  assign fwd_ram_rd_addr = phy_wbuf_fetch_valid ? phy_wbuf_fetch_idx : issue_src;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_host_q <= 1'b0;
      rd_fill_q <= 1'b0;
    end else begin
      rd_host_q <= rd_en & ~issue_fill;
      rd_fill_q <= rd_en & issue_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_q <= issue_rb_slot;
      rd_dst_q <= issue_dst;
      rd_poison_q <= order_fwd_poison[issue_src];
    end
  end

  // write data to the encoder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_valid_q  <= 1'b0;
      enc_poison_q <= 1'b0;
    end else begin
      enc_valid_q  <= phy_wbuf_fetch_valid;
      enc_poison_q <= phy_wbuf_fetch_valid & order_fwd_poison[phy_wbuf_fetch_idx];
    end
  end

  assign wbuf_enc_valid  = enc_valid_q;
  assign wbuf_enc_poison = enc_poison_q;
  assign wbuf_enc_data   = ram_fwd_rd_data;

  // forwarded fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else if (rd_fill_q || order_fwd_fill_taken) begin
      fill_valid_q <= rd_fill_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fill_q) begin
      fill_q.entry <= rd_dst_q;
      fill_q.bad   <= rd_poison_q;
      fill_q.data  <= ram_fwd_rd_data;
    end
  end

  assign fwd_order_fill_valid = fill_valid_q;
  assign fwd_order_fill = fill_q;
  assign fwd_order_fill_pending = (fill_valid_q & ~order_fwd_fill_taken) | rd_fill_q;

  // output queue to the return buffer
  assign out_push = rd_host_q;
  assign out_pop = wbuf_host_fwd_valid & host_wbuf_fwd_ready;
  assign out_tail = out_head_q ^ out_count_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_head_q  <= 1'b0;
    end else begin
      if (out_push != out_pop) out_count_q <= out_push ? out_count_q + 1'b1 : out_count_q - 1'b1;
      if (out_pop) out_head_q <= ~out_head_q;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_q[out_tail].slot   <= rd_slot_q;
      out_q[out_tail].poison <= rd_poison_q;
      out_q[out_tail].data   <= ram_fwd_rd_data;
    end
  end

  assign wbuf_host_fwd_valid = out_count_q != '0;
  assign wbuf_host_fwd_slot = out_q[out_head_q].slot;
  assign wbuf_host_fwd_poison = out_q[out_head_q].poison;
  assign wbuf_host_fwd_data = out_q[out_head_q].data;

  assign fwd_order_busy = |(~slot_free) | rd_host_q | rd_fill_q | fill_valid_q |
                          wbuf_host_fwd_valid | enc_valid_q;

endmodule
