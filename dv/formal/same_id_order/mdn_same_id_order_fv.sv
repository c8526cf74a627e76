module mdn_same_id_order_fv
  import mdn_pkg::*;
  import mdn_host_pkg::*;
#(
    parameter int unsigned SLOTS = RB_SLOTS
) (
    input logic clk,

    // free environment choices
    input logic            [NUM_PORTS-1:0]                env_alloc_valid,
    input logic            [NUM_PORTS-1:0]                env_alloc_id,
    input logic            [NUM_PORTS-1:0]                env_alloc_beat_max,
    input logic            [NUM_PORTS-1:0]                env_alloc_last,
    input logic            [NUM_PORTS-1:0]                env_alloc_decerr,
    input logic            [NUM_SUBCH-1:0]                env_dec_valid,
    input logic            [NUM_SUBCH-1:0][RB_SLOT_W-1:0] env_dec_slot,
    input mdn_ecc_status_e [NUM_SUBCH-1:0]                env_dec_status,
    input logic            [NUM_SUBCH-1:0]                env_fwd_valid,
    input logic            [NUM_SUBCH-1:0][RB_SLOT_W-1:0] env_fwd_slot,
    input logic            [NUM_SUBCH-1:0]                env_fwd_poison,
    input logic            [NUM_PORTS-1:0]                env_rready
);

  localparam int unsigned TAG_W = 8;
  localparam int unsigned STALL_W = 5;
  localparam int unsigned STALL_LIMIT = 12;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // device under test
  logic            [NUM_PORTS-1:0]                  rbuf_port_slot_valid;
  logic            [NUM_PORTS-1:0][  RB_SLOT_W-1:0] rbuf_port_slot;
  mdn_rbuf_alloc_t [NUM_PORTS-1:0]                  port_rbuf_alloc;
  mdn_rdline_t     [NUM_SUBCH-1:0]                  dec_host_line;
  logic            [NUM_SUBCH-1:0]                  host_wbuf_fwd_ready;
  logic            [NUM_SUBCH-1:0][  LINE_BITS-1:0] fwd_data;
  logic            [NUM_PORTS-1:0]                  axi_rvalid;
  logic            [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid;
  logic            [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata;
  logic            [NUM_PORTS-1:0][            1:0] axi_rresp;
  logic            [NUM_PORTS-1:0]                  axi_rlast;
  logic            [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser;
  logic                                             rbuf_pwr_busy;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_rbuf_alloc[p].id = AXI_ID_W'(env_alloc_id[p]);
      port_rbuf_alloc[p].beat_max = AXI_LEN_W'(env_alloc_beat_max[p]);
      port_rbuf_alloc[p].last = env_alloc_last[p];
      port_rbuf_alloc[p].decerr = env_alloc_decerr[p];
    end
    for (int s = 0; s < NUM_SUBCH; s++) begin
      dec_host_line[s] = '0;
      dec_host_line[s].tag.src = SRC_HOST;
      dec_host_line[s].tag.idx = TAG_IDX_W'(env_dec_slot[s]);
      dec_host_line[s].status = env_dec_status[s];
      dec_host_line[s].data = LINE_BITS'(env_dec_slot[s]) + LINE_BITS'(1);
      fwd_data[s] = LINE_BITS'(env_fwd_slot[s]) + LINE_BITS'(1);
    end
  end

  mdn_rbuf #(
      .SLOTS(SLOTS)
  ) u_rbuf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rbuf_port_slot_valid (rbuf_port_slot_valid),
      .rbuf_port_slot       (rbuf_port_slot),
      .port_rbuf_alloc_valid(env_alloc_valid),
      .port_rbuf_alloc      (port_rbuf_alloc),
      .dec_host_valid       (env_dec_valid),
      .dec_host_line        (dec_host_line),
      .wbuf_host_fwd_valid  (env_fwd_valid),
      .host_wbuf_fwd_ready  (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot   (env_fwd_slot),
      .wbuf_host_fwd_poison (env_fwd_poison),
      .wbuf_host_fwd_data   (fwd_data),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (env_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_ruser            (axi_ruser),
      .rbuf_pwr_busy        (rbuf_pwr_busy)
  );

  // shadow of every allocated line
  logic [    SLOTS-1:0]                shadow_live_q;
  logic [    SLOTS-1:0]                shadow_pending_q;
  logic [    SLOTS-1:0]                shadow_arrived_q;
  logic [    SLOTS-1:0]                shadow_port_q;
  logic [    SLOTS-1:0]                shadow_id_q;
  logic [    SLOTS-1:0]                shadow_beat_max_q;
  logic [    SLOTS-1:0]                shadow_last_q;
  logic [    SLOTS-1:0][          1:0] shadow_resp_q;
  logic [    SLOTS-1:0]                shadow_poison_q;
  logic [    SLOTS-1:0]                shadow_zero_q;
  logic [    SLOTS-1:0][    SLOTS-1:0] shadow_older_q;

  // environment history
  logic [NUM_SUBCH-1:0]                dec_valid_q;
  logic [NUM_SUBCH-1:0]                fwd_wait_q;
  logic [NUM_SUBCH-1:0][RB_SLOT_W-1:0] fwd_slot_q;
  logic [NUM_SUBCH-1:0]                fwd_poison_q;

  // R monitor
  logic [NUM_PORTS-1:0]                in_line_q;
  logic [NUM_PORTS-1:0][RB_SLOT_W-1:0] cur_slot_q;
  logic [NUM_PORTS-1:0]                cur_beat_q;
  logic [NUM_PORTS-1:0][  STALL_W-1:0] stall_q;
  logic [NUM_PORTS-1:0]                hold_q;
  logic [NUM_PORTS-1:0][    TAG_W-1:0] hold_tag_q;
  logic [NUM_PORTS-1:0][ AXI_ID_W-1:0] hold_id_q;
  logic [NUM_PORTS-1:0][          1:0] hold_resp_q;
  logic [NUM_PORTS-1:0]                hold_last_q;

  logic [NUM_PORTS-1:0]                r_fire;
  logic [NUM_PORTS-1:0]                r_first;
  logic [NUM_PORTS-1:0][    SLOTS-1:0] expect_vec;
  logic [NUM_PORTS-1:0]                expect_found;
  logic [NUM_PORTS-1:0][RB_SLOT_W-1:0] expect_slot;
  logic [NUM_PORTS-1:0][    SLOTS-1:0] ready_vec;
  logic [NUM_PORTS-1:0][RB_SLOT_W-1:0] line_slot;
  logic [NUM_PORTS-1:0]                line_ok;
  logic [NUM_PORTS-1:0]                line_done;

  // oldest live line of each port and ID
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_vec[p]  = '0;
      ready_vec[p]   = '0;
      expect_slot[p] = '0;
      for (int k = 0; k < SLOTS; k++) begin
        logic older_exists;
        logic older_ready;
        older_exists = 1'b0;
        older_ready  = 1'b0;
        for (int j = 0; j < SLOTS; j++) begin
          if (shadow_live_q[j] && shadow_older_q[j][k] && shadow_port_q[j] == shadow_port_q[k]
              && shadow_id_q[j] == shadow_id_q[k]) begin
            older_exists = 1'b1;
          end
        end
        older_ready = older_exists;
        expect_vec[p][k] = shadow_live_q[k] && shadow_port_q[k] == p[0]
            && shadow_id_q[k] == axi_rid[p][0] && !older_exists;
        ready_vec[p][k] = shadow_live_q[k] && shadow_arrived_q[k] && shadow_port_q[k] == p[0]
            && !older_ready;
      end
      expect_found[p] = |expect_vec[p];
      for (int k = 0; k < SLOTS; k++) begin
        if (expect_vec[p][k]) expect_slot[p] = RB_SLOT_W'(k);
      end
    end
  end

  // line leaving R against the shadow
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [TAG_W-1:0] tag_expect;
      logic [1:0] beat;
      r_fire[p] = axi_rvalid[p] && env_rready[p];
      r_first[p] = r_fire[p] && !in_line_q[p];
      line_slot[p] = in_line_q[p] ? cur_slot_q[p] : expect_slot[p];
      beat = in_line_q[p] ? 2'(cur_beat_q[p]) + 2'd1 : 2'd0;
      tag_expect = shadow_zero_q[line_slot[p]] ? '0 : TAG_W'(line_slot[p]) + TAG_W'(1);
      line_ok[p] = (in_line_q[p] || expect_found[p])
          && shadow_live_q[line_slot[p]]
          && shadow_arrived_q[line_slot[p]]
          && axi_rid[p] == AXI_ID_W'(shadow_id_q[line_slot[p]])
          && axi_rdata[p][TAG_W-1:0] == tag_expect
          && axi_rresp[p] == shadow_resp_q[line_slot[p]]
          && axi_ruser[p][0] == shadow_poison_q[line_slot[p]]
          && axi_rlast[p] == (beat == 2'(shadow_beat_max_q[line_slot[p]])
                              && shadow_last_q[line_slot[p]]);
      line_done[p] = r_fire[p] && beat == 2'(shadow_beat_max_q[line_slot[p]]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_live_q <= '0;
      shadow_pending_q <= '0;
      shadow_arrived_q <= '0;
      dec_valid_q <= '0;
      fwd_wait_q <= '0;
      in_line_q <= '0;
      stall_q <= '0;
      hold_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (env_alloc_valid[p]) begin
          shadow_live_q[rbuf_port_slot[p]] <= 1'b1;
          shadow_pending_q[rbuf_port_slot[p]] <= !env_alloc_decerr[p];
          shadow_arrived_q[rbuf_port_slot[p]] <= env_alloc_decerr[p];
          shadow_port_q[rbuf_port_slot[p]] <= p[0];
          shadow_id_q[rbuf_port_slot[p]] <= env_alloc_id[p];
          shadow_beat_max_q[rbuf_port_slot[p]] <= env_alloc_beat_max[p];
          shadow_last_q[rbuf_port_slot[p]] <= env_alloc_last[p];
          shadow_resp_q[rbuf_port_slot[p]] <= env_alloc_decerr[p] ? AXI_DECERR : AXI_OKAY;
          shadow_poison_q[rbuf_port_slot[p]] <= 1'b0;
          shadow_zero_q[rbuf_port_slot[p]] <= env_alloc_decerr[p];
        end
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        if (env_dec_valid[s]) begin
          shadow_pending_q[env_dec_slot[s]] <= 1'b0;
          shadow_arrived_q[env_dec_slot[s]] <= 1'b1;
          shadow_resp_q[env_dec_slot[s]] <= (env_dec_status[s] == ECC_UNCORR
              || env_dec_status[s] == ECC_FATAL) ? AXI_SLVERR : AXI_OKAY;
          shadow_poison_q[env_dec_slot[s]] <= env_dec_status[s] == ECC_UNCORR
              || env_dec_status[s] == ECC_FATAL;
          shadow_zero_q[env_dec_slot[s]] <= env_dec_status[s] == ECC_FATAL;
        end
        if (env_fwd_valid[s] && host_wbuf_fwd_ready[s]) begin
          shadow_pending_q[env_fwd_slot[s]] <= 1'b0;
          shadow_arrived_q[env_fwd_slot[s]] <= 1'b1;
          shadow_resp_q[env_fwd_slot[s]] <= env_fwd_poison[s] ? AXI_SLVERR : AXI_OKAY;
          shadow_poison_q[env_fwd_slot[s]] <= env_fwd_poison[s];
          shadow_zero_q[env_fwd_slot[s]] <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (r_fire[p]) begin
          in_line_q[p]  <= !line_done[p];
          cur_slot_q[p] <= line_slot[p];
          cur_beat_q[p] <= in_line_q[p] ? 1'b1 : 1'b0;
          if (line_done[p]) begin
            shadow_live_q[line_slot[p]] <= 1'b0;
            shadow_arrived_q[line_slot[p]] <= 1'b0;
          end
        end
        if (r_fire[p] || !env_rready[p] || ready_vec[p] == '0) begin
          stall_q[p] <= '0;
        end else if (stall_q[p] != STALL_W'(STALL_LIMIT)) begin
          stall_q[p] <= stall_q[p] + STALL_W'(1);
        end
        hold_q[p] <= axi_rvalid[p] && !env_rready[p];
        hold_tag_q[p] <= axi_rdata[p][TAG_W-1:0];
        hold_id_q[p] <= axi_rid[p];
        hold_resp_q[p] <= axi_rresp[p];
        hold_last_q[p] <= axi_rlast[p];
      end
      dec_valid_q  <= env_dec_valid;
      fwd_wait_q   <= env_fwd_valid & ~host_wbuf_fwd_ready;
      fwd_slot_q   <= env_fwd_slot;
      fwd_poison_q <= env_fwd_poison;
    end
  end

  // allocation order
  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (env_alloc_valid[p]) begin
        for (int j = 0; j < SLOTS; j++) begin
          shadow_older_q[rbuf_port_slot[p]][j] <= 1'b0;
          shadow_older_q[j][rbuf_port_slot[p]] <= j != int'(rbuf_port_slot[p]);
        end
      end
    end
    if (env_alloc_valid[0] && env_alloc_valid[1]) begin
      shadow_older_q[rbuf_port_slot[0]][rbuf_port_slot[1]] <= 1'b1;
      shadow_older_q[rbuf_port_slot[1]][rbuf_port_slot[0]] <= 1'b0;
    end
  end

  // environment follows the boundary contract
  always_comb begin
    if (!init_q) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        assume (!env_alloc_valid[p] || rbuf_port_slot_valid[p]);
      end
      for (int s = 0; s < NUM_SUBCH; s++) begin
        assume (32'(env_dec_slot[s]) < SLOTS && 32'(env_fwd_slot[s]) < SLOTS);
        assume (!env_dec_valid[s] || shadow_pending_q[env_dec_slot[s]]);
        assume (!env_dec_valid[s] || !dec_valid_q[s]);
        assume (!env_fwd_valid[s] || shadow_pending_q[env_fwd_slot[s]]);
        assume (!fwd_wait_q[s] || (env_fwd_valid[s] && env_fwd_slot[s] == fwd_slot_q[s]
                                   && env_fwd_poison[s] == fwd_poison_q[s]));
        for (int t = 0; t < NUM_SUBCH; t++) begin
          assume (!(env_dec_valid[s] && env_fwd_valid[t]) || env_dec_slot[s] != env_fwd_slot[t]);
        end
      end
      assume (!(env_dec_valid[0] && env_dec_valid[1]) || env_dec_slot[0] != env_dec_slot[1]);
      assume (!(env_fwd_valid[0] && env_fwd_valid[1]) || env_fwd_slot[0] != env_fwd_slot[1]);
    end else begin
      assume (env_alloc_valid == '0);
      assume (env_dec_valid == '0);
      assume (env_fwd_valid == '0);
    end
  end

  // properties
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_prop
    always_comb begin
      if (!init_q) begin
        same_id_order : assert (!r_fire[p] || line_ok[p]);
        no_double_alloc : assert (!env_alloc_valid[p] || !shadow_live_q[rbuf_port_slot[p]]);
        r_progress : assert (stall_q[p] != STALL_W'(STALL_LIMIT));
        r_stable :
        assert (!hold_q[p] || (axi_rvalid[p] && hold_tag_q[p] == axi_rdata[p][TAG_W-1:0]
                                         && hold_id_q[p] == axi_rid[p]
                                         && hold_resp_q[p] == axi_rresp[p]
                                         && hold_last_q[p] == axi_rlast[p]));
      end
    end
  end

  always_comb begin
    if (!init_q) begin
      distinct_reservation :
      assert (!(rbuf_port_slot_valid[0] && rbuf_port_slot_valid[1])
                                    || rbuf_port_slot[0] != rbuf_port_slot[1]);
    end
  end

endmodule
