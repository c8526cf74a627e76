module mdn_rbuf
  import mdn_pkg::*;
  import mdn_host_pkg::*;
#(
    parameter int unsigned SLOTS = RB_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // slot reservation and allocation per port
    output logic            [NUM_PORTS-1:0]                rbuf_port_slot_valid,
    output logic            [NUM_PORTS-1:0][RB_SLOT_W-1:0] rbuf_port_slot,
    input  logic            [NUM_PORTS-1:0]                port_rbuf_alloc_valid,
    input  mdn_rbuf_alloc_t [NUM_PORTS-1:0]                port_rbuf_alloc,

    // decoded lines, never stalled
    input logic        [NUM_SUBCH-1:0] dec_host_valid,
    input mdn_rdline_t [NUM_SUBCH-1:0] dec_host_line,

    // forwarded lines
    input  logic [NUM_SUBCH-1:0]                wbuf_host_fwd_valid,
    output logic [NUM_SUBCH-1:0]                host_wbuf_fwd_ready,
    input  logic [NUM_SUBCH-1:0][RB_SLOT_W-1:0] wbuf_host_fwd_slot,
    input  logic [NUM_SUBCH-1:0]                wbuf_host_fwd_poison,
    input  logic [NUM_SUBCH-1:0][LINE_BITS-1:0] wbuf_host_fwd_data,

    // R channels
    output logic [NUM_PORTS-1:0]                  axi_rvalid,
    input  logic [NUM_PORTS-1:0]                  axi_rready,
    output logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid,
    output logic [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata,
    output logic [NUM_PORTS-1:0][            1:0] axi_rresp,
    output logic [NUM_PORTS-1:0]                  axi_rlast,
    output logic [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser,

    output logic rbuf_pwr_busy
);

  // slot state
  logic            [    SLOTS-1:0]                                slot_valid_q;
  logic            [    SLOTS-1:0]                                slot_valid_d;
  logic            [    SLOTS-1:0]                                slot_arrived_q;
  logic            [    SLOTS-1:0]                                slot_arrived_d;
  logic            [    SLOTS-1:0]                                slot_head_q;
  logic            [    SLOTS-1:0]                                slot_head_d;
  logic            [    SLOTS-1:0]                                slot_tail_q;
  logic            [    SLOTS-1:0]                                slot_tail_d;
  logic            [    SLOTS-1:0]                                slot_port_q;
  mdn_rbuf_alloc_t [    SLOTS-1:0]                                slot_ctx_q;
  logic            [    SLOTS-1:0]                                slot_ctx_en;
  logic            [    SLOTS-1:0]                                slot_ctx_port;
  mdn_rbuf_alloc_t [    SLOTS-1:0]                                slot_ctx_d;
  mdn_rbuf_resp_t  [    SLOTS-1:0]                                slot_resp_q;
  mdn_rbuf_resp_t  [    SLOTS-1:0]                                slot_resp_d;
  logic            [    SLOTS-1:0]                                slot_resp_en;
  logic            [    SLOTS-1:0][ RB_SLOT_W-1:0]                slot_next_q;
  logic            [    SLOTS-1:0][ RB_SLOT_W-1:0]                slot_next_d;
  logic            [    SLOTS-1:0]                                slot_next_en;

  // reservation
  logic            [NUM_PORTS-1:0]                                rsv_valid_q;
  logic            [NUM_PORTS-1:0]                                rsv_valid_d;
  logic            [NUM_PORTS-1:0][ RB_SLOT_W-1:0]                rsv_slot_q;
  logic            [NUM_PORTS-1:0][ RB_SLOT_W-1:0]                rsv_slot_d;
  logic            [NUM_PORTS-1:0]                                rsv_need;
  logic            [    SLOTS-1:0]                                rsv_vec;
  logic            [    SLOTS-1:0]                                free_vec;
  logic                                                           free_low_found;
  logic            [RB_SLOT_W-1:0]                                free_low_slot;
  logic                                                           free_high_found;
  logic            [RB_SLOT_W-1:0]                                free_high_slot;

  // same-ID links
  logic            [NUM_PORTS-1:0][     SLOTS-1:0]                tail_match;
  logic            [    SLOTS-1:0]                                unlink_vec;

  // arrivals
  logic            [NUM_SUBCH-1:0][ RB_SLOT_W-1:0]                dec_slot;
  mdn_rbuf_resp_t  [NUM_SUBCH-1:0]                                dec_resp;
  logic            [NUM_SUBCH-1:0]                                dec_port;
  logic            [NUM_SUBCH-1:0]                                bypass;
  logic            [NUM_PORTS-1:0]                                bypass_port;
  logic            [NUM_PORTS-1:0]                                bypass_subch;
  logic            [NUM_SUBCH-1:0]                                hold_valid_q;
  logic            [NUM_SUBCH-1:0]                                hold_valid_d;
  logic            [NUM_SUBCH-1:0]                                hold_load;
  logic            [NUM_SUBCH-1:0]                                hold_write;
  mdn_rbuf_hold_t  [NUM_SUBCH-1:0]                                hold_meta_q;
  logic            [NUM_SUBCH-1:0][ LINE_BITS-1:0]                hold_data_q;
  logic                                                           hold_turn_q;
  logic                                                           hold_turn_en;
  logic                                                           fwd_turn_q;
  logic                                                           fwd_turn_en;
  logic            [NUM_SUBCH-1:0]                                fwd_write;
  logic                                                           ram_wr_en;
  logic            [RB_SLOT_W-1:0]                                ram_wr_slot;
  mdn_rbuf_resp_t                                                 ram_wr_resp;
  logic            [LINE_BITS-1:0]                                ram_wr_data;

  // pick and read
  logic            [NUM_PORTS-1:0][     SLOTS-1:0]                eligible;
  logic            [NUM_PORTS-1:0]                                arb_pick_valid;
  logic            [NUM_PORTS-1:0][     SLOTS-1:0]                arb_pick_onehot;
  logic            [NUM_PORTS-1:0][ RB_SLOT_W-1:0]                arb_pick_slot;
  logic            [NUM_PORTS-1:0]                                pick_valid_q;
  logic            [NUM_PORTS-1:0]                                pick_valid_d;
  logic            [NUM_PORTS-1:0][ RB_SLOT_W-1:0]                pick_slot_q;
  logic            [NUM_PORTS-1:0]                                pick_en;
  logic            [NUM_PORTS-1:0]                                rd_req;
  logic            [NUM_PORTS-1:0]                                rd_issue;
  logic                                                           rd_issue_any;
  logic                                                           rd_port;
  logic            [RB_SLOT_W-1:0]                                rd_slot;
  logic                                                           rd_turn_q;
  logic                                                           rd_valid_q;
  logic                                                           rd_port_q;
  mdn_rout_meta_t                                                 rd_meta_q;
  mdn_rout_meta_t                                                 rd_meta_d;
  logic            [LINE_BITS-1:0]                                ram_rd_data;

  // output queue per port
  logic            [NUM_PORTS-1:0][ROUT_CNT_W-1:0]                rout_count_q;
  logic            [NUM_PORTS-1:0][ROUT_CNT_W-1:0]                rout_count_d;
  logic            [NUM_PORTS-1:0]                                rout_wr_ptr_q;
  logic            [NUM_PORTS-1:0]                                rout_rd_ptr_q;
  mdn_rout_meta_t  [NUM_PORTS-1:0][ROUT_DEPTH-1:0]                rout_meta_q;
  logic            [NUM_PORTS-1:0][ROUT_DEPTH-1:0][LINE_BITS-1:0] rout_data_q;
  logic            [NUM_PORTS-1:0]                                rout_push;
  mdn_rout_meta_t  [NUM_PORTS-1:0]                                rout_push_meta;
  logic            [NUM_PORTS-1:0][ LINE_BITS-1:0]                rout_push_data;
  logic            [NUM_PORTS-1:0]                                rout_pop;
  logic            [NUM_PORTS-1:0]                                port_idle;
  logic            [NUM_PORTS-1:0][  ROUT_CNT_W:0]                rout_occupancy;
  logic            [NUM_PORTS-1:0][ AXI_LEN_W-1:0]                r_beat_q;
  logic            [NUM_PORTS-1:0]                                r_fire;
  mdn_rout_meta_t  [NUM_PORTS-1:0]                                r_meta;

  // reservation of a free slot per port
  always_comb begin
    rsv_vec = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rsv_valid_q[p]) rsv_vec[rsv_slot_q[p]] = 1'b1;
    end
    free_vec = ~slot_valid_q & ~rsv_vec;
    free_low_found = 1'b0;
    free_low_slot = '0;
    free_high_found = 1'b0;
    free_high_slot = '0;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (free_vec[k] && !free_low_found) begin
        free_low_found = 1'b1;
        free_low_slot  = RB_SLOT_W'(k);
      end
    end
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (free_vec[k]) begin
        free_high_found = 1'b1;
        free_high_slot  = RB_SLOT_W'(k);
      end
    end
    rsv_need = ~rsv_valid_q | port_rbuf_alloc_valid;
    rsv_valid_d = rsv_valid_q & ~port_rbuf_alloc_valid;
    rsv_slot_d = rsv_slot_q;
    if (rsv_need[0]) begin
      rsv_valid_d[0] = free_low_found;
      rsv_slot_d[0]  = free_low_slot;
    end
    if (rsv_need[1]) begin
      rsv_valid_d[1] = free_high_found && !(rsv_need[0] && free_low_slot == free_high_slot);
      rsv_slot_d[1]  = free_high_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_valid_q <= '0;
    end else begin
      rsv_valid_q <= rsv_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rsv_need[p]) rsv_slot_q[p] <= rsv_slot_d[p];
    end
  end

  assign rbuf_port_slot_valid = rsv_valid_q;
  assign rbuf_port_slot = rsv_slot_q;

  // tail of each port and ID
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        tail_match[p][k] = slot_valid_q[k] && slot_tail_q[k] && slot_port_q[k] == p[0]
            && slot_ctx_q[k].id == port_rbuf_alloc[p].id;
      end
    end
  end

  // decoded line response and bypass to an idle R channel
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      dec_slot[s] = dec_host_line[s].tag.idx[RB_SLOT_W-1:0];
      dec_port[s] = slot_port_q[dec_slot[s]];
      dec_resp[s].poison = dec_host_line[s].status == ECC_UNCORR
          || dec_host_line[s].status == ECC_FATAL;
      dec_resp[s].resp = dec_resp[s].poison ? AXI_SLVERR : AXI_OKAY;
      dec_resp[s].zero = dec_host_line[s].status == ECC_FATAL;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_idle[p] = rout_count_q[p] == '0 && !pick_valid_q[p] && !(rd_valid_q && rd_port_q == p[0]);
    end
    bypass[0] = dec_host_valid[0] && slot_head_q[dec_slot[0]] && port_idle[dec_port[0]];
    bypass[1] = dec_host_valid[1] && slot_head_q[dec_slot[1]] && port_idle[dec_port[1]]
        && !(bypass[0] && dec_port[0] == dec_port[1]);
    bypass_port = '0;
    bypass_subch = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (bypass[s]) begin
        bypass_port[dec_port[s]]  = 1'b1;
        bypass_subch[dec_port[s]] = s[0];
      end
    end
  end

  // holding registers in front of the RAM write port
  always_comb begin
    hold_load = dec_host_valid & ~bypass;
    hold_write = '0;
    fwd_write = '0;
    host_wbuf_fwd_ready = '0;
    if (hold_valid_q[0] && hold_valid_q[1]) begin
      hold_write[hold_turn_q] = 1'b1;
    end else begin
      hold_write = hold_valid_q;
    end
    if (hold_valid_q == '0) begin
      host_wbuf_fwd_ready[0] = !fwd_turn_q || !wbuf_host_fwd_valid[1];
      host_wbuf_fwd_ready[1] = fwd_turn_q || !wbuf_host_fwd_valid[0];
    end
    fwd_write = wbuf_host_fwd_valid & host_wbuf_fwd_ready;
    hold_valid_d = hold_load | (hold_valid_q & ~hold_write);
    hold_turn_en = hold_valid_q[0] && hold_valid_q[1];
    fwd_turn_en = |fwd_write;

    ram_wr_en = |hold_write || |fwd_write;
    ram_wr_slot = '0;
    ram_wr_resp = '0;
    ram_wr_data = '0;
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (hold_write[s]) begin
        ram_wr_slot = hold_meta_q[s].slot;
        ram_wr_resp = hold_meta_q[s].resp;
        ram_wr_data = hold_data_q[s];
      end
    end
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (fwd_write[s]) begin
        ram_wr_slot = wbuf_host_fwd_slot[s];
        ram_wr_resp.poison = wbuf_host_fwd_poison[s];
        ram_wr_resp.resp = wbuf_host_fwd_poison[s] ? AXI_SLVERR : AXI_OKAY;
        ram_wr_resp.zero = 1'b0;
        ram_wr_data = wbuf_host_fwd_data[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_turn_q  <= 1'b0;
      fwd_turn_q   <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      if (hold_turn_en) hold_turn_q <= !hold_turn_q;
      if (fwd_turn_en) fwd_turn_q <= !fwd_write[1];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (hold_load[s]) begin
        hold_meta_q[s].slot <= dec_slot[s];
        hold_meta_q[s].resp <= dec_resp[s];
        hold_data_q[s] <= dec_host_line[s].data;
      end
    end
  end

  // line storage
  localparam int unsigned RAM_ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  typedef logic [RAM_ADDR_W-1:0] ram_addr_w;

  mdn_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_BITS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_addr_w'(ram_wr_slot)),
      .wr_data(ram_wr_data),
      .wr_be  ({LINE_BYTES{1'b1}}),
      .rd_en  (rd_issue_any),
      .rd_addr(ram_addr_w'(rd_slot)),
      .rd_data(ram_rd_data)
  );

  // oldest arrived head per port
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        eligible[p][k] = slot_valid_q[k] && slot_arrived_q[k] && slot_head_q[k]
            && slot_port_q[k] == p[0];
      end
    end
  end

  mdn_rbuf_arb #(
      .SLOTS(SLOTS)
  ) u_arb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rbuf_arb_alloc_valid(port_rbuf_alloc_valid),
      .rbuf_arb_alloc_slot (rsv_slot_q),
      .rbuf_arb_eligible   (eligible),
      .arb_rbuf_pick_valid (arb_pick_valid),
      .arb_rbuf_pick_onehot(arb_pick_onehot),
      .arb_rbuf_pick_slot  (arb_pick_slot)
  );

  // RAM read, one port per cycle
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      r_fire[p] = axi_rvalid[p] && axi_rready[p];
      rout_pop[p] = r_fire[p] && r_beat_q[p] == r_meta[p].beat_max;
      rout_occupancy[p] = (ROUT_CNT_W + 1)'(rout_count_q[p])
          + (ROUT_CNT_W + 1)'(rd_valid_q && rd_port_q == p[0])
          + (ROUT_CNT_W + 1)'(bypass_port[p])
          - (ROUT_CNT_W + 1)'(rout_pop[p]);
      rd_req[p] = pick_valid_q[p] && rout_occupancy[p] <= (ROUT_CNT_W + 1)'(ROUT_DEPTH - 1);
    end
    rd_issue = '0;
    if (rd_req[0] && (!rd_req[1] || !rd_turn_q)) begin
      rd_issue[0] = 1'b1;
    end else if (rd_req[1]) begin
      rd_issue[1] = 1'b1;
    end
    rd_issue_any = |rd_issue;
    rd_port = rd_issue[1];
    rd_slot = pick_slot_q[rd_port];
    rd_meta_d.slot = rd_slot;
    rd_meta_d.id = slot_ctx_q[rd_slot].id;
    rd_meta_d.beat_max = slot_ctx_q[rd_slot].beat_max;
    rd_meta_d.last = slot_ctx_q[rd_slot].last;
    rd_meta_d.resp = slot_resp_q[rd_slot];
    pick_en = ~pick_valid_q | rd_issue;
    pick_valid_d = pick_valid_q;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pick_en[p]) pick_valid_d[p] = arb_pick_valid[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= '0;
      rd_valid_q <= 1'b0;
      rd_port_q <= 1'b0;
      rd_turn_q <= 1'b0;
    end else begin
      pick_valid_q <= pick_valid_d;
      rd_valid_q   <= rd_issue_any;
      if (rd_issue_any) begin
        rd_port_q <= rd_port;
        rd_turn_q <= !rd_port;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pick_en[p]) pick_slot_q[p] <= arb_pick_slot[p];
    end
    if (rd_issue_any) rd_meta_q <= rd_meta_d;
  end

  // slot state update
  always_comb begin
    unlink_vec = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (pick_en[p]) unlink_vec |= arb_pick_onehot[p];
    end
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (bypass[s]) unlink_vec[dec_slot[s]] = 1'b1;
    end

    slot_valid_d = slot_valid_q;
    slot_arrived_d = slot_arrived_q;
    slot_head_d = slot_head_q;
    slot_tail_d = slot_tail_q;
    slot_ctx_en = '0;
    slot_ctx_port = '0;
    slot_ctx_d = '0;
    slot_resp_en = '0;
    slot_resp_d = '0;
    slot_next_en = '0;
    slot_next_d = '0;

    // unlink a picked or bypassed head and promote its successor
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (unlink_vec[k]) begin
        slot_head_d[k] = 1'b0;
        slot_tail_d[k] = 1'b0;
        if (!slot_tail_q[k]) slot_head_d[slot_next_q[k]] = 1'b1;
      end
    end

    // allocate behind the tail of the same port and ID
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (port_rbuf_alloc_valid[p]) begin
        slot_valid_d[rsv_slot_q[p]] = 1'b1;
        slot_arrived_d[rsv_slot_q[p]] = port_rbuf_alloc[p].decerr;
        slot_tail_d[rsv_slot_q[p]] = 1'b1;
        slot_head_d[rsv_slot_q[p]] = tail_match[p] == '0 || (tail_match[p] & unlink_vec) != '0;
        slot_ctx_en[rsv_slot_q[p]] = 1'b1;
        slot_ctx_port[rsv_slot_q[p]] = p[0];
        slot_ctx_d[rsv_slot_q[p]] = port_rbuf_alloc[p];
        slot_resp_en[rsv_slot_q[p]] = 1'b1;
        slot_resp_d[rsv_slot_q[p]].resp = port_rbuf_alloc[p].decerr ? AXI_DECERR : AXI_OKAY;
        slot_resp_d[rsv_slot_q[p]].poison = 1'b0;
        slot_resp_d[rsv_slot_q[p]].zero = port_rbuf_alloc[p].decerr;
        for (int unsigned k = 0; k < SLOTS; k++) begin
          if (tail_match[p][k]) begin
            slot_tail_d[k]  = 1'b0;
            slot_next_en[k] = 1'b1;
            slot_next_d[k]  = rsv_slot_q[p];
          end
        end
      end
    end

    // data arrival
    if (ram_wr_en) begin
      slot_arrived_d[ram_wr_slot] = 1'b1;
      slot_resp_en[ram_wr_slot] = 1'b1;
      slot_resp_d[ram_wr_slot] = ram_wr_resp;
    end

    // release once the last beat of the line has left
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rout_pop[p]) begin
        slot_valid_d[r_meta[p].slot]   = 1'b0;
        slot_arrived_d[r_meta[p].slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_arrived_q <= '0;
      slot_head_q <= '0;
      slot_tail_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_arrived_q <= slot_arrived_d;
      slot_head_q <= slot_head_d;
      slot_tail_q <= slot_tail_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (slot_ctx_en[k]) begin
        slot_ctx_q[k]  <= slot_ctx_d[k];
        slot_port_q[k] <= slot_ctx_port[k];
      end
      if (slot_resp_en[k]) slot_resp_q[k] <= slot_resp_d[k];
      if (slot_next_en[k]) slot_next_q[k] <= slot_next_d[k];
    end
  end

  // output queue per port
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rout_push[p] = 1'b0;
      rout_push_meta[p] = '0;
      rout_push_data[p] = '0;
      if (rd_valid_q && rd_port_q == p[0]) begin
        rout_push[p] = 1'b1;
        rout_push_meta[p] = rd_meta_q;
        rout_push_data[p] = rd_meta_q.resp.zero ? '0 : ram_rd_data;
      end else if (bypass_port[p]) begin
        rout_push[p] = 1'b1;
        rout_push_meta[p].slot = dec_slot[bypass_subch[p]];
        rout_push_meta[p].id = slot_ctx_q[dec_slot[bypass_subch[p]]].id;
        rout_push_meta[p].beat_max = slot_ctx_q[dec_slot[bypass_subch[p]]].beat_max;
        rout_push_meta[p].last = slot_ctx_q[dec_slot[bypass_subch[p]]].last;
        rout_push_meta[p].resp = dec_resp[bypass_subch[p]];
        rout_push_data[p] = dec_resp[bypass_subch[p]].zero ? '0
            : dec_host_line[bypass_subch[p]].data;
      end
      rout_count_d[p] = rout_count_q[p] + ROUT_CNT_W'(rout_push[p]) - ROUT_CNT_W'(rout_pop[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rout_count_q <= '0;
      rout_wr_ptr_q <= '0;
      rout_rd_ptr_q <= '0;
      r_beat_q <= '0;
    end else begin
      rout_count_q <= rout_count_d;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rout_push[p]) rout_wr_ptr_q[p] <= !rout_wr_ptr_q[p];
        if (rout_pop[p]) rout_rd_ptr_q[p] <= !rout_rd_ptr_q[p];
        if (r_fire[p]) r_beat_q[p] <= rout_pop[p] ? '0 : r_beat_q[p] + AXI_LEN_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rout_push[p]) begin
        rout_meta_q[p][rout_wr_ptr_q[p]] <= rout_push_meta[p];
        rout_data_q[p][rout_wr_ptr_q[p]] <= rout_push_data[p];
      end
    end
  end

  // R channel
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      r_meta[p] = rout_meta_q[p][rout_rd_ptr_q[p]];
      axi_rvalid[p] = rout_count_q[p] != '0;
      axi_rid[p] = r_meta[p].id;
      axi_rdata[p] = rout_data_q[p][rout_rd_ptr_q[p]];
      axi_rresp[p] = r_meta[p].resp.resp;
      axi_ruser[p] = '0;
      axi_ruser[p][0] = r_meta[p].resp.poison;
      axi_rlast[p] = r_meta[p].last && r_beat_q[p] == r_meta[p].beat_max;
    end
  end

  assign rbuf_pwr_busy = |slot_valid_q || |hold_valid_q || |pick_valid_q || rd_valid_q
      || |rout_count_q;

endmodule
