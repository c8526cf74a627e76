module tb;
  import mdn_pkg::*;

  localparam int LINES = 50_000;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic                                   clk;
  logic                                   rst_n;
  mdn_mark_t                              err_dec_mark;
  logic                                   src_enc_valid;
  logic        [LINE_BITS-1:0]            src_enc_data;
  logic        [   RANK_W-1:0]            src_enc_rank;
  logic        [    DEV_W-1:0]            src_error_dev;
  logic        [   NUM_CW-1:0][SYM_W-1:0] src_error_value;
  logic                                   dec_valid;
  mdn_rdline_t                            dec_line;
  int                                     cycle;
  int                                     lines_out;
  int                                     corrected;
  int                                     uncorrectable;

  mdn_ecc_loop u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_ecc_mode   (ECC_CORRECT),
      .err_dec_mark   (err_dec_mark),
      .src_enc_valid  (src_enc_valid),
      .src_enc_data   (src_enc_data),
      .src_enc_rank   (src_enc_rank),
      .src_error_dev  (src_error_dev),
      .src_error_value(src_error_value),
      .dec_valid      (dec_valid),
      .dec_line       (dec_line)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && dec_valid) begin
      lines_out <= lines_out + 1;
      if (dec_line.status == ECC_CORRECTED) corrected <= corrected + 1;
      if (dec_line.status == ECC_UNCORR) uncorrectable <= uncorrectable + 1;
    end
  end

  // the bound checker compares every line with what was written
  initial begin
    cycle = 0;
    lines_out = 0;
    corrected = 0;
    uncorrectable = 0;
    rst_n = 1'b0;
    src_enc_valid = 1'b0;
    err_dec_mark = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < LINES; i++) begin
      @(negedge clk);
      src_enc_valid = ($urandom_range(3, 0) != 0);
      for (int w = 0; w < LINE_BITS / 32; w++) src_enc_data[32*w+:32] = $urandom;
      src_enc_rank  = RANK_W'($urandom);
      src_error_dev = DEV_W'($urandom_range(NUM_DEV - 1));
      for (int k = 0; k < NUM_CW; k++) begin
        src_error_value[k] = ($urandom_range(2, 0) == 0) ? '0 : SYM_W'($urandom);
      end
      err_dec_mark.valid = NUM_RANKS'($urandom_range(3, 0) == 0 ? $urandom : 0);
      for (int r = 0; r < NUM_RANKS; r++) begin
        err_dec_mark.dev[r] = ($urandom_range(1, 0) == 0) ? src_error_dev :
            DEV_W'($urandom_range(NUM_DEV - 1));
      end
      if (i == LINES / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    src_enc_valid = 1'b0;
    repeat (5) @(negedge clk);
    $display("%0d lines decoded, %0d corrected, %0d uncorrectable", lines_out, corrected,
             uncorrectable);
    if (corrected < LINES / 4 || uncorrectable == 0) $fatal(1, "error mix too thin");
    $display("TEST PASSED");
    $finish;
  end

endmodule
