// A short test, inside the refresh window the DRAM model allows without a refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;

  mdn_tb_harness harness ();

  localparam int unsigned TARGET = 14;
  localparam int unsigned PHY_DELAY = 2;

  localparam logic [11:0] REG_PWR_CTRL = 12'h1E4;

  int unsigned worst_awake;
  int unsigned worst_powered_down;

  task automatic page_hit(int unsigned subch, int unsigned rank, int unsigned bank, bit powered_down);
    mdn_axi_txn txn;
    longint opener;
    int latency;
    opener = harness.line_address(subch, rank, bank, 1, 200 + bank, 3);

    // a pulled-in refresh may close the row while the rank idles, so the sample is taken only on an open row
    for (int attempt = 0; attempt < 4; attempt++) begin
      harness.bfm[0].read(harness.make_read(opener));
      harness.bfm[0].wait_idle();
      repeat (powered_down ? 300 : 40) @(posedge harness.clk);
      if (harness.phy[subch].dram.bank_open[rank][bank][1] && harness.phy[subch].dram.bank_row[rank][bank][1] == 200 + bank)
        break;
      if (attempt == 3) fail("top_latency: the row never stayed open for the page-hit read");
    end
    if (powered_down) begin
      logic [31:0] status;
      harness.apb.read(harness.REG_PWR_STATUS, status);
      if (!status[2*subch+rank]) fail($sformatf("top_latency: rank %0d of subchannel %0d not in power-down", rank,
                                                subch));
    end
    txn = harness.make_read(opener + 64 * 8 * 4 * (1 + bank % 3));
    harness.bfm[1].read(txn);
    harness.bfm[1].wait_idle();
    latency = int'(txn.rbeat_cycle[0] - txn.addr_cycle) - int'(harness.timing.trl) - int'(PHY_DELAY);
    $display("top_latency: page-hit read on subchannel %0d rank %0d%s: %0d cycles from AR to the first R beat, %0d beyond trl and the PHY delay",
             subch, rank, powered_down ? " from power-down" : "", txn.rbeat_cycle[0] - txn.addr_cycle, latency);
    if (powered_down && latency > int'(worst_powered_down)) worst_powered_down = latency;
    if (!powered_down && latency > int'(worst_awake)) worst_awake = latency;
  endtask

  initial begin
    harness.test_name = "top_latency";
    harness.watchdog_cycles = 40000;
    harness.page_policy = PAGE_OPEN;
    harness.pd_en = 0;
    harness.scrub_en = 0;
    harness.bring_up();
    harness.phy[0].rd_delay = PHY_DELAY;
    harness.phy[1].rd_delay = PHY_DELAY;
    harness.set_backpressure(100, 0);

    // idle ranks pull in refreshes first, which would close the rows under test
    repeat (1500) @(posedge harness.clk);
    for (int i = 0; i < 8; i++) page_hit(i % 2, (i / 2) % 2, i, 0);

    harness.apb.write(REG_PWR_CTRL, {16'd64, 14'h0, 1'b0, 1'b1});
    for (int i = 0; i < 4; i++) page_hit(i % 2, (i / 2) % 2, i, 1);

    $display("top_latency: idle page-hit read latency beyond trl and the PHY delay: %0d cycles awake, %0d from power-down (target %0d)",
             worst_awake, worst_powered_down, TARGET);
    if (worst_awake > TARGET || worst_powered_down > TARGET) fail("top_latency: latency target missed");
    harness.finish();
  end

endmodule
