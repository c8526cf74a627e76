module mdn_ecc_dec_formal
  import mdn_pkg::*;
  import mdn_ecc_pkg::*;
#(
    // 1: stage 1 of one codeword, 2: stage 2 with stage 1 assumed
    parameter int unsigned PART = 2,
    parameter int unsigned CODEWORD = 0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input mdn_mark_t                             err_dec_mark,
    input logic                                  line_valid,
    input mdn_ecc_line_t                         line_clean,
    input logic          [RANK_W-1:0]            line_rank,
    input logic          [ DEV_W-1:0]            error_dev,
    input logic          [NUM_CW-1:0][SYM_W-1:0] error_value
);

  typedef struct packed {
    logic                 valid;
    logic [LINE_BITS-1:0] data;
    mdn_ecc_status_e      status;
    logic [DEV_W-1:0]     dev;
    logic [2:0]           cw;
  } expect_t;

  typedef logic [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] data_symbols_t;

  logic                                                    started_q = 1'b0;
  mdn_ecc_line_t                                           line_faulty;
  mdn_coord_t                                              line_coord;
  data_symbols_t                                           line_symbols;
  logic                                                    dec_valid;
  mdn_rdline_t                                             dec_line;
  expect_t                                                 expect_d;
  expect_t                                                 expect_q1;
  expect_t                                                 expect_q2;
  logic                                                    stage1_valid_q;
  logic          [NUM_CW-1:0]                              stage1_ok;
  logic          [NUM_CW-1:0][       SYM_W-1:0]            stage1_syndrome1_d;
  logic          [NUM_CW-1:0][       SYM_W-1:0]            stage1_syndrome2_d;
  logic          [NUM_CW-1:0][     NUM_DEV-1:0]            stage1_location_d;
  logic          [NUM_CW-1:0][       SYM_W-1:0]            stage1_syndrome1_q;
  logic          [NUM_CW-1:0][       SYM_W-1:0]            stage1_syndrome2_q;
  logic          [NUM_CW-1:0][     NUM_DEV-1:0]            stage1_location_q;
  logic          [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] stage1_symbols_q;

  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb assume (rst_n == started_q);

  // the line is a set of codewords, as the encoder lemma proves for every encoded line
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      assume (ecc_syndrome(line_clean[k], ROOT1_COEF) == '0);
      assume (ecc_syndrome(line_clean[k], ROOT2_COEF) == '0);
    end
  end

  always_comb assume (error_dev < DEV_W'(NUM_DEV));
  always_comb assume (err_dec_mark.dev[0] < DEV_W'(NUM_DEV));
  always_comb assume (err_dec_mark.dev[1] < DEV_W'(NUM_DEV));

  // one device in error, any subset of codewords
  always_comb begin
    line_faulty = line_clean;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DEV; d++) begin
        if (error_dev == DEV_W'(d)) line_faulty[k][d] = line_clean[k][d] ^ error_value[k];
      end
    end
    line_coord = '0;
    line_coord.rank = line_rank;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) line_symbols[k][d] = line_clean[k][d];
    end
  end

  mdn_ecc_dec u_dec (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_ecc_mode (ECC_CORRECT),
      .err_dec_mark (err_dec_mark),
      .phy_dec_valid(line_valid),
      .phy_dec_cw   (line_faulty),
      .phy_dec_tag  ('0),
      .phy_dec_coord(line_coord),
      .phy_dec_fatal(1'b0),
      .dec_valid    (dec_valid),
      .dec_line     (dec_line)
  );

  // reference outcome
  always_comb begin
    expect_d.valid = rst_n && line_valid;
    expect_d.data = ecc_symbols_to_data(line_symbols);
    expect_d.dev = error_dev;
    expect_d.cw = '0;
    for (int k = NUM_CW - 1; k >= 0; k--) begin
      if (error_value[k] != '0) expect_d.cw = 3'(k);
    end
    if (error_value == '0) expect_d.status = ECC_CLEAN;
    else if (err_dec_mark.valid[line_rank] && err_dec_mark.dev[line_rank] != error_dev)
      expect_d.status = ECC_UNCORR;
    else expect_d.status = ECC_CORRECTED;
  end

  always_ff @(posedge clk) begin
    expect_q1 <= expect_d;
    expect_q2 <= expect_q1;
    if (!rst_n) begin
      expect_q1.valid <= 1'b0;
      expect_q2.valid <= 1'b0;
    end
  end

  // stage 1 reference: syndromes of the error alone, its device and value
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      stage1_syndrome1_d[k] = '0;
      stage1_syndrome2_d[k] = '0;
      stage1_location_d[k]  = '0;
      for (int d = 0; d < NUM_DEV; d++) begin
        if (error_dev == DEV_W'(d)) begin
          stage1_syndrome1_d[k] = gf_mul(error_value[k], ROOT1_COEF[d]);
          stage1_syndrome2_d[k] = gf_mul(error_value[k], ROOT2_COEF[d]);
          if (error_value[k] != '0 &&
              !(err_dec_mark.valid[line_rank] && err_dec_mark.dev[line_rank] != error_dev)) begin
            stage1_location_d[k][d] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stage1_valid_q <= rst_n && line_valid;
    stage1_syndrome1_q <= stage1_syndrome1_d;
    stage1_syndrome2_q <= stage1_syndrome2_d;
    stage1_location_q <= stage1_location_d;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) stage1_symbols_q[k][d] <= line_faulty[k][d];
    end
    if (!rst_n) stage1_valid_q <= 1'b0;
  end

  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      stage1_ok[k] = !stage1_valid_q ||
                     (u_dec.dec_result_s1[k].syndrome1 == stage1_syndrome1_q[k] &&
                      u_dec.dec_result_s1[k].syndrome2 == stage1_syndrome2_q[k] &&
                      u_dec.dec_result_s1[k].clean == (stage1_syndrome1_q[k] == '0) &&
                      u_dec.dec_result_s1[k].location == stage1_location_q[k] &&
                      u_dec.dec_symbols_s1[k] == stage1_symbols_q[k]);
    end
  end

  if (PART == 1) begin : g_stage1
    always_comb begin
      if (started_q && rst_n) assert (stage1_ok[CODEWORD]);
    end
  end

  if (PART == 2) begin : g_stage2
    always_comb begin
      if (started_q && rst_n) assume (&stage1_ok);
    end
  end

  always_comb begin
    if (started_q && rst_n && PART == 2) begin
      assert (dec_valid == expect_q2.valid);
      assert (!expect_q2.valid || dec_line.status == expect_q2.status);
      assert (!expect_q2.valid || expect_q2.status == ECC_UNCORR ||
              dec_line.data == expect_q2.data);
      assert (!expect_q2.valid || expect_q2.status != ECC_CORRECTED ||
              (dec_line.dev == expect_q2.dev && dec_line.cw == expect_q2.cw));
    end
  end

endmodule
