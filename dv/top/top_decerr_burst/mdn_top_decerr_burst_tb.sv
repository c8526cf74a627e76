// A short test, inside the refresh window the DRAM model allows without a refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  localparam longint BOUNDARY = 64'd1 << 26;

  initial begin
    harness.test_name = "top_decerr_burst";
    harness.watchdog_cycles = 30000;
    harness.map.capacity = 1;
    harness.bring_up();
    harness.set_backpressure(80, 1);

    // out-of-range line first, in the middle and last, for writes then reads
    for (int k = 0; k < 4; k++) begin
      longint start;
      start = BOUNDARY - 64 * (3 - k);
      harness.bfm[k % 2].write(harness.make_write(start, 3, k));
    end
    harness.bfm[0].write(harness.make_write(BOUNDARY - 32, 1, 5, 5, BURST_INCR));
    harness.bfm[1].write(harness.make_write(BOUNDARY + 64, 3, 6, 6, BURST_WRAP));
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();
    for (int k = 0; k < 4; k++) begin
      longint start;
      start = BOUNDARY - 64 * (3 - k);
      harness.bfm[(k + 1) % 2].read(harness.make_read(start, 3, k));
    end
    harness.bfm[0].read(harness.make_read(BOUNDARY - 192, 7, 7, 4, BURST_INCR));
    harness.bfm[1].read(harness.make_read(BOUNDARY + 64, 3, 6, 6, BURST_WRAP));
    harness.bfm[0].read(harness.make_read(BOUNDARY * 5, 0, 3, 6, BURST_FIXED));
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();
    if (harness.ref_model.decerr_seen < 10) $fatal(1, "only %0d DECERR beats seen", harness.ref_model.decerr_seen);
    harness.finish();
  end

endmodule
