module mdn_timing
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  input  mdn_timing_cfg_t           cfg_timing,

  // registered grant of the scheduler, NOP when none
  input  mdn_slot_t                 sched_tim_row,
  input  mdn_slot_t                 sched_tim_col,

  // registered ready bits
  output logic [NUM_BANKS-1:0]      tim_sched_act_ok,
  output logic [NUM_BANKS-1:0]      tim_sched_pre_ok,
  output logic [NUM_BANKS-1:0]      tim_sched_rd_ok,
  output logic [NUM_BANKS-1:0]      tim_sched_wr_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_preab_ok,
  output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_refab_ok,
  output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_rfmab_ok,
  output logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_mrw_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_mpc_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_pde_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_pdx_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_sre_ok,
  output logic [NUM_RANKS-1:0]      tim_sched_srx_ok
);

endmodule
