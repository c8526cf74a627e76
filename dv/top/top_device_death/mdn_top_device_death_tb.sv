// About 10,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine. Scrub is off so that the corrected-line count comes from host reads alone.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_dram_pkg::*;

  mdn_tb_harness harness ();

  longint lines[$];

  task automatic read_and_mix(int unsigned count);
    for (int n = 0; n < count; n++) begin
      int unsigned port;
      port = n % 2;
      if (n % 5 == 4) harness.bfm[port].write(harness.make_write(lines[$urandom % lines.size()], 0, 1));
      else harness.bfm[port].read(harness.make_read(lines[$urandom % lines.size()], 0, n % 4));
      while (harness.bfm[port].issued - harness.bfm[port].completed > 16) @(posedge harness.clk);
    end
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();
  endtask

  initial begin
    logic [31:0] mark;
    harness.test_name = "top_device_death";
    harness.watchdog_cycles = 60000;
    harness.scrub_en = 0;
    harness.bring_up();
    harness.set_backpressure(80, 1);

    // lines of subchannel 1 rank 0 only
    for (int i = 0; i < 48; i++) lines.push_back(harness.line_address(1, 0, i % 8, (i / 8) % 4, 10 + i / 32, i % 32));
    harness.preload(lines);

    // stuck-at bits on device 6, single-device correction under traffic
    harness.inject(1, 0, 6, FAULT_STUCK, 64'h0f0f_00ff_f0f0_ff00, 64'h0a0a_0055_5050_aa00);
    read_and_mix(60);

    // random flips on the same device
    harness.inject(1, 0, 6, FAULT_RANDOM, '1, '0, 60);
    read_and_mix(60);

    // the whole device returns garbage; the threshold marks it and erasure mode takes over with reads in flight
    harness.inject(1, 0, 6, FAULT_WHOLE);
    read_and_mix(120);
    harness.apb.read(harness.REG_MARK, mark);
    if (mark[23] !== 1'b1 || mark[19:16] !== 4'd6) begin
      fail($sformatf("top_device_death: MARK is %08h, expected device 6 marked on subchannel 1 rank 0", mark));
    end
    harness.ref_model.set_mark(1, 0, 1, 6);
    read_and_mix(80);
    harness.finish();
  end

endmodule
