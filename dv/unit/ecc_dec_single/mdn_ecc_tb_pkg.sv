package mdn_ecc_tb_pkg;
  import mdn_pkg::*;

  localparam int NUM_VECTORS = 10000;
  localparam string VECTOR_FILE = "dv/tests/cases/rs_vectors.hex";

  typedef logic [NUM_DEV-1:0][SYM_W-1:0] tb_cw_t;
  typedef tb_cw_t [NUM_CW-1:0] tb_line_t;

  typedef struct {
    logic [LINE_BITS-1:0] data;
    mdn_ecc_status_e      status;
    logic [DEV_W-1:0]     dev;
    logic [2:0]           cw;
    logic [2*SYM_W-1:0]   synd;
  } tb_result_t;

  // field tables built from x^8+x^4+x^3+x^2+1
  int unsigned exp_table[512];
  int unsigned log_table[256];

  function automatic void build_field();
    int unsigned value;
    value = 1;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = value;
      exp_table[i+255] = value;
      log_table[value] = i;
      value = value << 1;
      if (value & 'h100) value = value ^ 'h11d;
    end
  endfunction

  function automatic logic [7:0] mul(logic [7:0] a, logic [7:0] b);
    if (a == 0 || b == 0) return 8'h00;
    return 8'(exp_table[log_table[a]+log_table[b]]);
  endfunction

  function automatic logic [7:0] alpha_pow(int n);
    return 8'(exp_table[((n%255)+255)%255]);
  endfunction

  // syndrome j is r(alpha^j), device d is the coefficient of x^(9-d)
  function automatic logic [7:0] syndrome(tb_cw_t codeword, int j);
    logic [7:0] sum;
    sum = 0;
    for (int d = 0; d < NUM_DEV; d++) sum = sum ^ mul(codeword[d], alpha_pow(j * (9 - d)));
    return sum;
  endfunction

  // line data from the data symbols of each codeword
  function automatic logic [LINE_BITS-1:0] line_data(tb_line_t line);
    logic [LINE_BITS-1:0] data;
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) begin
        data[64*k+4*d+:4] = line[k][d][3:0];
        data[64*k+32+4*d+:4] = line[k][d][7:4];
      end
    end
    return data;
  endfunction

  // reference decision, written from the codec rules
  function automatic tb_result_t ref_decode(tb_line_t line, mdn_ecc_mode_e mode, logic fatal,
                                            logic erasure, int erasure_dev);
    tb_result_t result;
    int location[NUM_CW];
    logic clean[NUM_CW];
    int first;
    int line_dev;
    logic correctable;
    logic [7:0] s1;
    logic [7:0] s2;
    tb_line_t fixed;

    result.data = line_data(line);
    result.status = ECC_CLEAN;
    result.dev = 0;
    result.cw = 0;
    result.synd = 0;
    if (fatal) begin
      result.status = ECC_FATAL;
      result.data   = 0;
      return result;
    end
    if (mode == ECC_OFF) return result;

    first = -1;
    line_dev = -1;
    correctable = 1;
    for (int k = 0; k < NUM_CW; k++) begin
      s1 = syndrome(line[k], 1);
      s2 = syndrome(line[k], 2);
      clean[k] = (s1 == 0 && s2 == 0);
      location[k] = -1;
      for (int p = 0; p < NUM_DEV; p++) begin
        if (!clean[k] && s1 != 0 && s2 == mul(s1, alpha_pow(9 - p))) location[k] = p;
      end
      if (erasure && location[k] != erasure_dev) location[k] = -1;
      if (!clean[k]) begin
        if (first < 0) begin
          first = k;
          result.cw = 3'(k);
          result.synd = {s1, s2};
          result.dev = (location[k] < 0) ? 0 : DEV_W'(location[k]);
        end
        if (location[k] < 0) correctable = 0;
        else if (line_dev < 0) line_dev = location[k];
        else if (line_dev != location[k]) correctable = 0;
      end
    end
    if (first < 0) return result;
    if (mode != ECC_CORRECT || !correctable) begin
      result.status = ECC_UNCORR;
      return result;
    end

    // error value at device p is s1 / alpha^(9-p)
    fixed = line;
    for (int k = 0; k < NUM_CW; k++) begin
      if (!clean[k]) begin
        s1 = syndrome(line[k], 1);
        fixed[k][line_dev] = line[k][line_dev] ^ mul(s1, alpha_pow(255 - (9 - line_dev)));
      end
    end
    result.status = ECC_CORRECTED;
    result.dev = DEV_W'(line_dev);
    result.data = line_data(fixed);
    return result;
  endfunction

endpackage
