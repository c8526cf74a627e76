module tb;
  import mdn_pkg::*;
  import mdn_ecc_tb_pkg::*;

  localparam int LINES = NUM_VECTORS / NUM_CW;
  localparam int WATCHDOG_CYCLES = 20_000;

  logic                     clk;
  logic                     rst_n;
  logic                     wbuf_enc_valid;
  logic     [LINE_BITS-1:0] wbuf_enc_data;
  logic                     wbuf_enc_poison;
  logic                     enc_phy_valid;
  logic     [LINE_CW_W-1:0] enc_phy_cw;

  logic     [     CW_W-1:0] vectors         [NUM_VECTORS];
  tb_line_t                 expected        [          $];
  int                       cycle;
  int                       checked;
  int                       poisoned;
  logic                     wbuf_valid_q;

  always @(posedge clk) wbuf_valid_q <= wbuf_enc_valid;

  mdn_ecc_enc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .wbuf_enc_valid (wbuf_enc_valid),
      .wbuf_enc_data  (wbuf_enc_data),
      .wbuf_enc_poison(wbuf_enc_poison),
      .enc_phy_valid  (enc_phy_valid),
      .enc_phy_cw     (enc_phy_cw)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // every encoded line is checked one cycle after it was presented
  always @(negedge clk) begin
    if (rst_n) begin
      if (enc_phy_valid !== (expected.size() > 0 && wbuf_valid_q))
        $fatal(
            1, "cycle %0d: enc_phy_valid %b not one cycle after the input", cycle, enc_phy_valid
        );
      if (enc_phy_valid) begin
        tb_line_t line;
        line = expected.pop_front();
        for (int k = 0; k < NUM_CW; k++) begin
          if (enc_phy_cw[CW_W*k+:CW_W] != line[k])
            $fatal(
                1,
                "line %0d codeword %0d: %h, galois %h",
                checked,
                k,
                enc_phy_cw[CW_W*k+:CW_W],
                line[k]
            );
        end
        checked++;
      end
    end
  end

  initial begin
    int vector;
    $readmemh(VECTOR_FILE, vectors);
    for (int i = 0; i < NUM_VECTORS; i++) begin
      if ($isunknown(vectors[i])) $fatal(1, "vector %0d not read from %s", i, VECTOR_FILE);
    end
    cycle = 0;
    checked = 0;
    poisoned = 0;
    vector = 0;
    rst_n = 1'b0;
    wbuf_enc_valid = 1'b0;
    wbuf_enc_data = '0;
    wbuf_enc_poison = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < LINES; i++) begin
      tb_line_t line;
      for (int k = 0; k < NUM_CW; k++) line[k] = vectors[vector+k];
      vector += NUM_CW;
      @(negedge clk);
      wbuf_enc_valid  = 1'b1;
      wbuf_enc_data   = line_data(line);
      wbuf_enc_poison = ($urandom_range(3, 0) == 0);
      if (wbuf_enc_poison) begin
        poisoned++;
        for (int k = 0; k < NUM_CW; k++) begin
          line[k][NUM_DATA_DEV]   = ~line[k][NUM_DATA_DEV];
          line[k][NUM_DATA_DEV+1] = ~line[k][NUM_DATA_DEV+1];
        end
      end
      expected.push_back(line);
      if ($urandom_range(2, 0) == 0) begin
        @(negedge clk);
        wbuf_enc_valid  = 1'b0;
        wbuf_enc_data   = LINE_BITS'({$urandom, $urandom});
        wbuf_enc_poison = 1'($urandom);
      end
    end
    @(negedge clk);
    wbuf_enc_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (checked != LINES || expected.size() != 0)
      $fatal(1, "%0d of %0d lines checked", checked, LINES);
    $display("%0d codewords match the galois encoder, %0d lines poisoned", checked * NUM_CW,
             poisoned);
    $display("TEST PASSED");
    $finish;
  end

endmodule
