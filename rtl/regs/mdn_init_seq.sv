module mdn_init_seq
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  mdn_init_cfg_t             cfg_init,
  input  logic                      cfg_two_ranks,
  input  logic [TLONG_W-1:0]        cfg_tzqcal,

  // register file
  input  logic                      regs_init_start,
  output logic                      init_regs_busy,
  output logic                      init_regs_done,
  output logic [MRW_IDX_W-1:0]      init_regs_mrw_idx,
  input  mdn_mrw_entry_t            regs_init_mrw_entry,

  // per subchannel: row-class commands and PHY init
  output logic [NUM_SUBCH-1:0]      init_sched_req_valid,
  output mdn_rowreq_t [NUM_SUBCH-1:0] init_sched_req,
  input  logic [NUM_SUBCH-1:0]      sched_init_gnt,
  output logic [NUM_SUBCH-1:0]      init_phy_dram_rst_n,
  output logic [NUM_SUBCH-1:0]      init_phy_init_start,
  input  logic [NUM_SUBCH-1:0]      phy_init_complete,

  // traffic may enter
  output logic                      init_host_open
);

endmodule
