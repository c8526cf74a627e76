module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_ref_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  always @(negedge clk) cycle_count++;

  mdn_axi_if axi0 (.clk(clk));
  mdn_axi_if axi1 (.clk(clk));

  mdn_axi_mem_slave slave0 (
    .clk(clk),
    .axi(axi0)
  );

  mdn_axi_mem_slave slave1 (
    .clk(clk),
    .axi(axi1)
  );

  mdn_axi_bfm   bfm[NUM_PORTS];
  mdn_ref_model ref_model;

  localparam longint BOUNDARY = 64'd1 << 26;

  function automatic mdn_axi_txn make(bit write, int unsigned id, longint addr, int unsigned len,
                                     int unsigned size, int unsigned burst);
    mdn_axi_txn txn = new();
    txn.write = write;
    txn.id = AXI_ID_W'(id);
    txn.addr = AXI_ADDR_W'(addr);
    txn.len = len;
    txn.size = size;
    txn.burst = burst;
    txn.qos = 4'($urandom);
    txn.lock = chance(10);
    if (write) txn.fill_random(80, chance(20));
    return txn;
  endfunction

  task automatic wait_all();
    foreach (bfm[p]) bfm[p].wait_idle();
  endtask

  initial begin
    ref_model = new();
    ref_model.map.capacity = 1;
    bfm[0] = new(axi0, 0);
    bfm[1] = new(axi1, 1);
    foreach (bfm[p]) begin
      bfm[p].listeners.push_back(ref_model);
      bfm[p].addr_delay_max = 3;
      bfm[p].data_delay_max = 2;
      bfm[p].bready_percent = 60;
      bfm[p].rready_percent = 60;
      bfm[p].run();
    end
    fork
      begin
        repeat (400000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_none

    // every burst type and size, written then read back after the B
    for (int unsigned size = 0; size <= 6; size++) begin
      for (int unsigned burst = 0; burst <= 2; burst++) begin
        int unsigned lens[$];
        if (burst == BURST_WRAP) lens = '{1, 3, 7, 15};
        else if (burst == BURST_FIXED) lens = '{0, 3, 15};
        else lens = '{0, 1, 2, 7, 31};
        foreach (lens[i]) begin
          longint unsigned bytes;
          longint addr;
          bytes = 64'd1 << size;
          addr = 64'h1000 * (size * 3 + burst) + 64'h40 * i + (burst == BURST_WRAP ? 0 : $urandom % 64);
          if (burst == BURST_WRAP) addr += bytes * ($urandom % (lens[i] + 1));
          bfm[i % 2].write(make(1, i, addr, lens[i], size, burst));
          bfm[i % 2].wait_idle();
          bfm[(i + 1) % 2].read(make(0, i, addr, lens[i], size, burst));
          bfm[(i + 1) % 2].wait_idle();
        end
      end
    end
    $display("bursts: done at cycle %0d", cycle_count);

    // bursts that cross the capacity
    bfm[0].write(make(1, 3, BOUNDARY - 128, 3, 6, BURST_INCR));
    bfm[1].read(make(0, 4, BOUNDARY - 64, 1, 6, BURST_INCR));
    wait_all();
    bfm[0].read(make(0, 3, BOUNDARY - 128, 3, 6, BURST_INCR));
    wait_all();
    if (ref_model.decerr_seen < 3) $fatal(1, "DECERR beats not seen");

    // random traffic on a few lines from both ports
    for (int n = 0; n < 3000; n++) begin
      int unsigned p;
      longint addr;
      int unsigned len;
      p = $urandom % 2;
      addr = 64'h40 * ($urandom % 6) + $urandom % 64;
      len = $urandom % 3;
      if (chance(50)) bfm[p].write(make(1, $urandom % 4, addr, len, 6, BURST_INCR));
      else bfm[p].read(make(0, $urandom % 4, addr, len, 6, BURST_INCR));
      if (n % 16 == 15) begin
        while (bfm[0].issued - bfm[0].completed > 12 || bfm[1].issued - bfm[1].completed > 12) @(posedge clk);
      end
    end
    wait_all();
    ref_model.report();
    if (ref_model.ambiguous_bytes == 0) $fatal(1, "random traffic produced no unsettled order");

    // the checks must catch a wrong byte and a wrong response
    capture_errors = 1;
    slave1.corrupt_next_read = 1;
    bfm[1].read(make(0, 1, 64'h2000, 0, 6, BURST_INCR));
    wait_all();
    if (take_captured("ref:") == 0) $fatal(1, "corrupted read data not caught");
    slave0.wrong_bresp_next = 1;
    bfm[0].write(make(1, 1, 64'h2000, 0, 6, BURST_INCR));
    wait_all();
    if (take_captured("BRESP") == 0) $fatal(1, "wrong BRESP not caught");
    capture_errors = 0;
    if (captured.size() != 0) $fatal(1, "unexpected captured errors");

    if (error_count != 0) $fatal(1, "%0d errors", error_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
