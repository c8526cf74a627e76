package mdn_axi_pkg;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;

  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;

  class mdn_axi_txn;
    bit                    write;
    int unsigned           port;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           size;
    int unsigned           burst;
    bit                    lock;
    logic [AXI_QOS_W-1:0]  qos;
    logic [AXI_DATA_W-1:0] wdata[$];
    logic [AXI_STRB_W-1:0] wstrb[$];
    int                    wlast_at;

    // results
    logic [1:0]            bresp;
    logic [AXI_DATA_W-1:0] rdata[$];
    logic [1:0]            rresp[$];
    logic                  ruser[$];
    longint                rbeat_cycle[$];
    longint                addr_cycle;
    longint                done_cycle;
    longint                first_data_cycle;
    int unsigned           seq;
    bit                    done;
    bit                    aborted;

    function new();
      len = 0;
      size = 6;
      burst = BURST_INCR;
      wlast_at = -1;
      addr_cycle = -1;
      done_cycle = -1;
      first_data_cycle = -1;
    endfunction

    function string describe();
      return $sformatf("%s port %0d id %0h addr %0h len %0d size %0d burst %0d", write ? "write" : "read", port, id,
                       addr, len, size, burst);
    endfunction

    // byte address of a beat under the AXI4 burst rules
    function logic [AXI_ADDR_W-1:0] beat_addr(int unsigned beat);
      longint unsigned bytes = 64'd1 << size;
      longint unsigned start = addr;
      longint unsigned aligned = (start / bytes) * bytes;
      longint unsigned container;
      longint unsigned low;
      case (burst)
        BURST_FIXED: return addr;
        BURST_WRAP: begin
          container = bytes * (len + 1);
          low = (start / container) * container;
          if (beat == 0) return addr;
          return AXI_ADDR_W'(low + ((aligned - low + beat * bytes) % container));
        end
        default: begin
          if (beat == 0) return addr;
          return AXI_ADDR_W'(aligned + beat * bytes);
        end
      endcase
    endfunction

    // active byte lanes of a beat
    function logic [AXI_STRB_W-1:0] beat_lanes(int unsigned beat);
      logic [AXI_STRB_W-1:0] lanes = '0;
      longint unsigned bytes = 64'd1 << size;
      longint unsigned a = beat_addr(beat);
      longint unsigned aligned = (a / bytes) * bytes;
      for (longint unsigned b = a; b < aligned + bytes; b++) lanes[b % AXI_STRB_W] = 1'b1;
      return lanes;
    endfunction

    // random data, strobes limited to the active lanes unless told otherwise
    function void fill_random(int unsigned strobe_percent = 100, bit any_lane = 0);
      wdata.delete();
      wstrb.delete();
      for (int unsigned beat = 0; beat <= len; beat++) begin
        logic [AXI_DATA_W-1:0] data;
        logic [AXI_STRB_W-1:0] strobes;
        logic [AXI_STRB_W-1:0] lanes = any_lane ? '1 : beat_lanes(beat);
        for (int i = 0; i < AXI_DATA_W / 32; i++) data[32*i+:32] = $urandom;
        for (int i = 0; i < AXI_STRB_W; i++) strobes[i] = lanes[i] && chance(strobe_percent);
        wdata.push_back(data);
        wstrb.push_back(strobes);
      end
    endfunction
  endclass

  // the reference model and tests listen to the handshakes through this
  virtual class mdn_axi_listener;
    pure virtual function void address_done(mdn_axi_txn txn);
    pure virtual function void read_beat(mdn_axi_txn txn, int unsigned beat);
    pure virtual function void response_done(mdn_axi_txn txn);
    pure virtual function void aborted(mdn_axi_txn txn);
  endclass

  class mdn_axi_bfm;
    virtual mdn_axi_if vif;
    int unsigned       port;
    mdn_axi_listener   listeners[$];

    // knobs
    int unsigned addr_delay_max;
    int unsigned data_delay_max;
    int unsigned bready_percent;
    int unsigned rready_percent;
    int unsigned valid_gap_percent;
    bit          w_early;

    bit     in_reset;
    int unsigned epoch;
    int unsigned issued;
    int unsigned completed;
    int unsigned seq_counter;

    mdn_axi_txn aw_queue[$];
    mdn_axi_txn w_queue[$];
    mdn_axi_txn ar_queue[$];
    mdn_axi_txn b_waiting[$];
    mdn_axi_txn r_waiting[$];
    int unsigned r_beat[mdn_axi_txn];
    int unsigned w_sent[mdn_axi_txn];

    // previous-cycle outputs for the stability checks
    bit                     b_pending;
    logic [AXI_ID_W-1:0]    b_id_held;
    logic [1:0]             b_resp_held;
    bit                     r_pending;
    logic [AXI_ID_W-1:0]    r_id_held;
    logic [AXI_DATA_W-1:0]  r_data_held;
    logic [1:0]             r_resp_held;
    logic                   r_last_held;

    function new(virtual mdn_axi_if axi, int unsigned port_index);
      vif = axi;
      port = port_index;
      addr_delay_max = 0;
      data_delay_max = 0;
      bready_percent = 100;
      rready_percent = 100;
      valid_gap_percent = 0;
      w_early = 0;
    endfunction

    function void drive_idle();
      vif.awvalid = 1'b0;
      vif.awid = '0;
      vif.awaddr = '0;
      vif.awlen = '0;
      vif.awsize = '0;
      vif.awburst = '0;
      vif.awlock = 1'b0;
      vif.awcache = '0;
      vif.awprot = '0;
      vif.awqos = '0;
      vif.wvalid = 1'b0;
      vif.wdata = '0;
      vif.wstrb = '0;
      vif.wlast = 1'b0;
      vif.bready = 1'b0;
      vif.arvalid = 1'b0;
      vif.arid = '0;
      vif.araddr = '0;
      vif.arlen = '0;
      vif.arsize = '0;
      vif.arburst = '0;
      vif.arlock = 1'b0;
      vif.arcache = '0;
      vif.arprot = '0;
      vif.arqos = '0;
      vif.rready = 1'b0;
    endfunction

    function void write(mdn_axi_txn txn);
      txn.write = 1;
      txn.port = port;
      if (txn.wdata.size() != txn.len + 1) txn.fill_random();
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      issued++;
    endfunction

    function void read(mdn_axi_txn txn);
      txn.write = 0;
      txn.port = port;
      ar_queue.push_back(txn);
      issued++;
    endfunction

    function bit idle();
      return issued == completed;
    endfunction

    task wait_idle(longint limit = 200000);
      longint start = cycle_count;
      while (!idle()) begin
        @(posedge vif.clk);
        if (cycle_count - start > limit) begin
          fail($sformatf("axi port %0d: %0d transactions still open after %0d cycles", port, issued - completed,
                         limit));
          return;
        end
      end
    endtask

    // a core reset drops every open transaction without a response
    function void abort_all();
      mdn_axi_txn open[$];
      in_reset = 1;
      epoch++;
      foreach (aw_queue[i]) open.push_back(aw_queue[i]);
      foreach (ar_queue[i]) open.push_back(ar_queue[i]);
      foreach (b_waiting[i]) open.push_back(b_waiting[i]);
      foreach (r_waiting[i]) open.push_back(r_waiting[i]);
      foreach (w_queue[i]) begin
        bool_push(open, w_queue[i]);
      end
      foreach (open[i]) begin
        if (!open[i].aborted) begin
          open[i].aborted = 1;
          completed++;
          foreach (listeners[k]) listeners[k].aborted(open[i]);
        end
      end
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      b_waiting.delete();
      r_waiting.delete();
      r_beat.delete();
      w_sent.delete();
      b_pending = 0;
      r_pending = 0;
      drive_idle();
    endfunction

    function void bool_push(ref mdn_axi_txn open[$], input mdn_axi_txn txn);
      foreach (open[i]) if (open[i] == txn) return;
      open.push_back(txn);
    endfunction

    function void release_reset();
      in_reset = 0;
    endfunction

    task run();
      drive_idle();
      fork
        aw_thread();
        w_thread();
        ar_thread();
        b_thread();
        r_thread();
      join_none
    endtask

    task automatic wait_cycles(int unsigned count);
      repeat (count) @(negedge vif.clk);
    endtask

    task automatic aw_thread();
      bit at_negedge = 0;
      forever begin
        mdn_axi_txn txn;
        int unsigned my_epoch;
        if (!at_negedge) @(negedge vif.clk);
        at_negedge = 0;
        vif.awvalid = 1'b0;
        if (in_reset || aw_queue.size() == 0) continue;
        txn = aw_queue[0];
        my_epoch = epoch;
        wait_cycles(random_range(0, addr_delay_max));
        if (epoch != my_epoch) continue;
        vif.awvalid = 1'b1;
        vif.awid = txn.id;
        vif.awaddr = txn.addr;
        vif.awlen = AXI_LEN_W'(txn.len);
        vif.awsize = 3'(txn.size);
        vif.awburst = 2'(txn.burst);
        vif.awlock = txn.lock;
        vif.awcache = 4'h3;
        vif.awprot = '0;
        vif.awqos = txn.qos;
        do @(posedge vif.clk); while (vif.awready !== 1'b1 && epoch == my_epoch);
        if (epoch != my_epoch) continue;
        txn.addr_cycle = cycle_count;
        txn.seq = seq_counter++;
        void'(aw_queue.pop_front());
        b_waiting.push_back(txn);
        foreach (listeners[k]) listeners[k].address_done(txn);
        @(negedge vif.clk);
        at_negedge = 1;
      end
    endtask

    // W beats go in AW order; with w_early they are offered before the AW handshake
    task automatic w_thread();
      bit at_negedge = 0;
      forever begin
        mdn_axi_txn txn;
        int unsigned my_epoch;
        int unsigned beat;
        if (!at_negedge) @(negedge vif.clk);
        at_negedge = 0;
        vif.wvalid = 1'b0;
        if (in_reset || w_queue.size() == 0) continue;
        txn = w_queue[0];
        if (txn.addr_cycle < 0 && !w_early) continue;
        if (valid_gap_percent != 0 && chance(valid_gap_percent)) continue;
        my_epoch = epoch;
        beat = w_sent.exists(txn) ? w_sent[txn] : 0;
        wait_cycles(random_range(0, data_delay_max));
        if (epoch != my_epoch) continue;
        vif.wvalid = 1'b1;
        vif.wdata = txn.wdata[beat];
        vif.wstrb = txn.wstrb[beat];
        vif.wlast = (txn.wlast_at < 0) ? (beat == txn.len) : (beat == txn.wlast_at);
        do @(posedge vif.clk); while (vif.wready !== 1'b1 && epoch == my_epoch);
        if (epoch != my_epoch) continue;
        if (txn.addr_cycle < 0) begin
          fail($sformatf("axi port %0d: W beat taken at cycle %0d ahead of its AW (%s)", port, cycle_count,
                         txn.describe()));
        end
        if (txn.first_data_cycle < 0) txn.first_data_cycle = cycle_count;
        w_sent[txn] = beat + 1;
        if (beat == txn.len) begin
          void'(w_queue.pop_front());
          w_sent.delete(txn);
        end
        @(negedge vif.clk);
        at_negedge = 1;
      end
    endtask

    task automatic ar_thread();
      bit at_negedge = 0;
      forever begin
        mdn_axi_txn txn;
        int unsigned my_epoch;
        if (!at_negedge) @(negedge vif.clk);
        at_negedge = 0;
        vif.arvalid = 1'b0;
        if (in_reset || ar_queue.size() == 0) continue;
        txn = ar_queue[0];
        my_epoch = epoch;
        wait_cycles(random_range(0, addr_delay_max));
        if (epoch != my_epoch) continue;
        vif.arvalid = 1'b1;
        vif.arid = txn.id;
        vif.araddr = txn.addr;
        vif.arlen = AXI_LEN_W'(txn.len);
        vif.arsize = 3'(txn.size);
        vif.arburst = 2'(txn.burst);
        vif.arlock = txn.lock;
        vif.arcache = 4'h3;
        vif.arprot = '0;
        vif.arqos = txn.qos;
        do @(posedge vif.clk); while (vif.arready !== 1'b1 && epoch == my_epoch);
        if (epoch != my_epoch) continue;
        txn.addr_cycle = cycle_count;
        txn.seq = seq_counter++;
        void'(ar_queue.pop_front());
        r_waiting.push_back(txn);
        r_beat[txn] = 0;
        foreach (listeners[k]) listeners[k].address_done(txn);
        @(negedge vif.clk);
        at_negedge = 1;
      end
    endtask

    task automatic b_thread();
      forever begin
        @(negedge vif.clk);
        vif.bready = !in_reset && chance(bready_percent);
        @(posedge vif.clk);
        if (in_reset) continue;
        if (b_pending && (vif.bvalid !== 1'b1 || vif.bid !== b_id_held || vif.bresp !== b_resp_held)) begin
          fail($sformatf("axi port %0d: B changed or dropped before its handshake at cycle %0d", port, cycle_count));
        end
        b_pending = 0;
        if ($isunknown(vif.bvalid)) fail($sformatf("axi port %0d: bvalid unknown at cycle %0d", port, cycle_count));
        if (vif.bvalid !== 1'b1) continue;
        if (vif.bready !== 1'b1) begin
          b_pending = 1;
          b_id_held = vif.bid;
          b_resp_held = vif.bresp;
          continue;
        end
        take_b(vif.bid, vif.bresp);
      end
    endtask

    // B responses of a port come back in AW order
    function void take_b(logic [AXI_ID_W-1:0] id, logic [1:0] resp);
      mdn_axi_txn txn;
      if (b_waiting.size() == 0) begin
        fail($sformatf("axi port %0d: B with id %0h and no write open at cycle %0d", port, id, cycle_count));
        return;
      end
      txn = b_waiting[0];
      if (txn.id !== id) begin
        fail($sformatf("axi port %0d: B id %0h at cycle %0d, the oldest open write has id %0h (%s)", port, id, cycle_count,
                       txn.id, txn.describe()));
      end
      if (w_queue.size() != 0 && w_queue[0] == txn) begin
        fail($sformatf("axi port %0d: B at cycle %0d before the last W beat of %s", port, cycle_count, txn.describe()));
      end
      void'(b_waiting.pop_front());
      txn.bresp = resp;
      txn.done_cycle = cycle_count;
      txn.done = 1;
      completed++;
      foreach (listeners[k]) listeners[k].response_done(txn);
    endfunction

    task automatic r_thread();
      forever begin
        @(negedge vif.clk);
        vif.rready = !in_reset && chance(rready_percent);
        @(posedge vif.clk);
        if (in_reset) continue;
        if (r_pending && (vif.rvalid !== 1'b1 || vif.rid !== r_id_held || vif.rdata !== r_data_held ||
                          vif.rresp !== r_resp_held || vif.rlast !== r_last_held)) begin
          fail($sformatf("axi port %0d: R changed or dropped before its handshake at cycle %0d", port, cycle_count));
        end
        r_pending = 0;
        if ($isunknown(vif.rvalid)) fail($sformatf("axi port %0d: rvalid unknown at cycle %0d", port, cycle_count));
        if (vif.rvalid !== 1'b1) continue;
        if (vif.rready !== 1'b1) begin
          r_pending = 1;
          r_id_held = vif.rid;
          r_data_held = vif.rdata;
          r_resp_held = vif.rresp;
          r_last_held = vif.rlast;
          continue;
        end
        take_r(vif.rid, vif.rdata, vif.rresp, vif.rlast, vif.ruser);
      end
    endtask

    // beats of one ID go to the oldest open read of that ID
    function void take_r(logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] data, logic [1:0] resp, logic last,
                         logic [AXI_RUSER_W-1:0] user);
      mdn_axi_txn txn;
      int index = -1;
      int unsigned beat;
      foreach (r_waiting[i]) begin
        if (r_waiting[i].id === id) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("axi port %0d: R with id %0h and no read open at cycle %0d", port, id, cycle_count));
        return;
      end
      txn = r_waiting[index];
      beat = r_beat[txn];
      if ($isunknown({data, resp, last, user})) begin
        fail($sformatf("axi port %0d: R beat %0d of %s has unknown bits at cycle %0d", port, beat, txn.describe(),
                       cycle_count));
      end
      if (last !== (beat == txn.len)) begin
        fail($sformatf("axi port %0d: RLAST %0b on beat %0d of %s at cycle %0d", port, last, beat, txn.describe(),
                       cycle_count));
      end
      if (txn.first_data_cycle < 0) txn.first_data_cycle = cycle_count;
      txn.rdata.push_back(data);
      txn.rresp.push_back(resp);
      txn.ruser.push_back(user[0]);
      txn.rbeat_cycle.push_back(cycle_count);
      foreach (listeners[k]) listeners[k].read_beat(txn, beat);
      if (beat == txn.len || last === 1'b1) begin
        r_waiting.delete(index);
        r_beat.delete(txn);
        txn.done_cycle = cycle_count;
        txn.done = 1;
        completed++;
        foreach (listeners[k]) listeners[k].response_done(txn);
      end else begin
        r_beat[txn] = beat + 1;
      end
    endfunction

  endclass

endpackage
