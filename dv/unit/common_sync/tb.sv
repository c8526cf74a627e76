module tb;
  logic clk = 1'b0;
  logic rst_n_in;
  logic rst_n_out;
  logic sync_rst_n;
  logic [3:0] sync_d;
  logic [3:0] sync_q;
  logic gate_en;
  logic test_en;
  logic gclk;
  int unsigned gated_edges;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  mdn_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out)
  );

  mdn_sync #(
    .WIDTH      (4),
    .RESET_VALUE(4'ha)
  ) u_sync (
    .clk  (clk),
    .rst_n(sync_rst_n),
    .d    (sync_d),
    .q    (sync_q)
  );

  mdn_clock_gate u_gate (
    .clk    (clk),
    .en     (gate_en),
    .test_en(test_en),
    .gclk   (gclk)
  );

  always @(posedge gclk) gated_edges++;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("check failed at %0t: %s", $time, what);
    end
  endtask

  initial begin
    repeat (5000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n_in = 1'b0;
    sync_rst_n = 1'b0;
    sync_d = 4'h0;
    gate_en = 1'b0;
    test_en = 1'b0;
    gated_edges = 0;
    repeat (3) @(posedge clk);
    #1;
    check(rst_n_out === 1'b0, "reset output low during reset");
    check(sync_q === 4'ha, "sync reset value");

    // release takes two clock edges
    rst_n_in = 1'b1;
    sync_rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(rst_n_out === 1'b0, "reset output low one edge after release");
    @(posedge clk);
    #1;
    check(rst_n_out === 1'b1, "reset output high two edges after release");

    // assertion is immediate, between clock edges
    #2;
    rst_n_in = 1'b0;
    #1;
    check(rst_n_out === 1'b0, "reset output follows assertion at once");
    rst_n_in = 1'b1;

    // two-flop delay
    sync_d = 4'h5;
    @(posedge clk);
    #1;
    check(sync_q === 4'h0, "sync holds the old value after one edge");
    @(posedge clk);
    #1;
    check(sync_q === 4'h5, "sync passes after two edges");

    // enable changed while clk is high takes effect from the next edge
    @(posedge clk);
    #1;
    gate_en = 1'b1;
    gated_edges = 0;
    repeat (10) @(posedge clk);
    #1;
    check(gated_edges == 10, $sformatf("gated edges while enabled: %0d", gated_edges));
    gate_en = 1'b0;
    gated_edges = 0;
    repeat (10) @(posedge clk);
    #1;
    check(gated_edges == 0, $sformatf("gated edges after disable: %0d", gated_edges));
    check(gclk === 1'b0 || clk === 1'b1, "gclk low while disabled");
    test_en = 1'b1;
    gated_edges = 0;
    repeat (4) @(posedge clk);
    #1;
    check(gated_edges == 4, $sformatf("gated edges in test mode: %0d", gated_edges));

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
