// Each phase runs about 3,000 cycles after its init, inside the refresh window the DRAM model allows
// without a refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_apb_pkg::*;

  mdn_tb_harness harness ();

  task automatic traffic(int unsigned count, int unsigned row);
    for (int n = 0; n < count; n++) begin
      longint addr;
      addr = harness.line_address(n % 2, (n / 2) % 2, n % 8, n % 4, row, n % 8);
      if (n % 3 == 2) harness.bfm[n % 2].read(harness.make_read(addr, n % 2, n % 4));
      else harness.bfm[n % 2].write(harness.make_write(addr, n % 2, n % 4));
    end
  endtask

  initial begin
    mdn_apb_result_t result;
    bit config_seen;
    harness.test_name = "top_reset_core";
    harness.watchdog_cycles = 60000;
    harness.bring_up();
    harness.set_backpressure(70, 2);

    for (int round = 0; round < 3; round++) begin
      // traffic in flight when the core reset falls
      traffic(80, 20 + round);
      repeat (150 + 70 * round) @(posedge harness.clk);

      fork
        harness.core_reset(8);
        begin
          // an APB transfer during the core reset ends at once with PSLVERR
          repeat (2) @(negedge harness.clk);
          harness.apb.transfer(0, harness.REG_INIT_STATUS, '0, '0, APB_EXPECT_ERROR, result);
        end
      join

      // AXI requests already waiting in the first cycle out of reset, and APB reads from that cycle on
      traffic(20, 30 + round);
      config_seen = 0;
      for (int k = 0; k < 4; k++) begin
        harness.apb.transfer(0, harness.REG_INIT_STATUS, '0, '0, APB_EXPECT_ANY, result);
        if (!result.slverr) begin
          if (result.rdata[1:0] != harness.INIT_CONFIG) fail($sformatf("top_reset_core: INIT_STATUS %0d after reset",
                                                                       result.rdata[1:0]));
          config_seen = 1;
        end
      end
      if (!config_seen) fail("top_reset_core: no APB read served after the core reset");
      harness.run_init();
      traffic(60, 40 + round);
      harness.bfm[0].wait_idle();
      harness.bfm[1].wait_idle();
    end
    harness.finish();
  end

endmodule
