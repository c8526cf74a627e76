module mdn_regs_chk
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  preset_n,
    input logic                                                  apb_psel,
    input logic                                                  apb_penable,
    input logic                                                  apb_pwrite,
    input logic             [    REG_ADDR_W-1:0]                 apb_paddr,
    input logic             [    REG_DATA_W-1:0]                 apb_pwdata,
    input logic             [    REG_STRB_W-1:0]                 apb_pstrb,
    input logic                                                  apb_pready,
    input logic             [    REG_DATA_W-1:0]                 apb_prdata,
    input logic                                                  apb_pslverr,
    input logic                                                  apb_core_req_q,
    input logic                                                  apb_live,
    input logic                                                  wr_s3,
    input logic                                                  commit_q,
    input mdn_reg_wr_kind_e                                      wr_kind_s2,
    input logic             [               6:0]                 wr_index_s2,
    input logic             [    REG_DATA_W-1:0]                 wr_data_s2,
    input logic             [    REG_DATA_W-1:0]                 wr_mask_s2,
    input logic             [       CFG_NUM-1:0][REG_DATA_W-1:0] cfg_q,
    input logic             [MRW_LIST_DEPTH-1:0][REG_DATA_W-1:0] mrw_q,
    input logic                                                  init_regs_busy,
    input logic                                                  init_regs_done,
    input logic                                                  regs_init_start,
    input logic             [    REG_DATA_W-1:0]                 int_raw_q,
    input logic                                                  irq_error,
    input logic                                                  irq_fatal,
    input logic                                                  irq_protocol
);

  logic commit_seen_q;

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      commit_seen_q <= 1'b0;
    end else if (apb_core_req_q) begin
      commit_seen_q <= 1'b0;
    end else if (commit_q) begin
      commit_seen_q <= 1'b1;
    end
  end

  // bus protocol as the master must drive it
  assert property (@(posedge clk) disable iff (!preset_n)
    (apb_psel && !apb_penable) |=> (apb_psel && apb_penable));

  assert property (@(posedge clk) disable iff (!preset_n)
    (apb_psel && apb_penable && !apb_pready) |=>
      (apb_psel && apb_penable && $stable(
      apb_pwrite
  ) && $stable(
      apb_paddr
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  )));

  // slave response
  assert property (@(posedge clk) disable iff (!preset_n) apb_pready |-> (apb_psel && apb_penable));

  assert property (@(posedge clk) disable iff (!preset_n) apb_pslverr |-> apb_pready);

  assert property (@(posedge clk) disable iff (!preset_n)
    (!apb_pready || apb_pwrite || apb_pslverr) |-> (apb_prdata == '0));

  assert property (@(posedge clk) disable iff (!preset_n) apb_pready |=> !apb_pready);

  // every transfer completes, and one that lies wholly in a core reset errors
  assert property (@(posedge clk) disable iff (!preset_n)
    (apb_psel && !apb_penable) |-> ##[1:REG_RESP_CYCLE+3] apb_pready);

  assert property (@(posedge clk) disable iff (!preset_n) (apb_pready && !rst_n && $past(
      !rst_n
  ) && $past(
      !rst_n, 2
  ) && $past(
      !rst_n, 3
  )) |-> apb_pslverr);

  // an errored transfer changes nothing
  assert property (@(posedge clk) disable iff (!preset_n)
    (apb_pready && apb_pslverr) |-> (!commit_seen_q && !commit_q));

  assert property (@(posedge clk) disable iff (!rst_n) ($changed(
      cfg_q
  ) || $changed(
      mrw_q
  )) |-> $past(
      commit_q
  ));

  // the commit strobe acts on settled values while the bus reset stayed high
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> ($stable(
      wr_kind_s2
  ) && $stable(
      wr_index_s2
  ) && $stable(
      wr_data_s2
  ) && $stable(
      wr_mask_s2
  )));

  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> ($past(
      apb_live
  ) && $past(
      wr_s3
  )));

  // static fields change only in the configuration state
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_q && ((wr_kind_s2 == WR_MRW) ||
                  ((wr_kind_s2 == WR_CFG) && CFG_STATIC[wr_index_s2[5:0]])))
      |-> (!init_regs_busy && !init_regs_done));

  assert property (@(posedge clk) disable iff (!rst_n)
    regs_init_start |-> (!init_regs_busy && !init_regs_done));

  // interrupt outputs follow the enabled sources one cycle later
  assert property (@(posedge clk) disable iff (!rst_n) irq_error == $past(
      ((int_raw_q & cfg_q[CFG_INT_ENABLE] & INT_ERROR_MASK) != '0)
  ));

  assert property (@(posedge clk) disable iff (!rst_n) irq_fatal == $past(
      ((int_raw_q & cfg_q[CFG_INT_ENABLE] & INT_FATAL_MASK) != '0)
  ));

  assert property (@(posedge clk) disable iff (!rst_n) irq_protocol == $past(
      ((int_raw_q & cfg_q[CFG_INT_ENABLE] & INT_PROTOCOL_MASK) != '0)
  ));

endmodule

bind mdn_regs mdn_regs_chk u_regs_chk (.*);
