module mdn_init_seq
  import mdn_pkg::*;
(
    input logic clk,
    // the bound checker also samples the reset in its disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input mdn_init_cfg_t               cfg_init,
    input logic                        cfg_two_ranks,
    input logic          [TLONG_W-1:0] cfg_tzqcal,
    input logic          [ TIME_W-1:0] cfg_tzqlat,

    // register file
    input  logic                           regs_init_start,
    output logic                           init_regs_busy,
    output logic                           init_regs_done,
    output logic           [MRW_IDX_W-1:0] init_regs_mrw_idx,
    // verilator lint_off UNUSEDSIGNAL
    // the reserved bits of a list entry are stored and ignored
    input  mdn_mrw_entry_t                 regs_init_mrw_entry,
    // verilator lint_on UNUSEDSIGNAL

    // per subchannel: row-class commands and PHY init
    output logic        [NUM_SUBCH-1:0] init_sched_req_valid,
    output mdn_rowreq_t [NUM_SUBCH-1:0] init_sched_req,
    input  logic        [NUM_SUBCH-1:0] sched_init_gnt,
    output logic        [NUM_SUBCH-1:0] init_phy_dram_rst_n,
    output logic        [NUM_SUBCH-1:0] init_phy_init_start,
    input  logic        [NUM_SUBCH-1:0] phy_init_complete,

    // traffic may enter
    output logic init_host_open
);

  localparam logic [MR_PAYLOAD_W-1:0] MPC_ZQCAL_START = 16'h0005;
  localparam logic [MR_PAYLOAD_W-1:0] MPC_ZQCAL_LATCH = 16'h0004;
  localparam int unsigned MRW_POS_W = MRW_IDX_W + 1;
  localparam int unsigned DELAY_W = INIT_DELAY_W;

  typedef enum logic [3:0] {
    INIT_CONFIG     = 4'd0,
    INIT_PHY        = 4'd1,
    INIT_RESET_HOLD = 4'd2,
    INIT_RESET_WAIT = 4'd3,
    INIT_MRW_FETCH  = 4'd4,
    INIT_MRW_ISSUE  = 4'd5,
    INIT_MRW_DELAY  = 4'd6,
    INIT_ZQ_START   = 4'd7,
    INIT_ZQ_WAIT    = 4'd8,
    INIT_ZQ_LATCH   = 4'd9,
    INIT_ZQ_SETTLE  = 4'd10,
    INIT_DONE       = 4'd11
  } init_state_e;

  init_state_e state_q;
  init_state_e state_d;
  logic state_en;

  logic [DELAY_W-1:0] delay_q;
  logic [DELAY_W-1:0] delay_d;
  logic delay_en;
  logic delay_last;

  logic [MRW_POS_W-1:0] mrw_pos_q;
  logic [MRW_POS_W-1:0] mrw_pos_d;
  logic mrw_pos_en;
  logic mrw_list_end;

  logic [RANK_W-1:0] rank_q;
  logic [RANK_W-1:0] rank_d;
  logic rank_en;
  logic rank_last;

  logic [NUM_SUBCH-1:0] phy_complete_q;
  logic [NUM_SUBCH-1:0] phy_complete_d;
  logic phy_complete_en;

  logic [NUM_SUBCH-1:0] req_valid_q;
  logic [NUM_SUBCH-1:0] req_valid_d;
  logic req_valid_en;
  mdn_rowreq_t req_q;
  mdn_rowreq_t req_d;
  logic req_en;
  logic req_granted;

  logic dram_rst_n_q;
  logic dram_rst_n_d;
  logic dram_rst_n_en;

  mdn_rowreq_t mrw_req;
  mdn_rowreq_t zq_req;

  assign delay_last = (delay_q <= DELAY_W'(1'b1));
  assign rank_last = !cfg_two_ranks || (rank_q == RANK_W'(NUM_RANKS - 1));
  assign mrw_list_end = (mrw_pos_q >= cfg_init.mrw_count) ||
                        (mrw_pos_q == MRW_POS_W'(MRW_LIST_DEPTH)) ||
                        (regs_init_mrw_entry.kind == MRW_KIND_END);
  assign req_granted = ((req_valid_q & ~sched_init_gnt) == '0);

  // list entry as a row request
  always_comb begin
    mrw_req = '0;
    mrw_req.cmd = (regs_init_mrw_entry.kind == MRW_KIND_MPC) ? CMD_MPC : CMD_MRW;
    mrw_req.rank = rank_q;
    mrw_req.payload = regs_init_mrw_entry.payload;
  end

  always_comb begin
    zq_req = '0;
    zq_req.cmd = CMD_MPC;
    zq_req.rank = rank_q;
    zq_req.payload = (state_q == INIT_ZQ_WAIT) ? MPC_ZQCAL_LATCH : MPC_ZQCAL_START;
  end

  // sequence
  always_comb begin
    state_d = state_q;
    delay_d = delay_q;
    mrw_pos_d = mrw_pos_q;
    rank_d = rank_q;
    phy_complete_d = phy_complete_q | phy_init_complete;
    req_valid_d = req_valid_q & ~sched_init_gnt;
    req_d = req_q;
    dram_rst_n_d = dram_rst_n_q;

    case (state_q)
      INIT_CONFIG: begin
        phy_complete_d = '0;
        if (regs_init_start) begin
          state_d = INIT_PHY;
        end
      end

      INIT_PHY: begin
        if (phy_complete_d == '1) begin
          state_d = INIT_RESET_HOLD;
          delay_d = cfg_init.reset_hold;
        end
      end

      INIT_RESET_HOLD: begin
        if (delay_last) begin
          state_d = INIT_RESET_WAIT;
          delay_d = cfg_init.reset_wait;
          dram_rst_n_d = 1'b1;
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end

      INIT_RESET_WAIT: begin
        if (delay_last) begin
          state_d = INIT_MRW_FETCH;
          mrw_pos_d = '0;
          rank_d = '0;
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end

      INIT_MRW_FETCH: begin
        if (mrw_list_end) begin
          mrw_pos_d = '0;
          if (!rank_last) begin
            rank_d = rank_q + 1'b1;
          end else if (cfg_init.zq_en) begin
            state_d = INIT_ZQ_START;
            rank_d = '0;
            req_valid_d = '1;
            req_d = zq_req;
            req_d.rank = '0;
          end else begin
            state_d = INIT_DONE;
          end
        end else if (regs_init_mrw_entry.kind == MRW_KIND_WAIT) begin
          state_d = INIT_MRW_DELAY;
          delay_d = DELAY_W'(regs_init_mrw_entry.payload);
        end else begin
          state_d = INIT_MRW_ISSUE;
          req_valid_d = '1;
          req_d = mrw_req;
        end
      end

      INIT_MRW_ISSUE: begin
        if (req_granted) begin
          state_d   = INIT_MRW_FETCH;
          mrw_pos_d = mrw_pos_q + 1'b1;
        end
      end

      INIT_MRW_DELAY: begin
        if (delay_last) begin
          state_d   = INIT_MRW_FETCH;
          mrw_pos_d = mrw_pos_q + 1'b1;
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end

      INIT_ZQ_START: begin
        if (req_granted) begin
          state_d = INIT_ZQ_WAIT;
          delay_d = DELAY_W'(cfg_tzqcal);
        end
      end

      INIT_ZQ_WAIT: begin
        if (delay_last) begin
          state_d = INIT_ZQ_LATCH;
          req_valid_d = '1;
          req_d = zq_req;
        end else begin
          delay_d = delay_q - 1'b1;
        end
      end

      INIT_ZQ_LATCH: begin
        if (req_granted) begin
          state_d = INIT_ZQ_SETTLE;
          delay_d = DELAY_W'(cfg_tzqlat);
        end
      end

      INIT_ZQ_SETTLE: begin
        if (!delay_last) begin
          delay_d = delay_q - 1'b1;
        end else if (!rank_last) begin
          state_d = INIT_ZQ_START;
          rank_d = rank_q + 1'b1;
          req_valid_d = '1;
          req_d = zq_req;
          req_d.rank = rank_q + 1'b1;
        end else begin
          state_d = INIT_DONE;
        end
      end

      INIT_DONE: begin
      end

      default: begin
        state_d = INIT_CONFIG;
      end
    endcase
  end

  assign state_en = (state_d != state_q);
  assign delay_en = (delay_d != delay_q);
  assign mrw_pos_en = (mrw_pos_d != mrw_pos_q);
  assign rank_en = (rank_d != rank_q);
  assign phy_complete_en = (phy_complete_d != phy_complete_q);
  assign req_valid_en = (req_valid_d != req_valid_q);
  assign req_en = (req_d != req_q);
  assign dram_rst_n_en = (dram_rst_n_d != dram_rst_n_q);

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= INIT_CONFIG;
      delay_q <= '0;
      mrw_pos_q <= '0;
      rank_q <= '0;
      phy_complete_q <= '0;
      req_valid_q <= '0;
      req_q <= '0;
      dram_rst_n_q <= 1'b0;
    end else begin
      if (state_en) state_q <= state_d;
      if (delay_en) delay_q <= delay_d;
      if (mrw_pos_en) mrw_pos_q <= mrw_pos_d;
      if (rank_en) rank_q <= rank_d;
      if (phy_complete_en) phy_complete_q <= phy_complete_d;
      if (req_valid_en) req_valid_q <= req_valid_d;
      if (req_en) req_q <= req_d;
      if (dram_rst_n_en) dram_rst_n_q <= dram_rst_n_d;
    end
  end

  // outputs
  assign init_regs_busy = (state_q != INIT_CONFIG) && (state_q != INIT_DONE);
  assign init_regs_done = (state_q == INIT_DONE);
  assign init_regs_mrw_idx = mrw_pos_q[MRW_IDX_W-1:0];
  assign init_sched_req_valid = req_valid_q;
  always_comb begin
    for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
      init_sched_req[s] = req_q;
    end
  end
  assign init_phy_dram_rst_n = {NUM_SUBCH{dram_rst_n_q}};
  assign init_phy_init_start = (state_q == INIT_PHY) ? ~phy_complete_q : '0;
  assign init_host_open = (state_q == INIT_DONE);

endmodule
