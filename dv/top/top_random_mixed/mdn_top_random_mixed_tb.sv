// About 9,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  longint lines[$];

  function automatic mdn_axi_txn random_txn(bit write);
    mdn_axi_txn txn;
    longint addr;
    int unsigned len;
    len = chance(70) ? 0 : $urandom % 3;
    addr = lines[$urandom % lines.size()] + (chance(30) ? $urandom % 64 : 0);
    if (write) begin
      txn = harness.make_write(addr, len, $urandom % 4);
      if (chance(40)) txn.fill_random(50);
    end else begin
      txn = harness.make_read(addr, len, $urandom % 4);
    end
    txn.qos = 4'($urandom);
    return txn;
  endfunction

  initial begin
    mdn_axi_txn txn;
    harness.test_name = "top_random_mixed";
    harness.watchdog_cycles = 60000;
    harness.bring_up();

    // a small set: both subchannels and ranks, row conflicts in one bank
    for (int i = 0; i < 16; i++) begin
      lines.push_back(harness.line_address(i % 2, (i / 2) % 2, i % 3, (i / 4) % 2, i < 12 ? 5 : 6, i % 5));
    end

    // both ports on one line in the same cycles
    for (int k = 0; k < 4; k++) begin
      harness.bfm[0].write(harness.make_write(lines[0], 0, 1));
      harness.bfm[1].write(harness.make_write(lines[0], 0, 1));
      harness.bfm[1].read(harness.make_read(lines[0], 0, 2));
      harness.bfm[0].read(harness.make_read(lines[0], 0, 2));
    end
    harness.wait_quiet();

    // read after write on one port, and on the other port once the B is back
    for (int k = 0; k < 6; k++) begin
      harness.bfm[0].write(harness.make_write(lines[k], 0, 3));
      harness.bfm[0].wait_idle();
      harness.bfm[k % 2].read(harness.make_read(lines[k], 0, 3));
    end
    harness.wait_quiet();

    // merging: partial writes back to back into one line, then a read
    for (int k = 0; k < 8; k++) begin
      txn = harness.make_write(lines[2], 0, k % 2);
      txn.fill_random(20);
      harness.bfm[k % 2].write(txn);
    end
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();
    harness.bfm[0].read(harness.make_read(lines[2]));
    harness.wait_quiet();

    // partial writes needing fills, with the line already in the DRAM and with a write entry ahead
    txn = harness.make_write(lines[3], 0, 0);
    txn.fill_random(30);
    harness.bfm[0].write(txn);
    harness.bfm[0].wait_idle();
    harness.bfm[1].read(harness.make_read(lines[3]));
    harness.bfm[0].write(harness.make_write(lines[4], 0, 0));
    txn = harness.make_write(lines[4], 0, 0);
    txn.fill_random(30);
    harness.bfm[0].write(txn);
    harness.bfm[0].wait_idle();
    harness.bfm[1].read(harness.make_read(lines[4]));
    harness.wait_quiet();

    // random mixed traffic with backpressure and ID reuse
    harness.set_backpressure(60, 3);
    for (int n = 0; n < 1200; n++) begin
      int unsigned port;
      port = $urandom % 2;
      if (chance(50)) harness.bfm[port].write(random_txn(1));
      else harness.bfm[port].read(random_txn(0));
      while (harness.bfm[port].issued - harness.bfm[port].completed > 24) @(posedge harness.clk);
    end
    harness.finish();
  end

endmodule
