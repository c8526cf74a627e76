package mdn_ecc_pkg;
  import mdn_pkg::*;

  // the encoder and the decoder each use a part of this package
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NIBBLE_W = SYM_W / 2;
  localparam int unsigned NUM_BEATS = 2 * NUM_CW;
  localparam int unsigned CW_IDX_W = $clog2(NUM_CW);
  localparam int FIELD_ORDER = 255;

  // x^8 + x^4 + x^3 + x^2 + 1
  localparam logic [SYM_W-1:0] FIELD_POLY = 8'h1d;

  typedef logic [SYM_W-1:0] mdn_sym_t;
  typedef logic [NUM_DEV-1:0][SYM_W-1:0] mdn_ecc_cw_t;
  typedef logic [NUM_CW-1:0][NUM_DEV-1:0][SYM_W-1:0] mdn_ecc_line_t;
  typedef logic [NUM_BEATS-1:0][NUM_DATA_DEV-1:0][NIBBLE_W-1:0] mdn_ecc_beats_t;

  function automatic mdn_sym_t gf_mul(mdn_sym_t a, mdn_sym_t b);
    mdn_sym_t product;
    mdn_sym_t shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) product = product ^ shifted;
      shifted = {shifted[SYM_W-2:0], 1'b0} ^ (shifted[SYM_W-1] ? FIELD_POLY : '0);
    end
    return product;
  endfunction

  // device d is the coefficient of x^(9-d)
  function automatic int dev_degree(int dev);
    return NUM_DEV - 1 - dev;
  endfunction

  function automatic mdn_sym_t gf_alpha_pow(int n);
    mdn_sym_t value;
    int exponent;
    exponent = n % FIELD_ORDER;
    if (exponent < 0) exponent = exponent + FIELD_ORDER;
    value = 8'h01;
    for (int i = 0; i < exponent; i++) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  function automatic mdn_sym_t gf_inverse(mdn_sym_t value);
    mdn_sym_t inverse;
    inverse = '0;
    for (int i = 1; i <= FIELD_ORDER; i++) begin
      if (gf_mul(value, i[SYM_W-1:0]) == 8'h01) inverse = i[SYM_W-1:0];
    end
    return inverse;
  endfunction

  typedef mdn_sym_t [NUM_DEV-1:0] mdn_dev_table_t;

  // alpha^(power * degree of d)
  function automatic mdn_dev_table_t root_table(int power);
    mdn_dev_table_t table_value;
    for (int d = 0; d < NUM_DEV; d++) table_value[d] = gf_alpha_pow(power * dev_degree(d));
    return table_value;
  endfunction

  // check symbol coefficients, from c(alpha) = c(alpha^2) = 0
  function automatic mdn_dev_table_t check_hi_table();
    mdn_dev_table_t table_value;
    mdn_sym_t root_sum_inverse;
    root_sum_inverse = gf_inverse(gf_alpha_pow(1) ^ gf_alpha_pow(2));
    for (int d = 0; d < NUM_DEV; d++) begin
      table_value[d] =
          gf_mul(gf_alpha_pow(dev_degree(d)) ^ gf_alpha_pow(2 * dev_degree(d)), root_sum_inverse);
    end
    return table_value;
  endfunction

  function automatic mdn_dev_table_t check_lo_table();
    mdn_dev_table_t table_value;
    mdn_dev_table_t hi_value;
    hi_value = check_hi_table();
    for (int d = 0; d < NUM_DEV; d++) begin
      table_value[d] = gf_alpha_pow(dev_degree(d)) ^ gf_mul(hi_value[d], 8'h02);
    end
    return table_value;
  endfunction

  localparam mdn_dev_table_t ROOT1_COEF = root_table(1);
  localparam mdn_dev_table_t ROOT2_COEF = root_table(2);
  localparam mdn_dev_table_t MAGNITUDE_COEF = root_table(-1);
  localparam mdn_dev_table_t CHECK_HI_COEF = check_hi_table();
  localparam mdn_dev_table_t CHECK_LO_COEF = check_lo_table();

  function automatic mdn_ecc_cw_t ecc_encode(logic [NUM_DATA_DEV-1:0][SYM_W-1:0] message);
    mdn_ecc_cw_t codeword;
    codeword = '0;
    for (int d = 0; d < NUM_DATA_DEV; d++) begin
      codeword[d] = message[d];
      codeword[NUM_DATA_DEV] = codeword[NUM_DATA_DEV] ^ gf_mul(message[d], CHECK_HI_COEF[d]);
      codeword[NUM_DATA_DEV+1] = codeword[NUM_DATA_DEV+1] ^ gf_mul(message[d], CHECK_LO_COEF[d]);
    end
    return codeword;
  endfunction

  // syndrome for one root, coef from ROOT1_COEF or ROOT2_COEF
  function automatic mdn_sym_t ecc_syndrome(mdn_ecc_cw_t codeword, mdn_dev_table_t coef);
    mdn_sym_t syndrome;
    syndrome = '0;
    for (int d = 0; d < NUM_DEV; d++) begin
      syndrome = syndrome ^ gf_mul(codeword[d], coef[d]);
    end
    return syndrome;
  endfunction

  // line bits to data symbols and back
  function automatic logic [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] ecc_data_to_symbols(
      logic [LINE_BITS-1:0] data);
    logic [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] symbols;
    mdn_ecc_beats_t beats;
    beats = data;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) begin
        symbols[k][d] = {beats[2*k+1][d], beats[2*k][d]};
      end
    end
    return symbols;
  endfunction

  function automatic logic [LINE_BITS-1:0] ecc_symbols_to_data(
      logic [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] symbols);
    mdn_ecc_beats_t beats;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) begin
        beats[2*k+1][d] = symbols[k][d][SYM_W-1:NIBBLE_W];
        beats[2*k][d]   = symbols[k][d][NIBBLE_W-1:0];
      end
    end
    return beats;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
