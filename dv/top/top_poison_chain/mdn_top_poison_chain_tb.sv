// About 5,000 cycles of traffic after init, inside the refresh window the DRAM model allows without a
// refresh engine.
module tb;
  import mdn_pkg::*;
  import mdn_dv_pkg::*;
  import mdn_axi_pkg::*;
  import mdn_dram_pkg::*;

  mdn_tb_harness harness ();

  longint lines[$];

  initial begin
    mdn_axi_txn txn;
    mdn_coord_t coord;
    int unsigned subch;
    harness.test_name = "top_poison_chain";
    harness.watchdog_cycles = 40000;
    harness.scrub_en = 0;
    harness.bring_up();

    for (int i = 0; i < 8; i++) lines.push_back(harness.line_address(0, 1, i, 1, 33, i));
    harness.preload(lines);

    // two devices corrupt every beat: reads are uncorrectable
    harness.inject(0, 1, 2, FAULT_WHOLE);
    harness.inject(0, 1, 7, FAULT_WHOLE);
    harness.read_all(lines);
    if (harness.ref_model.slverr_seen < 8) $fatal(1, "uncorrectable reads not answered with SLVERR");

    // a partial write fills from the bad line and is poisoned, a forward from it is SLVERR
    txn = harness.make_write(lines[0]);
    txn.fill_random(40);
    harness.bfm[0].write(txn);
    harness.bfm[0].wait_idle();
    harness.bfm[1].read(harness.make_read(lines[0]));
    txn = harness.make_write(lines[0]);
    txn.fill_random(30);
    harness.bfm[0].write(txn);
    harness.bfm[0].wait_idle();
    harness.bfm[1].read(harness.make_read(lines[0]));
    harness.wait_quiet();

    // the poison pattern stays in the DRAM after the faults are gone
    harness.clear_faults();
    harness.ref_model.decode(lines[0] >> LINE_OFS_W, subch, coord);
    if (!harness.phy[0].dram.poisoned.exists(line_key_t'(coord))) begin
      fail("top_poison_chain: the poisoned line was not written with the poison pattern");
    end
    harness.read_all(lines, 1);

    // a full-line write clears it
    harness.bfm[0].write(harness.make_write(lines[0]));
    harness.bfm[0].wait_idle();
    harness.read_all(lines);
    harness.wait_quiet();
    if (harness.phy[0].dram.poisoned.exists(line_key_t'(coord))) fail("top_poison_chain: line still poisoned");
    harness.finish();
  end

endmodule
