module mdn_regs_tb_harness
  import mdn_pkg::*;
  import mdn_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic preset_n,
    mdn_apb_if apb
);

  mdn_cfg_t regs_cfg;
  mdn_mark_t [NUM_SUBCH-1:0] regs_mark;
  logic regs_init_start;
  logic init_regs_busy;
  logic init_regs_done;
  logic [MRW_IDX_W-1:0] init_regs_mrw_idx;
  mdn_mrw_entry_t regs_init_mrw_entry;
  mdn_subch_evt_t [NUM_SUBCH-1:0] subch_regs_evt;
  mdn_port_evt_t [NUM_PORTS-1:0] host_regs_evt;
  logic [NUM_SUBCH-1:0] subch_regs_err_valid;
  mdn_err_rpt_t [NUM_SUBCH-1:0] subch_regs_err_rpt;
  logic [NUM_SUBCH-1:0] subch_regs_fatal;
  mdn_pwr_status_t pwr_regs_status;
  logic irq_error;
  logic irq_fatal;
  logic irq_protocol;

  logic [NUM_SUBCH-1:0] init_sched_req_valid;
  mdn_rowreq_t [NUM_SUBCH-1:0] init_sched_req;
  logic [NUM_SUBCH-1:0] sched_init_gnt;
  logic [NUM_SUBCH-1:0] init_phy_dram_rst_n;
  logic [NUM_SUBCH-1:0] init_phy_init_start;
  logic [NUM_SUBCH-1:0] phy_init_complete;
  logic init_host_open;

  int unsigned gnt_prob = 1;
  mdn_rowreq_t issued[NUM_SUBCH][$];

  mdn_regs dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .preset_n            (preset_n),
      .apb_psel            (apb.psel),
      .apb_penable         (apb.penable),
      .apb_pwrite          (apb.pwrite),
      .apb_paddr           (apb.paddr),
      .apb_pwdata          (apb.pwdata),
      .apb_pstrb           (apb.pstrb),
      .apb_pprot           (apb.pprot),
      .apb_pready          (apb.pready),
      .apb_prdata          (apb.prdata),
      .apb_pslverr         (apb.pslverr),
      .regs_cfg            (regs_cfg),
      .regs_mark           (regs_mark),
      .regs_init_start     (regs_init_start),
      .init_regs_busy      (init_regs_busy),
      .init_regs_done      (init_regs_done),
      .init_regs_mrw_idx   (init_regs_mrw_idx),
      .regs_init_mrw_entry (regs_init_mrw_entry),
      .subch_regs_evt      (subch_regs_evt),
      .host_regs_evt       (host_regs_evt),
      .subch_regs_err_valid(subch_regs_err_valid),
      .subch_regs_err_rpt  (subch_regs_err_rpt),
      .subch_regs_fatal    (subch_regs_fatal),
      .pwr_regs_status     (pwr_regs_status),
      .irq_error           (irq_error),
      .irq_fatal           (irq_fatal),
      .irq_protocol        (irq_protocol)
  );

  mdn_init_seq u_init (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_init            (regs_cfg.init),
      .cfg_two_ranks       (regs_cfg.map.two_ranks),
      .cfg_tzqcal          (regs_cfg.timing.tzqcal),
      .cfg_tzqlat          (regs_cfg.timing.tzqlat),
      .regs_init_start     (regs_init_start),
      .init_regs_busy      (init_regs_busy),
      .init_regs_done      (init_regs_done),
      .init_regs_mrw_idx   (init_regs_mrw_idx),
      .regs_init_mrw_entry (regs_init_mrw_entry),
      .init_sched_req_valid(init_sched_req_valid),
      .init_sched_req      (init_sched_req),
      .sched_init_gnt      (sched_init_gnt),
      .init_phy_dram_rst_n (init_phy_dram_rst_n),
      .init_phy_init_start (init_phy_init_start),
      .phy_init_complete   (phy_init_complete),
      .init_host_open      (init_host_open)
  );

  // scheduler and phy models
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_init_gnt <= '0;
      phy_init_complete <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        sched_init_gnt[s] <= init_sched_req_valid[s] && !sched_init_gnt[s] &&
                             (($urandom % gnt_prob) == 0);
        if (init_phy_init_start[s]) phy_init_complete[s] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned s = 0; s < NUM_SUBCH; s++) begin
        if (sched_init_gnt[s]) issued[s].push_back(init_sched_req[s]);
      end
    end
  end

  task automatic clear_inputs();
    subch_regs_evt = '0;
    host_regs_evt = '0;
    subch_regs_err_valid = '0;
    subch_regs_err_rpt = '0;
    subch_regs_fatal = '0;
    pwr_regs_status = '0;
    pwr_regs_status.qreqn = 1'b1;
    pwr_regs_status.qacceptn = 1'b1;
  endtask

endmodule
