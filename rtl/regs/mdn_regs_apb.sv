module mdn_regs_apb
  import mdn_reg_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // the core reset is sampled only by its synchronizer
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic preset_n,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_pwrite,
    input  logic [REG_ADDR_W-1:0] apb_paddr,
    input  logic [REG_DATA_W-1:0] apb_pwdata,
    input  logic [REG_STRB_W-1:0] apb_pstrb,
    output logic                  apb_pready,
    output logic [REG_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // access to the register core
    output logic                             apb_core_req_q,
    output mdn_reg_access_t                  apb_core_access_q,
    input  logic            [REG_DATA_W-1:0] core_apb_rdata_s2,
    input  logic                             core_apb_err_s2
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_RESP = 2'd2
  } apb_state_e;

  apb_state_e state_q;
  apb_state_e state_d;
  logic state_en;

  logic [REG_WAIT_W-1:0] wait_q;
  logic [REG_WAIT_W-1:0] wait_d;
  logic wait_en;

  logic core_live;
  logic core_window;

  logic launch;
  logic stage_en;
  logic [REG_DATA_W-1:0] stage_rdata_q;
  logic stage_err_q;

  logic resp_en;
  logic resp_set;
  logic resp_err;
  logic pready_q;
  logic pslverr_q;
  logic [REG_DATA_W-1:0] prdata_q;
  logic [REG_DATA_W-1:0] prdata_d;

  // core reset seen from the bus side
  mdn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_core_live_sync (
      .clk  (clk),
      .rst_n(preset_n),
      .d    (rst_n),
      .q    (core_live)
  );

  assign launch = (state_q == APB_IDLE) && apb_psel;

  // the core may touch the request from the first wait cycle on, and a core reset then shows
  // on the synchronizer two cycles later, so only those cycles decide the response
  assign core_window = (wait_q >= REG_WAIT_W'(REG_CORE_CYCLE));

  // transfer state
  always_comb begin
    state_d  = state_q;
    wait_d   = wait_q;
    resp_set = 1'b0;
    resp_err = 1'b0;

    case (state_q)
      APB_IDLE: begin
        if (launch) begin
          state_d = APB_WAIT;
          wait_d  = '0;
        end
      end

      APB_WAIT: begin
        wait_d = wait_q + 1'b1;
        if (core_window && !core_live) begin
          state_d  = APB_RESP;
          resp_set = 1'b1;
          resp_err = 1'b1;
        end else if (wait_q == REG_WAIT_W'(REG_RESP_CYCLE)) begin
          state_d  = APB_RESP;
          resp_set = 1'b1;
          resp_err = stage_err_q;
        end
      end

      APB_RESP: begin
        state_d = APB_IDLE;
      end

      default: begin
        state_d = APB_IDLE;
      end
    endcase
  end

  assign state_en = (state_d != state_q);
  assign wait_en  = (wait_d != wait_q);
  assign stage_en = (state_q == APB_WAIT) && (wait_q == REG_WAIT_W'(REG_STAGE_CYCLE));
  assign resp_en  = resp_set || pready_q;
  assign prdata_d = (resp_set && !resp_err && !apb_core_access_q.write) ? stage_rdata_q : '0;

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      state_q <= APB_IDLE;
      wait_q <= '0;
      apb_core_req_q <= 1'b0;
      stage_err_q <= 1'b1;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      if (state_en) state_q <= state_d;
      if (wait_en) wait_q <= wait_d;
      apb_core_req_q <= launch;
      if (stage_en) stage_err_q <= core_apb_err_s2;
      if (resp_en) begin
        pready_q  <= resp_set;
        pslverr_q <= resp_set & resp_err;
        prdata_q  <= prdata_d;
      end
    end
  end

  // request and read data, written before they are used
  always_ff @(posedge clk) begin
    if (launch) begin
      apb_core_access_q.write <= apb_pwrite;
      apb_core_access_q.addr  <= apb_paddr;
      apb_core_access_q.wdata <= apb_pwdata;
      apb_core_access_q.strb  <= apb_pstrb;
    end
    if (stage_en) stage_rdata_q <= core_apb_rdata_s2;
  end

  assign apb_pready  = pready_q;
  assign apb_prdata  = prdata_q;
  assign apb_pslverr = pslverr_q;

endmodule
