// About 6,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_apb_pkg::*;

  mdn_tb_harness harness ();

  localparam logic [11:0] REG_SCHED_AGE = 12'h1C8;

  initial begin
    mdn_apb_result_t result;
    logic [31:0] value;
    logic [31:0] old_value;
    logic [31:0] new_value;
    harness.test_name = "top_reset_apb";
    harness.watchdog_cycles = 50000;
    harness.bring_up();
    harness.set_backpressure(70, 2);

    for (int round = 0; round < 6; round++) begin
      // traffic keeps running through the APB reset
      for (int n = 0; n < 40; n++) begin
        longint addr;
        addr = harness.line_address(n % 2, n % 2, n % 8, round % 4, 50 + round, n % 16);
        if (n % 2) harness.bfm[n % 2].read(harness.make_read(addr, 0, n % 4));
        else harness.bfm[n % 2].write(harness.make_write(addr, 0, n % 4));
      end

      // a write to a dynamic register abandoned in its setup or access phase takes effect whole or not at all
      harness.apb.read(REG_SCHED_AGE, old_value);
      new_value = 32'(100 + 37 * round);
      fork
        harness.apb.transfer(1, REG_SCHED_AGE, new_value, 4'hf, APB_EXPECT_OK, result);
        begin
          repeat (round % 2) @(negedge harness.clk);
          @(posedge harness.clk);
          harness.apb_reset(3 + round);
        end
      join
      if (result.completed) fail("top_reset_apb: a transfer completed through the APB reset");

      // a transfer presented during the reset waits with PREADY low and completes normally once it ends
      harness.apb.exact_wait_states = 0;
      harness.apb.max_wait = 16;
      fork
        harness.apb_reset(4);
        begin
          while (harness.preset_n !== 1'b1) @(posedge harness.clk);
          harness.apb.transfer(0, REG_SCHED_AGE, '0, '0, APB_EXPECT_OK, result);
        end
      join
      harness.apb.exact_wait_states = 1;
      harness.apb.max_wait = 0;
      if (!result.completed) fail("top_reset_apb: a read presented at the end of the APB reset did not complete");
      value = result.rdata;
      if (value[15:0] !== old_value[15:0] && value[15:0] !== new_value[15:0]) begin
        fail($sformatf("top_reset_apb: SCHED_AGE %04h after an abandoned write of %04h over %04h", value[15:0],
                       new_value[15:0], old_value[15:0]));
      end
      harness.apb.check(harness.REG_INIT_STATUS, harness.INIT_DONE, 32'h3);
      harness.bfm[0].wait_idle();
      harness.bfm[1].wait_idle();
    end
    harness.finish();
  end

endmodule
