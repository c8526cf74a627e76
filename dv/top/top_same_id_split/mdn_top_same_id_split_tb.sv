// About 4,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine. Subchannel 0 returns read data 24 cycles late, so lines of one burst complete out of
// order on the two subchannels.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  initial begin
    longint base;
    longint addresses[$];
    harness.test_name = "top_same_id_split";
    harness.watchdog_cycles = 40000;

    // consecutive lines alternate between the subchannels
    harness.map.subch_sel = 0;
    harness.map.bg_sel[0] = 12;
    harness.bring_up();
    harness.phy[0].rd_delay = 24;
    harness.phy[1].rd_delay = 1;

    base = 64'h40_0000;
    for (int i = 0; i < 64; i++) addresses.push_back(base + 64 * i);
    harness.preload(addresses);

    // same-ID bursts, each over both subchannels, back to back on one port, with a second ID between them
    harness.set_backpressure(90, 0);
    for (int k = 0; k < 8; k++) begin
      harness.bfm[0].read(harness.make_read(base + 64 * 8 * k, 7, 5));
      if (k % 2 == 1) harness.bfm[0].read(harness.make_read(base + 64 * (8 * k + 3), 0, 6));
    end
    harness.bfm[0].wait_idle();

    // single-line reads of one ID, starting on the slow subchannel
    for (int k = 0; k < 16; k++) harness.bfm[1].read(harness.make_read(base + 64 * k, 0, 9));
    harness.bfm[1].wait_idle();

    // both ports with the same ID values
    for (int k = 0; k < 6; k++) begin
      harness.bfm[0].read(harness.make_read(base + 64 * (5 * k), 3, 2));
      harness.bfm[1].read(harness.make_read(base + 64 * (5 * k + 1), 3, 2));
    end
    harness.finish();
  end

endmodule
