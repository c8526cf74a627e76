// Traffic here is a few lines per init, well inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_apb_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  task automatic touch_lines();
    longint addr;
    addr = harness.line_address(1, harness.map.two_ranks, 3, 1, 77, 5);
    harness.bfm[0].write(harness.make_write(addr));
    harness.bfm[0].wait_idle();
    harness.bfm[1].read(harness.make_read(addr));
    harness.bfm[1].wait_idle();
  endtask

  initial begin
    logic [31:0] value;
    harness.test_name = "top_init_sequence";
    harness.watchdog_cycles = 60000;

    // two ranks, a list with a WAIT, an MPC, an END and an entry after it, ZQ on
    harness.bring_up();
    touch_lines();

    // static fields and INIT_CTRL are locked once DONE
    harness.apb.write(harness.REG_TIM_ROW, 32'h01010101, APB_EXPECT_ERROR);
    harness.apb.write(harness.REG_INIT_CTRL, 32'h1, APB_EXPECT_ERROR);
    harness.apb.check(harness.REG_TIM_ROW, harness.pack4(harness.timing.trcd, harness.timing.trp,
                                                         harness.timing.tras, harness.timing.trc));
    harness.apb.check(harness.REG_INIT_STATUS, harness.INIT_DONE, 32'h3);

    // one rank, no ZQ, a list that runs to its count without an END
    harness.core_reset();
    harness.apb.check(harness.REG_INIT_STATUS, harness.INIT_CONFIG, 32'h3);
    harness.map.two_ranks = 0;
    harness.zq_en = 0;
    harness.mrw_list.delete();
    for (int i = 0; i < 5; i++) begin
      harness.mrw_list.push_back('{kind: i == 2 ? MRW_KIND_MPC : MRW_KIND_MRW, rsvd: 14'(i), payload: 16'(16'h0100 * i + 3)});
    end
    harness.mrw_count = 5;
    harness.run_init();
    touch_lines();

    // an empty list with ZQ only
    harness.core_reset();
    harness.map.two_ranks = 1;
    harness.zq_en = 1;
    harness.mrw_count = 0;
    harness.run_init();
    touch_lines();

    harness.finish();
  end

endmodule
