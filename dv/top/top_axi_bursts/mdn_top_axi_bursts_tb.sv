// About 6,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  task automatic burst_pair(int unsigned port, longint addr, int unsigned len, int unsigned size, int unsigned burst,
                            int unsigned id);
    mdn_axi_txn write_txn;
    write_txn = harness.make_write(addr, len, id, size, burst);
    write_txn.fill_random(75, chance(25));
    harness.bfm[port].write(write_txn);
    harness.bfm[port].wait_idle();
    harness.bfm[1-port].read(harness.make_read(addr, len, id + 1, size, burst));
  endtask

  initial begin
    harness.test_name = "top_axi_bursts";
    harness.watchdog_cycles = 40000;
    harness.bring_up();
    harness.set_backpressure(70, 2);

    // every type and size, unaligned starts, random strobes, some strobes outside the beat's lanes
    for (int unsigned size = 0; size <= 6; size++) begin
      for (int unsigned burst = 0; burst <= 2; burst++) begin
        int unsigned lens[$];
        if (burst == BURST_WRAP) lens = '{1, 3, 7, 15};
        else if (burst == BURST_FIXED) lens = '{0, 5, 15};
        else lens = '{0, 2, 9};
        foreach (lens[i]) begin
          longint addr;
          longint unsigned bytes;
          bytes = 64'd1 << size;
          addr = harness.line_address((size + i) % 2, i % 2, size, burst, 16 * i + burst, 0);
          addr += (size * 3 + burst) * 64'h2000;
          if (burst == BURST_WRAP) addr += bytes * ($urandom % (lens[i] + 1));
          else addr += $urandom % 64;
          burst_pair((size + burst + i) % 2, addr, lens[i], size, burst, 2 * i);
        end
      end
      harness.bfm[0].wait_idle();
      harness.bfm[1].wait_idle();
    end

    // long INCR bursts, one at the full 256 beats
    burst_pair(0, harness.line_address(0, 0, 0, 0, 900, 0), 255, 6, BURST_INCR, 9);
    burst_pair(1, harness.line_address(1, 1, 0, 0, 901, 0) + 24, 63, 5, BURST_INCR, 10);
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();

    // exclusive accesses are performed and answered OKAY
    begin
      mdn_axi_txn txn;
      txn = harness.make_write(harness.line_address(0, 1, 2, 3, 7, 9), 1);
      txn.lock = 1;
      harness.bfm[0].write(txn);
      harness.bfm[0].wait_idle();
      txn = harness.make_read(harness.line_address(0, 1, 2, 3, 7, 9), 1);
      txn.lock = 1;
      harness.bfm[0].read(txn);
    end
    harness.finish();
  end

endmodule
