`ifndef SYNTHESIS
module mdn_phy_port_chk
  import mdn_pkg::*;
#(
    parameter int unsigned LAT_MAX = 32
) (
    input logic                            clk,
    input logic                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the two latencies are checked here
    input mdn_timing_cfg_t                 cfg_timing,
    // verilator lint_on UNUSEDSIGNAL
    input mdn_slot_t       [NUM_SLOTS-1:0] dfi_cmd,
    input logic                            slot_rd_q,
    input logic                            slot_wr_q,
    input logic                            rd_fifo_full,
    input logic                            rd_fifo_empty,
    input logic                            rd_pop,
    input logic                            wr_fetch_q2,
    input logic                            wr_second_q,
    input logic                            enc_phy_valid,
    input logic                            dfi_rddata_valid,
    input logic                            dfi_wrdata_en,
    input logic                            dfi_rddata_en,
    input logic                            phy_dec_valid,
    input logic            [LINE_CW_W-1:0] phy_dec_cw,
    input logic                            phy_dec_fatal,
    input logic                            phy_fatal
);

  // outstanding reads
  a_rd_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) slot_rd_q |-> !rd_fifo_full);

  a_rd_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pop |-> !rd_fifo_empty);

  a_rd_data_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    dfi_rddata_valid && !phy_fatal |-> !rd_fifo_empty);

  // write data arrives exactly two cycles after the fetch
  a_wr_enc_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) enc_phy_valid == wr_fetch_q2);

  a_wr_bursts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fetch_q2 |-> !wr_second_q);

  a_wr_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_wrdata_en) |=> dfi_wrdata_en);

  a_rd_en_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dfi_rddata_en) |=> dfi_rddata_en);

  // latencies the delay lines cover
  a_twl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_wr_q |-> cfg_timing.twl >= TIME_W'(4) && cfg_timing.twl <= TIME_W'(LAT_MAX));

  a_trl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_rd_q |-> cfg_timing.trl >= TIME_W'(4) && cfg_timing.trl <= TIME_W'(LAT_MAX));

  // read failure
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) phy_fatal |=> phy_fatal);

  a_fatal_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_dec_valid && phy_dec_fatal |-> phy_fatal && phy_dec_cw == '0);

  // slots
  a_slots_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dfi_cmd[1] == '0 && dfi_cmd[3] == '0);

  a_nop_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dfi_cmd[ROW_SLOT].cmd != CMD_NOP || dfi_cmd[ROW_SLOT] == '0) &&
    (dfi_cmd[COL_SLOT].cmd != CMD_NOP || dfi_cmd[COL_SLOT] == '0));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dfi_cmd, dfi_wrdata_en, dfi_rddata_en, phy_dec_valid, phy_fatal}
  ));

endmodule

bind mdn_phy_port mdn_phy_port_chk #(
    .LAT_MAX(LAT_MAX)
) u_phy_port_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_timing      (cfg_timing),
    .dfi_cmd         (dfi_cmd),
    .slot_rd_q       (slot_rd_q),
    .slot_wr_q       (slot_wr_q),
    .rd_fifo_full    (rd_fifo_full),
    .rd_fifo_empty   (rd_fifo_empty),
    .rd_pop          (rd_pop),
    .wr_fetch_q2     (wr_fetch_q2),
    .wr_second_q     (wr_second_q),
    .enc_phy_valid   (enc_phy_valid),
    .dfi_rddata_valid(dfi_rddata_valid),
    .dfi_wrdata_en   (dfi_wrdata_en),
    .dfi_rddata_en   (dfi_rddata_en),
    .phy_dec_valid   (phy_dec_valid),
    .phy_dec_cw      (phy_dec_cw),
    .phy_dec_fatal   (phy_dec_fatal),
    .phy_fatal       (phy_fatal)
);
`endif
