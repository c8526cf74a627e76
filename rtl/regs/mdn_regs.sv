module mdn_regs
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic preset_n,

  // APB4
  input  logic                      apb_psel,
  input  logic                      apb_penable,
  input  logic                      apb_pwrite,
  input  logic [11:0]               apb_paddr,
  input  logic [31:0]               apb_pwdata,
  input  logic [3:0]                apb_pstrb,
  input  logic [2:0]                apb_pprot,
  output logic                      apb_pready,
  output logic [31:0]               apb_prdata,
  output logic                      apb_pslverr,

  // decoded fields
  output mdn_cfg_t                  regs_cfg,
  output mdn_mark_t [NUM_SUBCH-1:0] regs_mark,

  // init sequencer
  output logic                      regs_init_start,
  input  logic                      init_regs_busy,
  input  logic                      init_regs_done,
  input  logic [MRW_IDX_W-1:0]      init_regs_mrw_idx,
  output mdn_mrw_entry_t            regs_init_mrw_entry,

  // status and events
  input  mdn_subch_evt_t [NUM_SUBCH-1:0] subch_regs_evt,
  input  mdn_port_evt_t [NUM_PORTS-1:0]  host_regs_evt,
  input  logic [NUM_SUBCH-1:0]      subch_regs_err_valid,
  input  mdn_err_rpt_t [NUM_SUBCH-1:0] subch_regs_err_rpt,
  input  logic [NUM_SUBCH-1:0]      subch_regs_fatal,

  // interrupts
  output logic                      irq_error,
  output logic                      irq_fatal,
  output logic                      irq_protocol
);

endmodule
