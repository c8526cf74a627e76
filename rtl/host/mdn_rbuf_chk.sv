`ifndef SYNTHESIS
module mdn_rbuf_chk
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            [NUM_PORTS-1:0]                  port_rbuf_alloc_valid,
    input logic            [NUM_PORTS-1:0]                  rsv_valid_q,
    input logic            [NUM_PORTS-1:0][  RB_SLOT_W-1:0] rsv_slot_q,
    input logic            [ RB_SLOTS-1:0]                  slot_valid_q,
    input logic            [ RB_SLOTS-1:0]                  slot_arrived_q,
    input logic            [ RB_SLOTS-1:0]                  slot_port_q,
    input mdn_rbuf_alloc_t [ RB_SLOTS-1:0]                  slot_ctx_q,
    input logic            [NUM_SUBCH-1:0]                  dec_host_valid,
    input logic            [NUM_SUBCH-1:0][  RB_SLOT_W-1:0] dec_slot,
    input logic            [NUM_SUBCH-1:0]                  bypass,
    input logic            [NUM_SUBCH-1:0]                  hold_valid_q,
    input logic            [NUM_SUBCH-1:0]                  hold_write,
    input logic            [NUM_SUBCH-1:0]                  wbuf_host_fwd_valid,
    input logic            [NUM_SUBCH-1:0]                  host_wbuf_fwd_ready,
    input logic            [NUM_SUBCH-1:0][  RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    input logic            [NUM_PORTS-1:0]                  arb_pick_valid,
    input logic            [NUM_PORTS-1:0][   RB_SLOTS-1:0] arb_pick_onehot,
    input logic            [NUM_PORTS-1:0]                  pick_valid_q,
    input logic            [NUM_PORTS-1:0]                  rout_push,
    input logic            [NUM_PORTS-1:0]                  rout_pop,
    input logic            [NUM_PORTS-1:0][ ROUT_CNT_W-1:0] rout_count_q,
    input logic            [NUM_PORTS-1:0][  AXI_LEN_W-1:0] r_beat_q,
    input mdn_rout_meta_t  [NUM_PORTS-1:0]                  r_meta,
    input logic            [NUM_PORTS-1:0]                  axi_rvalid,
    input logic            [NUM_PORTS-1:0]                  axi_rready,
    input logic            [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid,
    input logic            [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata,
    input logic            [NUM_PORTS-1:0][            1:0] axi_rresp,
    input logic            [NUM_PORTS-1:0]                  axi_rlast,
    input logic            [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser
);

  // assertions start on the first edge after reset, so the reset is never sampled as data
  logic chk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  localparam int unsigned STAMP_W = 32;
  localparam int unsigned STALL_LIMIT = 16;

  // allocation stamps and live lines
  logic [ RB_SLOTS-1:0]              shadow_live_q;
  logic [ RB_SLOTS-1:0][STAMP_W-1:0] shadow_stamp_q;
  logic [  STAMP_W-1:0]              stamp_q;
  logic [NUM_PORTS-1:0]              line_start;
  logic [NUM_PORTS-1:0]              older_same_id;
  logic [NUM_PORTS-1:0][        7:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_live_q <= '0;
      stamp_q <= '0;
      stall_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rout_pop[p]) shadow_live_q[r_meta[p].slot] <= 1'b0;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_rbuf_alloc_valid[p]) begin
          shadow_live_q[rsv_slot_q[p]]  <= 1'b1;
          shadow_stamp_q[rsv_slot_q[p]] <= stamp_q + p;
        end
      end
      stamp_q <= stamp_q + NUM_PORTS;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if ((axi_rvalid[p] && axi_rready[p]) || !axi_rready[p]
            || !(pick_valid_q[p] || arb_pick_valid[p] || rout_count_q[p] != '0)) begin
          stall_q[p] <= '0;
        end else begin
          stall_q[p] <= stall_q[p] + 8'd1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      line_start[p] = axi_rvalid[p] && axi_rready[p] && r_beat_q[p] == '0;
      older_same_id[p] = 1'b0;
      for (int unsigned k = 0; k < RB_SLOTS; k++) begin
        if (shadow_live_q[k] && RB_SLOT_W'(k) != r_meta[p].slot && slot_port_q[k] == p[0]
            && slot_ctx_q[k].id == axi_rid[p]
            && shadow_stamp_q[k] < shadow_stamp_q[r_meta[p].slot]) begin
          older_same_id[p] = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    same_id_order :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      line_start[p] |-> !older_same_id[p] && shadow_live_q[r_meta[p].slot]);
    no_double_alloc :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      port_rbuf_alloc_valid[p] |-> rsv_valid_q[p] && !slot_valid_q[rsv_slot_q[p]]
                                   && !shadow_live_q[rsv_slot_q[p]]);
    r_progress :
    assert property (@(posedge clk) disable iff (!chk_active_q) stall_q[p] < 8'(STALL_LIMIT));
    r_stable :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      axi_rvalid[p] && !axi_rready[p] |=> axi_rvalid[p] && $stable(
        axi_rid[p]
    ) && $stable(
        axi_rdata[p]
    ) && $stable(
        axi_rresp[p]
    ) && $stable(
        axi_rlast[p]
    ) && $stable(
        axi_ruser[p]
    ));
    rout_bounded :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      rout_count_q[p] <= ROUT_CNT_W'(ROUT_DEPTH)
          && !(rout_push[p] && !rout_pop[p] && rout_count_q[p] == ROUT_CNT_W'(ROUT_DEPTH)));
    pick_onehot :
    assert property (@(posedge clk) disable iff (!chk_active_q) $onehot0(
        arb_pick_onehot[p]
    ) && (arb_pick_valid[p] == (arb_pick_onehot[p] != '0)));
  end

  for (genvar s = 0; s < NUM_SUBCH; s++) begin : g_subch
    hold_no_overflow :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      dec_host_valid[s] && !bypass[s] |-> !hold_valid_q[s] || hold_write[s]);
    dec_slot_waiting :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      dec_host_valid[s] |-> slot_valid_q[dec_slot[s]] && !slot_arrived_q[dec_slot[s]]);
    fwd_slot_waiting :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      wbuf_host_fwd_valid[s] |-> slot_valid_q[wbuf_host_fwd_slot[s]]
                                 && !slot_arrived_q[wbuf_host_fwd_slot[s]]);
    fwd_stable :
    assert property (@(posedge clk) disable iff (!chk_active_q)
      wbuf_host_fwd_valid[s] && !host_wbuf_fwd_ready[s] |=> wbuf_host_fwd_valid[s]
          && $stable(
        wbuf_host_fwd_slot[s]
    ));
  end

  nothing_lost :
  assert property (@(posedge clk) disable iff (!chk_active_q) shadow_live_q == slot_valid_q);
  distinct_reservation :
  assert property (@(posedge clk) disable iff (!chk_active_q)
    rsv_valid_q[0] && rsv_valid_q[1] |-> rsv_slot_q[0] != rsv_slot_q[1]);

endmodule

bind mdn_rbuf mdn_rbuf_chk u_mdn_rbuf_chk (.*);
`endif
