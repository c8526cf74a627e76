module mdn_regs_dev
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [NUM_SUBCH-1:0] subch_regs_err_valid,
    input mdn_err_rpt_t [NUM_SUBCH-1:0] subch_regs_err_rpt,
    input logic         [ERR_CNT_W-1:0] cfg_dev_thr,

    // committed firmware writes
    input logic                      core_dev_cnt_wr,
    input logic                      core_dev_mark_wr,
    input logic [REG_WORD_IDX_W-1:0] core_dev_wr_index,
    input logic [    REG_DATA_W-1:0] core_dev_wr_data,
    input logic [    REG_DATA_W-1:0] core_dev_wr_mask,

    output logic [DEV_CNT_GROUPS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] dev_core_count_q,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] dev_core_mark_valid_q,
    output logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEV_W-1:0] dev_core_mark_dev_q,
    output logic [NUM_SUBCH-1:0] dev_core_marked
);

  localparam logic [DEV_CNT_W-1:0] DEV_CNT_MAX = '1;

  logic [DEV_CNT_GROUPS-1:0][NUM_DEV-1:0][DEV_CNT_W-1:0] dev_cnt_d;
  logic [DEV_CNT_GROUPS-1:0][NUM_DEV-1:0] dev_cnt_en;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mark_valid_d;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0][DEV_W-1:0] mark_dev_d;
  logic [NUM_SUBCH-1:0][NUM_RANKS-1:0] mark_en;

  always_comb begin
    int unsigned group;
    int unsigned dev;
    logic [DEV_CNT_W-1:0] next_count;

    next_count = '0;
    dev_cnt_d = dev_core_count_q;
    dev_cnt_en = '0;
    mark_valid_d = dev_core_mark_valid_q;
    mark_dev_d = dev_core_mark_dev_q;
    mark_en = '0;
    dev_core_marked = '0;

    // corrected lines count against their device
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      group = s * NUM_RANKS + 32'(subch_regs_err_rpt[s].coord.rank);
      dev   = 32'(subch_regs_err_rpt[s].dev);
      if (subch_regs_err_valid[s] && (subch_regs_err_rpt[s].status == ECC_CORRECTED) &&
          (dev < NUM_DEV)) begin
        next_count = (dev_core_count_q[group][dev] == DEV_CNT_MAX) ?
            DEV_CNT_MAX : dev_core_count_q[group][dev] + 1'b1;
        dev_cnt_d[group][dev] = next_count;
        dev_cnt_en[group][dev] = 1'b1;
        if ((cfg_dev_thr != '0) && (next_count >= cfg_dev_thr) &&
            !dev_core_mark_valid_q[s][subch_regs_err_rpt[s].coord.rank]) begin
          dev_core_marked[s] = 1'b1;
        end
      end
    end

    // firmware writes win over an increment
    if (core_dev_cnt_wr) begin
      for (int unsigned g = 0; g < DEV_CNT_GROUPS; g++) begin
        for (int unsigned w = 0; w < DEV_CNT_WORDS; w++) begin
          for (int unsigned b = 0; b < DEV_CNT_PER_WORD; b++) begin
            if ((core_dev_wr_index == REG_WORD_IDX_W'(g * DEV_CNT_WORDS + w)) &&
                (w * DEV_CNT_PER_WORD + b < NUM_DEV) && core_dev_wr_mask[DEV_CNT_W*b]) begin
              dev_cnt_d[g][w*DEV_CNT_PER_WORD+b]  = core_dev_wr_data[DEV_CNT_W*b+:DEV_CNT_W];
              dev_cnt_en[g][w*DEV_CNT_PER_WORD+b] = 1'b1;
            end
          end
        end
      end
    end

    // firmware mark writes
    if (core_dev_mark_wr) begin
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          if (core_dev_wr_mask[MARK_FIELD_W*(s*NUM_RANKS+r)]) begin
            mark_valid_d[s][r] = core_dev_wr_data[MARK_FIELD_W*(s*NUM_RANKS+r)+MARK_VALID_BIT];
            mark_dev_d[s][r] = core_dev_wr_data[MARK_FIELD_W*(s*NUM_RANKS+r)+:DEV_W];
            mark_en[s][r] = 1'b1;
          end
        end
      end
    end

    // a mark set by the counters wins over a firmware write
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      if (dev_core_marked[s]) begin
        mark_valid_d[s][subch_regs_err_rpt[s].coord.rank] = 1'b1;
        mark_dev_d[s][subch_regs_err_rpt[s].coord.rank] = subch_regs_err_rpt[s].dev;
        mark_en[s][subch_regs_err_rpt[s].coord.rank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_core_count_q <= '0;
      dev_core_mark_valid_q <= '0;
      dev_core_mark_dev_q <= '0;
    end else begin
      for (int unsigned g = 0; g < DEV_CNT_GROUPS; g++) begin
        for (int unsigned d = 0; d < NUM_DEV; d++) begin
          if (dev_cnt_en[g][d]) dev_core_count_q[g][d] <= dev_cnt_d[g][d];
        end
      end
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          if (mark_en[s][r]) begin
            dev_core_mark_valid_q[s][r] <= mark_valid_d[s][r];
            dev_core_mark_dev_q[s][r]   <= mark_dev_d[s][r];
          end
        end
      end
    end
  end

endmodule
