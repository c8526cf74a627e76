module mdn_wbuf_chk
  import mdn_pkg::*;
  import mdn_wbuf_pkg::*;
(
    input logic                                clk,
    // verilator lint_off SYNCASYNCNET
    input logic                                rst_n,
    // verilator lint_on SYNCASYNCNET
    // the checker watches a few fields of the wide structs
    // verilator lint_off UNUSEDSIGNAL
    input logic                                host_wbuf_req_valid,
    input mdn_line_req_t                       host_wbuf_req,
    input logic                                wbuf_host_rd_ready,
    input logic                                wbuf_host_wr_ready,
    input logic                                wbuf_host_wdone_valid,
    input logic                                wbuf_host_wdone_port,
    input logic            [       BTAG_W-1:0] wbuf_host_wdone_btag,
    input logic                                wbuf_evt_fwd,
    input logic                                wbuf_host_fwd_valid,
    input logic                                host_wbuf_fwd_ready,
    input logic            [    RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    input logic                                wbuf_host_fwd_poison,
    input logic            [    LINE_BITS-1:0] wbuf_host_fwd_data,
    input logic                                wbuf_cmdq_rd_ins_valid,
    input logic            [     RQ_IDX_W-1:0] wbuf_cmdq_rd_ins_idx,
    input logic                                wbuf_cmdq_wr_ins_valid,
    input logic            [     WQ_IDX_W-1:0] wbuf_cmdq_wr_ins_idx,
    input logic            [     RQ_DEPTH-1:0] cmdq_wbuf_rq_free,
    input logic            [     WQ_DEPTH-1:0] wbuf_cmdq_wr_ready,
    input logic                                sched_wbuf_wr_pick_valid,
    input logic            [     WQ_IDX_W-1:0] sched_wbuf_wr_pick_idx,
    input logic                                phy_wbuf_fetch_valid,
    input logic            [     WQ_IDX_W-1:0] phy_wbuf_fetch_idx,
    input logic                                wbuf_enc_valid,
    input logic                                dec_wbuf_valid,
    input mdn_rdline_t                         dec_wbuf_line,
    input mdn_wbuf_entry_t [     WQ_DEPTH-1:0] entry_q,
    input logic            [     WQ_DEPTH-1:0] entry_valid,
    input logic            [     WQ_DEPTH-1:0] hit_s1,
    input logic                                alloc_s1,
    input logic                                s2_valid_q,
    input mdn_wbuf_wr_t                        s2_q,
    input logic                                s2_load,
    input logic                                s2_write,
    input logic                                s2_wait_q,
    input logic            [   FILL_CNT_W-1:0] fill_count_q,
    input logic                                fill_valid,
    input logic                                fill_write,
    input mdn_wbuf_fill_t                      fill_head,
    input logic                                fwd_order_fill_valid,
    input mdn_wbuf_fill_t                      fwd_order_fill,
    input logic            [     WQ_DEPTH-1:0] fwd_order_wait,
    input logic            [FWD_OUT_CNT_W-1:0] fwd_out_count
    // verilator lint_on UNUSEDSIGNAL
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic fill_in;
  assign fill_in = dec_wbuf_valid & (dec_wbuf_line.tag.src == SRC_FILL);

  // every accepted write line is reported done in the next cycle
  a_wdone :
  assert property (
    host_wbuf_req_valid && host_wbuf_req.write && wbuf_host_wr_ready |=>
      wbuf_host_wdone_valid && wbuf_host_wdone_port == $past(
      host_wbuf_req.port
  ) && wbuf_host_wdone_btag == $past(
      host_wbuf_req.btag
  ));
  a_wdone_only :
  assert property (wbuf_host_wdone_valid |-> $past(
      host_wbuf_req_valid && host_wbuf_req.write && wbuf_host_wr_ready
  ));

  // every accepted read is inserted or forwarded in the next cycle
  a_rd_outcome :
  assert property (
    host_wbuf_req_valid && !host_wbuf_req.write && wbuf_host_rd_ready |=>
      wbuf_cmdq_rd_ins_valid != wbuf_evt_fwd
  );

  // forwarded lines hold until taken
  a_fwd_hold :
  assert property (wbuf_host_fwd_valid && !host_wbuf_fwd_ready |=> wbuf_host_fwd_valid && $stable(
      wbuf_host_fwd_slot
  ) && $stable(
      wbuf_host_fwd_poison
  ) && $stable(
      wbuf_host_fwd_data
  ));
  a_fwd_queue_bound :
  assert property (fwd_out_count <= FWD_OUT_CNT_W'(FWD_OUT_DEPTH));

  // command queue insertion uses free read entries and live write entries
  a_rd_ins_free :
  assert property (wbuf_cmdq_rd_ins_valid |-> cmdq_wbuf_rq_free[wbuf_cmdq_rd_ins_idx]);
  a_wr_ins_live :
  assert property (wbuf_cmdq_wr_ins_valid |-> entry_q[wbuf_cmdq_wr_ins_idx].valid);

  // ordering point
  a_one_youngest :
  assert property ($onehot0(hit_s1));
  a_alloc_free :
  assert property (alloc_s1 |-> !(&entry_valid));
  a_s2_no_overrun :
  assert property (s2_load |-> !(s2_valid_q && !s2_write));
  a_s2_wait_once :
  assert property (s2_wait_q |-> s2_write);

  // the scheduler picks only complete entries once
  a_pick_ready :
  assert property (
    sched_wbuf_wr_pick_valid |->
      entry_q[sched_wbuf_wr_pick_idx].valid && entry_q[sched_wbuf_wr_pick_idx].complete &&
      !entry_q[sched_wbuf_wr_pick_idx].picked
  );

  // fetch: picked complete entry, every merge written, data one cycle later
  a_fetch_entry :
  assert property (
    phy_wbuf_fetch_valid |->
      entry_q[phy_wbuf_fetch_idx].valid && entry_q[phy_wbuf_fetch_idx].picked &&
      entry_q[phy_wbuf_fetch_idx].complete && !entry_q[phy_wbuf_fetch_idx].fetched
  );
  a_fetch_after_merge :
  assert property (phy_wbuf_fetch_valid |-> !(s2_valid_q && (s2_q.entry == phy_wbuf_fetch_idx)));
  a_enc_timing :
  assert property (wbuf_enc_valid == $past(phy_wbuf_fetch_valid));

  // fills land in entries that wait for one, and the fill queue never overflows
  a_fill_waiting :
  assert property (
    fill_in |-> entry_q[dec_wbuf_line.tag.idx[WQ_IDX_W-1:0]].valid &&
                !entry_q[dec_wbuf_line.tag.idx[WQ_IDX_W-1:0]].complete
  );
  a_fill_queue_bound :
  assert property (fill_count_q <= FILL_CNT_W'(FILL_DEPTH));
  a_fill_queue_room :
  assert property (fill_in && fill_count_q == FILL_CNT_W'(FILL_DEPTH) |-> fill_write);
  a_fill_write :
  assert property (fill_valid |-> entry_q[fill_head.entry].valid && !entry_q[fill_head.entry].complete);
  a_fwd_fill_write :
  assert property (
    fwd_order_fill_valid |->
      entry_q[fwd_order_fill.entry].valid && !entry_q[fwd_order_fill.entry].complete
  );

  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_entry
    // an entry with a waiting forward stays allocated
    a_wait_live :
    assert property (fwd_order_wait[e] |-> entry_q[e].valid);
    a_ready_complete :
    assert property (
      wbuf_cmdq_wr_ready[e] |->
        entry_q[e].valid && entry_q[e].complete && !entry_q[e].picked &&
        !(s2_valid_q && (s2_q.entry == WQ_IDX_W'(unsigned'(e))))
    );
  end

endmodule

bind mdn_wbuf mdn_wbuf_chk u_chk (
    .fwd_out_count(u_fwd.out_count_q),
    .*
);
