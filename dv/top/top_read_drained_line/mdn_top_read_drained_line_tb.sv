// About 6,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  initial begin
    longint line;
    harness.test_name = "top_read_drained_line";
    harness.watchdog_cycles = 40000;
    harness.bring_up();

    // an idle controller drains a lone write at once, so a read placed 0 to 40 cycles after the B meets
    // the entry before its pick, between the pick and the fetch, and after the release
    for (int delay = 0; delay < 40; delay++) begin
      line = harness.line_address(delay % 2, (delay / 2) % 2, delay % 8, delay % 4, 40 + delay, delay % 16);
      harness.bfm[0].write(harness.make_write(line, 0, 1));
      harness.bfm[0].wait_idle();
      repeat (delay) @(posedge harness.clk);
      harness.bfm[1].read(harness.make_read(line, 0, 2));
      harness.bfm[1].wait_idle();
    end

    // the same with a second write to the line in flight behind the read
    for (int delay = 0; delay < 24; delay += 3) begin
      line = harness.line_address(0, 1, delay % 8, 2, 90, delay);
      harness.bfm[0].write(harness.make_write(line, 0, 1));
      harness.bfm[0].wait_idle();
      repeat (delay) @(posedge harness.clk);
      harness.bfm[1].read(harness.make_read(line, 0, 2));
      harness.bfm[0].write(harness.make_write(line, 0, 1));
      harness.bfm[0].wait_idle();
      harness.bfm[1].wait_idle();
    end
    harness.finish();
  end

endmodule
