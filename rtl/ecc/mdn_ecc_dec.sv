module mdn_ecc_dec
  import mdn_pkg::*;
  import mdn_ecc_pkg::*;
(
    input logic clk,
    // the bound checker samples rst_n in its disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input mdn_ecc_mode_e cfg_ecc_mode,
    input mdn_mark_t     err_dec_mark,

    input logic                       phy_dec_valid,
    input logic       [LINE_CW_W-1:0] phy_dec_cw,
    input mdn_rtag_t                  phy_dec_tag,
    input mdn_coord_t                 phy_dec_coord,
    input logic                       phy_dec_fatal,

    output logic        dec_valid,
    output mdn_rdline_t dec_line
);

  typedef logic [NUM_CW-1:0][NUM_DATA_DEV-1:0][SYM_W-1:0] dec_symbols_t;

  typedef struct packed {
    mdn_sym_t           syndrome2;
    mdn_sym_t           syndrome1;
    logic               clean;
    logic [NUM_DEV-1:0] location;
  } dec_cw_result_t;

  typedef struct packed {
    mdn_rtag_t     tag;
    mdn_coord_t    coord;
    logic          fatal;
    mdn_ecc_mode_e mode;
  } dec_line_info_t;

  mdn_ecc_line_t                  dec_line_iso;
  mdn_ecc_mode_e                  dec_mode_iso;
  dec_line_info_t                 dec_info_d;
  logic                           dec_erasure;
  logic            [   DEV_W-1:0] dec_erasure_dev;
  logic            [ NUM_DEV-1:0] dec_allowed;
  dec_cw_result_t  [  NUM_CW-1:0] dec_result_d;
  dec_symbols_t                   dec_symbols_d;

  logic                           dec_valid_s1;
  dec_line_info_t                 dec_info_s1;
  dec_cw_result_t  [  NUM_CW-1:0] dec_result_s1;
  dec_symbols_t                   dec_symbols_s1;

  logic            [  NUM_CW-1:0] dec_nonclean;
  logic            [  NUM_CW-1:0] dec_located;
  logic            [ NUM_DEV-1:0] dec_line_location;
  logic                           dec_any_error;
  logic                           dec_all_located;
  logic                           dec_one_device;
  logic                           dec_correctable;
  logic            [CW_IDX_W-1:0] dec_first_cw;
  logic            [   DEV_W-1:0] dec_line_dev;
  logic            [   DEV_W-1:0] dec_first_dev;
  mdn_ecc_status_e                dec_status;
  mdn_sym_t        [  NUM_CW-1:0] dec_magnitude;
  dec_symbols_t                   dec_corrected;
  mdn_rdline_t                    dec_line_d;

  logic                           dec_valid_s2;
  mdn_rdline_t                    dec_line_s2;

  // operand isolation
  assign dec_line_iso = phy_dec_valid ? phy_dec_cw : '0;
  assign dec_mode_iso = phy_dec_valid ? cfg_ecc_mode : ECC_OFF;

  // failed-device mark, sampled once per line
  assign dec_erasure = phy_dec_valid & err_dec_mark.valid[phy_dec_coord.rank];
  assign dec_erasure_dev = err_dec_mark.dev[phy_dec_coord.rank];

  always_comb begin
    for (int p = 0; p < NUM_DEV; p++) begin
      dec_allowed[p] = !dec_erasure || (dec_erasure_dev == DEV_W'(p));
    end
  end

  assign dec_info_d.tag   = phy_dec_valid ? phy_dec_tag : '0;
  assign dec_info_d.coord = phy_dec_valid ? phy_dec_coord : '0;
  assign dec_info_d.fatal = phy_dec_valid & phy_dec_fatal;
  assign dec_info_d.mode  = dec_mode_iso;

  // stage 1: syndromes and location per codeword
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      mdn_sym_t syndrome1;
      mdn_sym_t syndrome2;
      logic [NUM_DEV-1:0] match;

      syndrome1 = ecc_syndrome(dec_line_iso[k], ROOT1_COEF);
      syndrome2 = ecc_syndrome(dec_line_iso[k], ROOT2_COEF);

      // a single error at p gives syndrome2 = syndrome1 * alpha^(9-p)
      for (int p = 0; p < NUM_DEV; p++) begin
        match[p] = (syndrome2 == gf_mul(syndrome1, ROOT1_COEF[p]));
      end

      dec_result_d[k].syndrome1 = syndrome1;
      dec_result_d[k].syndrome2 = syndrome2;
      dec_result_d[k].clean = (syndrome1 == '0) && (syndrome2 == '0);
      dec_result_d[k].location = match & dec_allowed & {NUM_DEV{!dec_result_d[k].clean}};

      for (int d = 0; d < NUM_DATA_DEV; d++) dec_symbols_d[k][d] = dec_line_iso[k][d];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_valid_s1 <= 1'b0;
    else dec_valid_s1 <= phy_dec_valid;
  end

  always_ff @(posedge clk) begin
    if (phy_dec_valid) begin
      dec_info_s1 <= dec_info_d;
      dec_result_s1 <= dec_result_d;
      dec_symbols_s1 <= dec_symbols_d;
    end
  end

  // stage 2: line decision
  always_comb begin
    dec_line_location = '0;
    for (int k = 0; k < NUM_CW; k++) begin
      dec_nonclean[k] = !dec_result_s1[k].clean;
      dec_located[k] = |dec_result_s1[k].location;
      dec_line_location = dec_line_location | dec_result_s1[k].location;
    end
  end

  assign dec_any_error = |dec_nonclean;
  assign dec_all_located = ((dec_nonclean & ~dec_located) == '0);
  assign dec_one_device = (dec_line_location != '0) &&
                          ((dec_line_location & (dec_line_location - 1'b1)) == '0);
  assign dec_correctable = dec_all_located & dec_one_device;

  always_comb begin
    dec_first_cw = '0;
    for (int k = NUM_CW - 1; k >= 0; k--) begin
      if (dec_nonclean[k]) dec_first_cw = CW_IDX_W'(k);
    end
  end

  always_comb begin
    dec_line_dev  = '0;
    dec_first_dev = '0;
    for (int p = 0; p < NUM_DEV; p++) begin
      if (dec_line_location[p]) dec_line_dev = DEV_W'(p);
      if (dec_result_s1[dec_first_cw].location[p]) dec_first_dev = DEV_W'(p);
    end
  end

  always_comb begin
    if (dec_info_s1.fatal) dec_status = ECC_FATAL;
    else if (dec_info_s1.mode == ECC_OFF || !dec_any_error) dec_status = ECC_CLEAN;
    else if (dec_info_s1.mode == ECC_CORRECT && dec_correctable) dec_status = ECC_CORRECTED;
    else dec_status = ECC_UNCORR;
  end

  // error value at the located device, in parallel with the line decision
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      dec_magnitude[k] = '0;
      for (int p = 0; p < NUM_DATA_DEV; p++) begin
        if (dec_result_s1[k].location[p]) begin
          dec_magnitude[k] = gf_mul(dec_result_s1[k].syndrome1, MAGNITUDE_COEF[p]);
        end
      end
    end
  end

  // correction of the agreed device
  always_comb begin
    for (int k = 0; k < NUM_CW; k++) begin
      for (int d = 0; d < NUM_DATA_DEV; d++) begin
        dec_corrected[k][d] = dec_symbols_s1[k][d];
        if (dec_status == ECC_CORRECTED && dec_line_location[d]) begin
          dec_corrected[k][d] = dec_symbols_s1[k][d] ^ dec_magnitude[k];
        end
      end
    end
  end

  // report of the first non-clean codeword
  always_comb begin
    dec_line_d.tag = dec_info_s1.tag;
    dec_line_d.coord = dec_info_s1.coord;
    dec_line_d.status = dec_status;
    dec_line_d.dev = '0;
    dec_line_d.cw = '0;
    dec_line_d.synd = '0;
    dec_line_d.data = '0;
    if (dec_status != ECC_FATAL) dec_line_d.data = ecc_symbols_to_data(dec_corrected);
    if (dec_status == ECC_CORRECTED || dec_status == ECC_UNCORR) begin
      dec_line_d.dev = (dec_status == ECC_CORRECTED) ? dec_line_dev : dec_first_dev;
      dec_line_d.cw = dec_first_cw;
      dec_line_d.synd = {
        dec_result_s1[dec_first_cw].syndrome1, dec_result_s1[dec_first_cw].syndrome2
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_valid_s2 <= 1'b0;
    else dec_valid_s2 <= dec_valid_s1;
  end

  always_ff @(posedge clk) begin
    if (dec_valid_s1) dec_line_s2 <= dec_line_d;
  end

  assign dec_valid = dec_valid_s2;
  assign dec_line  = dec_line_s2;

endmodule
