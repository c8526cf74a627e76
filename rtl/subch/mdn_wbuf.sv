module mdn_wbuf
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // line requests from the crossbar
  input  logic                      host_wbuf_req_valid,
  input  mdn_line_req_t             host_wbuf_req,
  output logic                      wbuf_host_rd_ready,
  output logic                      wbuf_host_wr_ready,

  // write lines past the ordering point, for B responses
  output logic                      wbuf_host_wdone_valid,
  output logic                      wbuf_host_wdone_port,
  output logic [BTAG_W-1:0]         wbuf_host_wdone_btag,

  // forwarded read lines to the return buffer
  output logic                      wbuf_host_fwd_valid,
  input  logic                      host_wbuf_fwd_ready,
  output logic [RB_SLOT_W-1:0]      wbuf_host_fwd_slot,
  output logic                      wbuf_host_fwd_poison,
  output logic [LINE_BITS-1:0]      wbuf_host_fwd_data,

  // command queue insertion
  output logic                      wbuf_cmdq_rd_ins_valid,
  output logic [RQ_IDX_W-1:0]       wbuf_cmdq_rd_ins_idx,
  output mdn_cq_ins_t               wbuf_cmdq_rd_ins,
  output logic                      wbuf_cmdq_wr_ins_valid,
  output logic [WQ_IDX_W-1:0]       wbuf_cmdq_wr_ins_idx,
  output mdn_cq_ins_t               wbuf_cmdq_wr_ins,
  input  logic [RQ_DEPTH-1:0]       cmdq_wbuf_rq_free,
  output logic [WQ_DEPTH-1:0]       wbuf_cmdq_wr_ready,

  // registered grant of a WR or WRA
  input  logic                      sched_wbuf_wr_pick_valid,
  input  logic [WQ_IDX_W-1:0]       sched_wbuf_wr_pick_idx,

  // write data fetch, timed by the PHY port
  input  logic                      phy_wbuf_fetch_valid,
  input  logic [WQ_IDX_W-1:0]       phy_wbuf_fetch_idx,
  output logic                      wbuf_enc_valid,
  output logic [LINE_BITS-1:0]      wbuf_enc_data,
  output logic                      wbuf_enc_poison,

  // decoded lines: fills, and corrected host reads for write-back
  input  logic                      dec_wbuf_valid,
  input  mdn_rdline_t               dec_wbuf_line,

  // status
  output logic                      wbuf_pwr_busy,
  output logic                      wbuf_evt_fwd,
  output logic                      wbuf_evt_merge
);

endmodule
