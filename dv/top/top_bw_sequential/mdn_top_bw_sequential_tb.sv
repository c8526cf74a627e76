// Each measurement ends about 7,000 cycles after its init, inside the refresh window the DRAM model allows
// without a refresh engine, so refresh is not yet part of the figure.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_dram_pkg::*;

  mdn_tb_harness harness ();

  localparam int unsigned TARGET_PERCENT = 85;
  localparam int unsigned WARMUP = 1500;
  localparam int unsigned WINDOW = 4000;

  bit streaming;

  function automatic int unsigned column_commands(int unsigned subch);
    int unsigned total = 0;
    mdn_cmd_e kinds[4] = '{CMD_RD, CMD_RDA, CMD_WR, CMD_WRA};
    foreach (kinds[i]) if (harness.phy[subch].dram.command_count.exists(kinds[i])) total +=
        harness.phy[subch].dram.command_count[kinds[i]];
    return total;
  endfunction

  // port p streams over subchannel p: two read lines for each written line, all sequential
  task automatic stream(int unsigned port);
    longint read_next;
    longint write_next;
    read_next = harness.line_address(port, 0, 0, 0, 300, 0);
    write_next = harness.line_address(port, 1, 0, 0, 400, 0);
    while (streaming) begin
      harness.bfm[port].read(harness.make_read(read_next, 7, 1));
      read_next += 8 * 64;
      harness.bfm[port].write(harness.make_write(write_next, 3, 2));
      write_next += 4 * 64;
      while (harness.bfm[port].issued - harness.bfm[port].completed > 16) @(posedge harness.clk);
    end
  endtask

  task automatic measure(string mode);
    int unsigned start_count[NUM_SUBCH];
    int unsigned percent[NUM_SUBCH];
    streaming = 1;
    fork
      stream(0);
      stream(1);
    join_none
    repeat (WARMUP) @(posedge harness.clk);
    foreach (start_count[s]) start_count[s] = column_commands(s);
    repeat (WINDOW) @(posedge harness.clk);
    foreach (percent[s]) begin
      percent[s] = 100 * 2 * (column_commands(s) - start_count[s]) / WINDOW;
      $display("top_bw_sequential: %s refresh mode, subchannel %0d: data-bus utilization %0d%% (target %0d%%)", mode,
               s, percent[s], TARGET_PERCENT);
      if (percent[s] < TARGET_PERCENT) fail($sformatf("top_bw_sequential: utilization target missed on subchannel %0d",
                                                      s));
    end
    streaming = 0;
    harness.bfm[0].wait_idle();
    harness.bfm[1].wait_idle();
  endtask

  initial begin
    harness.test_name = "top_bw_sequential";
    harness.watchdog_cycles = 60000;
    harness.scrub_en = 0;
    harness.pd_en = 0;
    harness.bring_up();
    harness.set_backpressure(100, 0);
    harness.phy[0].rd_delay = 2;
    harness.phy[1].rd_delay = 2;
    measure("same-bank");

    harness.core_reset();
    harness.sb_mode = 0;
    harness.run_init();
    measure("all-bank");
    harness.finish();
  end

endmodule
