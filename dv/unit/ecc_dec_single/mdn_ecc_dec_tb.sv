module tb;
  import mdn_pkg::*;
  import mdn_ecc_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int TWO_DEVICE_FAULTS = 100_000;

  typedef struct {
    tb_result_t           expected;
    mdn_rtag_t            tag;
    mdn_coord_t           coord;
    longint               due;
    logic                 check_report;
    logic                 check_data;
    logic [LINE_BITS-1:0] original;
  } pending_t;

  logic clk;
  logic rst_n;
  mdn_ecc_mode_e cfg_ecc_mode;
  mdn_mark_t err_dec_mark;
  logic phy_dec_valid;
  logic [LINE_CW_W-1:0] phy_dec_cw;
  mdn_rtag_t phy_dec_tag;
  mdn_coord_t phy_dec_coord;
  logic phy_dec_fatal;
  logic dec_valid;
  mdn_rdline_t dec_line;

  logic [CW_W-1:0] vectors[NUM_VECTORS];
  pending_t pending[$];
  longint cycle;
  int checked;
  int uncorrectable_count;
  int miss_count;
  string test_name;

  mdn_ecc_dec u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ecc_mode (cfg_ecc_mode),
      .err_dec_mark (err_dec_mark),
      .phy_dec_valid(phy_dec_valid),
      .phy_dec_cw   (phy_dec_cw),
      .phy_dec_tag  (phy_dec_tag),
      .phy_dec_coord(phy_dec_coord),
      .phy_dec_fatal(phy_dec_fatal),
      .dec_valid    (dec_valid),
      .dec_line     (dec_line)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  function automatic tb_line_t random_line();
    tb_line_t line;
    for (int k = 0; k < NUM_CW; k++) line[k] = vectors[$urandom_range(NUM_VECTORS-1)];
    return line;
  endfunction

  function automatic logic [7:0] nonzero_symbol();
    return 8'($urandom_range(255, 1));
  endfunction

  // output check, one sample per cycle between edges
  always @(negedge clk) begin
    if (rst_n && dec_valid) begin
      pending_t item;
      if (pending.size() == 0) $fatal(1, "dec_valid with no line sent");
      item = pending.pop_front();
      if (cycle != item.due) $fatal(1, "line out at cycle %0d, due %0d", cycle, item.due);
      if (dec_line.tag != item.tag || dec_line.coord != item.coord)
        $fatal(1, "tag or coordinates changed");
      if (dec_line.status != item.expected.status)
        $fatal(1, "status %s, expected %s", dec_line.status.name(), item.expected.status.name());
      if (dec_line.data != item.expected.data) $fatal(1, "data differs from the reference");
      if (item.check_data && dec_line.data != item.original)
        $fatal(1, "data differs from the line written");
      if (item.check_report && (dec_line.status == ECC_CORRECTED || dec_line.status == ECC_UNCORR)) begin
        if (dec_line.cw != item.expected.cw || dec_line.synd != item.expected.synd)
          $fatal(
              1,
              "report cw %0d synd %h, expected cw %0d synd %h",
              dec_line.cw,
              dec_line.synd,
              item.expected.cw,
              item.expected.synd
          );
        if (dec_line.dev != item.expected.dev)
          $fatal(1, "report dev %0d, expected %0d", dec_line.dev, item.expected.dev);
      end
      if (dec_line.status == ECC_UNCORR) uncorrectable_count++;
      checked++;
    end else if (rst_n && pending.size() > 0 && cycle > pending[0].due) begin
      $fatal(1, "line due at cycle %0d never came out", pending[0].due);
    end
  end

  // one line per call, driven between edges
  task automatic send(tb_line_t line, mdn_ecc_mode_e mode, logic fatal, mdn_mark_t mark,
                      logic [LINE_BITS-1:0] original, logic check_data);
    pending_t item;
    mdn_coord_t coord;
    logic erasure;
    coord = mdn_coord_t'({$urandom, $urandom});
    erasure = mark.valid[coord.rank];
    item.expected = ref_decode(line, mode, fatal, erasure, int'(mark.dev[coord.rank]));
    item.tag = mdn_rtag_t'($urandom);
    item.coord = coord;
    item.due = cycle + 2;
    item.check_report = 1'b1;
    item.check_data = check_data;
    item.original = original;
    pending.push_back(item);
    phy_dec_valid = 1'b1;
    phy_dec_cw = line;
    phy_dec_tag = item.tag;
    phy_dec_coord = coord;
    phy_dec_fatal = fatal;
    cfg_ecc_mode = mode;
    err_dec_mark = mark;
    @(negedge clk);
    phy_dec_valid = 1'b0;
    phy_dec_cw = 'x;
    phy_dec_tag = 'x;
    phy_dec_coord = 'x;
    phy_dec_fatal = 'x;
    // the mark may change once stage 1 has sampled it
    err_dec_mark = mdn_mark_t'($urandom);
    repeat ($urandom_range(1, 0)) @(negedge clk);
  endtask

  task automatic drain();
    repeat (4) @(negedge clk);
    if (pending.size() != 0) $fatal(1, "%0d lines not returned", pending.size());
  endtask

  // single-symbol errors at every device, in one, several and all codewords
  task automatic test_single();
    tb_line_t line;
    tb_line_t bad;
    logic [NUM_CW-1:0] hit;
    mdn_ecc_mode_e mode;
    for (int p = 0; p < NUM_DEV; p++) begin
      for (int pattern = 0; pattern < 40; pattern++) begin
        for (int m = 0; m < 3; m++) begin
          mode = mdn_ecc_mode_e'(m);
          line = random_line();
          bad  = line;
          if (pattern < NUM_CW) hit = NUM_CW'(1) << pattern;
          else if (pattern == NUM_CW) hit = '1;
          else hit = NUM_CW'($urandom_range(255, 1));
          for (int k = 0; k < NUM_CW; k++) if (hit[k]) bad[k][p] = bad[k][p] ^ nonzero_symbol();
          send(bad, mode, 1'b0, '0, line_data(line), mode == ECC_CORRECT);
          if (mode == ECC_CORRECT && pending[$].expected.dev != DEV_W'(p))
            $fatal(1, "reference located device %0d, injected %0d", pending[$].expected.dev, p);
          if (mode == ECC_CORRECT && pending[$].expected.status != ECC_CORRECTED)
            $fatal(1, "reference did not correct device %0d", p);
        end
      end
    end
    drain();
    $display("single-symbol errors: %0d lines checked", checked);

    // clean lines and fatal lines in every mode
    for (int i = 0; i < 300; i++) begin
      mode = mdn_ecc_mode_e'(i % 3);
      line = random_line();
      send(line, mode, 1'b0, mdn_mark_t'($urandom), line_data(line), 1'b1);
      send(line, mode, 1'b1, mdn_mark_t'($urandom), '0, 1'b1);
    end
    drain();

    // single errors that disagree on the device
    for (int i = 0; i < 2000; i++) begin
      int first_cw;
      int second_cw;
      int first_dev;
      int second_dev;
      line = random_line();
      bad = line;
      first_cw = $urandom_range(NUM_CW - 1);
      second_cw = (first_cw + $urandom_range(NUM_CW - 1)) % NUM_CW;
      first_dev = $urandom_range(NUM_DEV - 1);
      second_dev = (first_dev + $urandom_range(NUM_DEV - 1, 1)) % NUM_DEV;
      bad[first_cw][first_dev] = bad[first_cw][first_dev] ^ nonzero_symbol();
      bad[second_cw][second_dev] = bad[second_cw][second_dev] ^ nonzero_symbol();
      send(bad, ECC_CORRECT, 1'b0, '0, '0, 1'b0);
      if (first_cw != second_cw && pending[$].expected.status != ECC_UNCORR)
        $fatal(1, "reference corrected a disagreeing line");
      if (first_cw != second_cw && pending[$].expected.dev != DEV_W'(first_cw < second_cw ?
                                                                first_dev : second_dev))
        $fatal(1, "reference reported the wrong device");
    end
    drain();
  endtask

  // two devices corrupted in every beat
  task automatic test_two_device();
    tb_line_t line;
    int first_dev;
    int second_dev;
    uncorrectable_count = 0;
    checked = 0;
    miss_count = 0;
    for (int i = 0; i < TWO_DEVICE_FAULTS; i++) begin
      line = random_line();
      first_dev = $urandom_range(NUM_DEV - 1);
      second_dev = (first_dev + $urandom_range(NUM_DEV - 1, 1)) % NUM_DEV;
      for (int k = 0; k < NUM_CW; k++) begin
        line[k][first_dev] ^= {4'($urandom_range(15, 1)), 4'($urandom_range(15, 1))};
        line[k][second_dev] ^= {4'($urandom_range(15, 1)), 4'($urandom_range(15, 1))};
      end
      pending.push_back('{expected: ref_decode(line, ECC_CORRECT, 1'b0, 1'b0, 0),
                        tag: mdn_rtag_t'(i), coord: mdn_coord_t'(i), due: cycle + 2,
                        check_report: 1'b1, check_data: 1'b0, original: '0});
      if (pending[$].expected.status != ECC_UNCORR) begin
        miss_count++;
        $display("miss %0d: devices %0d and %0d reported %s device %0d", miss_count, first_dev,
                 second_dev, pending[$].expected.status.name(), pending[$].expected.dev);
      end
      phy_dec_valid = 1'b1;
      phy_dec_cw = line;
      phy_dec_tag = mdn_rtag_t'(i);
      phy_dec_coord = mdn_coord_t'(i);
      phy_dec_fatal = 1'b0;
      cfg_ecc_mode = ECC_CORRECT;
      err_dec_mark = '0;
      @(negedge clk);
    end
    phy_dec_valid = 1'b0;
    drain();
    $display("two-device faults: %0d lines, %0d reported uncorrectable, %0d missed", checked,
             uncorrectable_count, checked - uncorrectable_count);
    if (checked != TWO_DEVICE_FAULTS) $fatal(1, "only %0d lines checked", checked);
    if (uncorrectable_count * 1000 < TWO_DEVICE_FAULTS * 999)
      $fatal(1, "fewer than 99.9%% of two-device faults reported uncorrectable");
  endtask

  // marked device as an erasure, alone and with one further error
  task automatic test_erasure();
    tb_line_t line;
    tb_line_t bad;
    mdn_mark_t mark;
    int rank;
    int further_dev;
    int further_cw;
    for (int m = 0; m < NUM_DEV; m++) begin
      for (int i = 0; i < 200; i++) begin
        line = random_line();
        bad  = line;
        for (int k = 0; k < NUM_CW; k++) begin
          if ($urandom_range(1, 0) || i < 20) bad[k][m] = $urandom;
        end
        mark = '0;
        mark.valid = '1;
        mark.dev[0] = DEV_W'(m);
        mark.dev[1] = DEV_W'(m);
        send(bad, ECC_CORRECT, 1'b0, mark, line_data(line), 1'b1);
        if (pending[$].expected.status == ECC_UNCORR)
          $fatal(1, "reference failed an erasure alone");

        further_dev = (m + $urandom_range(NUM_DEV - 1, 1)) % NUM_DEV;
        further_cw = $urandom_range(NUM_CW - 1);
        bad[further_cw][further_dev] = bad[further_cw][further_dev] ^ nonzero_symbol();
        send(bad, ECC_CORRECT, 1'b0, mark, '0, 1'b0);
        if (pending[$].expected.status != ECC_UNCORR) $fatal(1, "reference missed a further error");

        // the other rank stays in normal decoding
        rank = $urandom_range(1, 0);
        mark.valid = 2'b01 << rank;
        send(bad, ECC_CORRECT, 1'b0, mark, '0, 1'b0);
      end
    end
    drain();
    $display("erasure: %0d lines checked", checked);

    // poison pattern in every mode and under every mark
    for (int dev = -1; dev < NUM_DEV; dev++) begin
      for (int m = 0; m < 3; m++) begin
        for (int i = 0; i < 20; i++) begin
          line = random_line();
          bad  = line;
          for (int k = 0; k < NUM_CW; k++) begin
            bad[k][NUM_DATA_DEV]   = ~bad[k][NUM_DATA_DEV];
            bad[k][NUM_DATA_DEV+1] = ~bad[k][NUM_DATA_DEV+1];
          end
          mark = '0;
          if (dev >= 0) begin
            mark.valid  = '1;
            mark.dev[0] = DEV_W'(dev);
            mark.dev[1] = DEV_W'(dev);
          end
          send(bad, mdn_ecc_mode_e'(m), 1'b0, mark, line_data(line), 1'b1);
          if (pending[$].expected.status != (m == ECC_OFF ? ECC_CLEAN : ECC_UNCORR))
            $fatal(
                1, "reference decoded the poison pattern as %s", pending[$].expected.status.name()
            );
        end
      end
    end
    drain();
    $display("poison: %0d lines checked", checked);
  endtask

  initial begin
    build_field();
    $readmemh(VECTOR_FILE, vectors);
    if (vectors[NUM_VECTORS-1] === 'x) $fatal(1, "vector file %s not read", VECTOR_FILE);
    if (!$value$plusargs("test=%s", test_name)) test_name = "single";
    cycle = 0;
    checked = 0;
    phy_dec_valid = 1'b0;
    phy_dec_cw = '0;
    phy_dec_tag = '0;
    phy_dec_coord = '0;
    phy_dec_fatal = 1'b0;
    cfg_ecc_mode = ECC_CORRECT;
    err_dec_mark = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (dec_valid !== 1'b0) $fatal(1, "dec_valid not low after reset");
    case (test_name)
      "single":  test_single();
      "twodev":  test_two_device();
      "erasure": test_erasure();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
