module tb;
  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned reads_checked = 0;

  always #1 clk = ~clk;

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  mdn_ram_tb_case #(.DEPTH(16),  .WIDTH(64))  u_flops ();
  mdn_ram_tb_case #(.DEPTH(32),  .WIDTH(512)) u_regfile_32 ();
  mdn_ram_tb_case #(.DEPTH(64),  .WIDTH(512)) u_regfile_64 ();
  mdn_ram_tb_case #(.DEPTH(100), .WIDTH(72))  u_regfile_128 ();

  initial begin
    wait (u_flops.done && u_regfile_32.done && u_regfile_64.done && u_regfile_128.done);
    errors = u_flops.errors + u_regfile_32.errors + u_regfile_64.errors + u_regfile_128.errors;
    if (errors != 0) $fatal(1, "TEST FAILED with %0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule

module mdn_ram_tb_case #(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned WIDTH = 64
);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BE_W = (WIDTH + 7) / 8;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic [BE_W-1:0]   wr_be;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rd_data;
  logic [WIDTH-1:0]  model[DEPTH];
  logic [DEPTH-1:0]  written;
  logic [WIDTH-1:0]  expect_data;
  logic              expect_valid;
  int unsigned       errors = 0;
  bit                done = 0;

  mdn_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk    (tb.clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .wr_be  (wr_be),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    wr_en = 1'b0;
    rd_en = 1'b0;
    written = '0;
    expect_valid = 1'b0;

    // fill every word once with all bytes enabled
    for (int unsigned address = 0; address < DEPTH; address++) begin
      @(negedge tb.clk);
      wr_en = 1'b1;
      wr_addr = ADDR_W'(address);
      wr_data = random_word();
      wr_be = '1;
      model[address] = wr_data;
    end

    // random masked writes and reads, read-during-write returns old data
    for (int unsigned step = 0; step < 20000; step++) begin
      @(negedge tb.clk);
      if (expect_valid) begin
        if (rd_data !== expect_data) begin
          errors++;
          if (errors < 5) $display("mismatch depth %0d width %0d: got %h expected %h", DEPTH, WIDTH, rd_data, expect_data);
        end
      end
      rd_en = ($urandom_range(0, 3) != 0);
      rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      expect_valid = rd_en;
      expect_data = model[rd_addr];
      wr_en = ($urandom_range(0, 1) != 0);
      wr_addr = ($urandom_range(0, 3) == 0) ? rd_addr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_word();
      for (int unsigned byte_index = 0; byte_index < BE_W; byte_index++) begin
        wr_be[byte_index] = ($urandom_range(0, 1) != 0);
      end
      if (wr_en) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wr_be[bit_index/8]) model[wr_addr][bit_index] = wr_data[bit_index];
        end
      end
    end
    @(negedge tb.clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done = 1;
  end
endmodule
