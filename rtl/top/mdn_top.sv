module mdn_top
  import mdn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    // AXI4 slave ports, index is the port
    input  logic [NUM_PORTS-1:0]                  axi_awvalid,
    output logic [NUM_PORTS-1:0]                  axi_awready,
    input  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_awid,
    input  logic [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_awlen,
    input  logic [NUM_PORTS-1:0][            2:0] axi_awsize,
    input  logic [NUM_PORTS-1:0][            1:0] axi_awburst,
    input  logic [NUM_PORTS-1:0]                  axi_awlock,
    input  logic [NUM_PORTS-1:0][            3:0] axi_awcache,
    input  logic [NUM_PORTS-1:0][            2:0] axi_awprot,
    input  logic [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_awqos,
    input  logic [NUM_PORTS-1:0]                  axi_wvalid,
    output logic [NUM_PORTS-1:0]                  axi_wready,
    input  logic [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_wdata,
    input  logic [NUM_PORTS-1:0][ AXI_STRB_W-1:0] axi_wstrb,
    input  logic [NUM_PORTS-1:0]                  axi_wlast,
    output logic [NUM_PORTS-1:0]                  axi_bvalid,
    input  logic [NUM_PORTS-1:0]                  axi_bready,
    output logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_bid,
    output logic [NUM_PORTS-1:0][            1:0] axi_bresp,
    input  logic [NUM_PORTS-1:0]                  axi_arvalid,
    output logic [NUM_PORTS-1:0]                  axi_arready,
    input  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_arid,
    input  logic [NUM_PORTS-1:0][ AXI_ADDR_W-1:0] axi_araddr,
    input  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] axi_arlen,
    input  logic [NUM_PORTS-1:0][            2:0] axi_arsize,
    input  logic [NUM_PORTS-1:0][            1:0] axi_arburst,
    input  logic [NUM_PORTS-1:0]                  axi_arlock,
    input  logic [NUM_PORTS-1:0][            3:0] axi_arcache,
    input  logic [NUM_PORTS-1:0][            2:0] axi_arprot,
    input  logic [NUM_PORTS-1:0][  AXI_QOS_W-1:0] axi_arqos,
    output logic [NUM_PORTS-1:0]                  axi_rvalid,
    input  logic [NUM_PORTS-1:0]                  axi_rready,
    output logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] axi_rid,
    output logic [NUM_PORTS-1:0][ AXI_DATA_W-1:0] axi_rdata,
    output logic [NUM_PORTS-1:0][            1:0] axi_rresp,
    output logic [NUM_PORTS-1:0]                  axi_rlast,
    output logic [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser,

    // APB4 register port
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // Q-channel
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic qactive,

    // interrupts
    output logic irq_error,
    output logic irq_fatal,
    output logic irq_protocol,

    // DFI-style PHY ports, index is the subchannel
    output mdn_slot_t [NUM_SUBCH-1:0][ NUM_SLOTS-1:0] dfi_cmd,
    output logic      [NUM_SUBCH-1:0]                 dfi_wrdata_en,
    output logic      [NUM_SUBCH-1:0][PHY_DATA_W-1:0] dfi_wrdata,
    output logic      [NUM_SUBCH-1:0]                 dfi_rddata_en,
    input  logic      [NUM_SUBCH-1:0]                 dfi_rddata_valid,
    input  logic      [NUM_SUBCH-1:0][PHY_DATA_W-1:0] dfi_rddata,
    output logic      [NUM_SUBCH-1:0]                 dfi_reset_n,
    output logic      [NUM_SUBCH-1:0]                 dfi_init_start,
    input  logic      [NUM_SUBCH-1:0]                 dfi_init_complete,
    output logic      [NUM_SUBCH-1:0]                 dfi_lp_req,
    input  logic      [NUM_SUBCH-1:0]                 dfi_lp_ack,
    output logic      [NUM_SUBCH-1:0]                 dfi_ctrlupd_req,
    input  logic      [NUM_SUBCH-1:0]                 dfi_ctrlupd_ack,
    input  logic      [NUM_SUBCH-1:0]                 dfi_phyupd_req,
    output logic      [NUM_SUBCH-1:0]                 dfi_phyupd_ack
);

  logic                                                        core_rst_n;
  logic                                                        apb_rst_n;
  logic                                                        qreqn_sync;
  mdn_cfg_t                                                    regs_cfg;
  mdn_mark_t                    [NUM_SUBCH-1:0]                regs_mark;
  logic                                                        regs_init_start;
  logic                                                        init_regs_busy;
  logic                                                        init_regs_done;
  logic                         [MRW_IDX_W-1:0]                init_regs_mrw_idx;
  mdn_mrw_entry_t                                              regs_init_mrw_entry;
  logic                         [NUM_SUBCH-1:0]                init_sched_req_valid;
  mdn_rowreq_t                  [NUM_SUBCH-1:0]                init_sched_req;
  logic                         [NUM_SUBCH-1:0]                sched_init_gnt;
  logic                         [NUM_SUBCH-1:0]                init_phy_dram_rst_n;
  logic                         [NUM_SUBCH-1:0]                init_phy_init_start;
  logic                         [NUM_SUBCH-1:0]                phy_init_complete;
  logic                                                        init_host_open;
  logic                         [NUM_SUBCH-1:0]                host_wbuf_req_valid;
  mdn_line_req_t                [NUM_SUBCH-1:0]                host_wbuf_req;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_rd_ready;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_wr_ready;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_wdone_valid;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_wdone_port;
  logic                         [NUM_SUBCH-1:0][   BTAG_W-1:0] wbuf_host_wdone_btag;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_fwd_valid;
  logic                         [NUM_SUBCH-1:0]                host_wbuf_fwd_ready;
  logic                         [NUM_SUBCH-1:0][RB_SLOT_W-1:0] wbuf_host_fwd_slot;
  logic                         [NUM_SUBCH-1:0]                wbuf_host_fwd_poison;
  logic                         [NUM_SUBCH-1:0][LINE_BITS-1:0] wbuf_host_fwd_data;
  logic                         [NUM_SUBCH-1:0]                dec_host_valid;
  mdn_rdline_t                  [NUM_SUBCH-1:0]                dec_host_line;
  logic                                                        host_pwr_busy;
  mdn_port_evt_t                [NUM_PORTS-1:0]                host_regs_evt;
  logic                         [NUM_SUBCH-1:0]                subch_pwr_busy;
  logic                         [NUM_SUBCH-1:0]                subch_regs_err_valid;
  mdn_err_rpt_t                 [NUM_SUBCH-1:0]                subch_regs_err_rpt;
  logic                         [NUM_SUBCH-1:0]                subch_regs_fatal;
  mdn_subch_evt_t               [NUM_SUBCH-1:0]                subch_regs_evt;
  mdn_reg_pkg::mdn_pwr_status_t                                pwr_regs_status;
  mdn_qstate_e                                                 qstate_q;

  // outputs toward the refresh, row-hammer and power units, which are not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         [NUM_SUBCH-1:0]                sched_ref_gnt;
  logic                         [NUM_SUBCH-1:0]                sched_rh_gnt;
  logic                         [NUM_SUBCH-1:0]                sched_pwr_gnt;
  logic                         [NUM_SUBCH-1:0]                phy_pwr_lp_ack;
  mdn_slot_t                    [NUM_SUBCH-1:0]                subch_row_cmd;
  logic                         [NUM_SUBCH-1:0][NUM_RANKS-1:0] sched_pwr_rank_busy;
  logic                         [NUM_PORTS-1:0]                host_pwr_wake_valid;
  logic                         [NUM_PORTS-1:0]                host_pwr_wake_subch;
  logic                         [NUM_PORTS-1:0][   RANK_W-1:0] host_pwr_wake_rank;
  /* verilator lint_on UNUSEDSIGNAL */

  // resets and synchronizers
  mdn_reset_sync u_core_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  mdn_reset_sync u_apb_reset_sync (
      .clk      (clk),
      .rst_n_in (preset_n),
      .rst_n_out(apb_rst_n)
  );

  mdn_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (qreqn),
      .q    (qreqn_sync)
  );

  // registers
  mdn_regs u_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .preset_n            (apb_rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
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

  // init sequencer
  mdn_init_seq u_init_seq (
      .clk                 (clk),
      .rst_n               (core_rst_n),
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

  // host side
  mdn_host u_host (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .cfg_map              (regs_cfg.map),
      .cfg_qos_thr          (regs_cfg.sched.qos_thr),
      .init_host_open       (init_host_open),
      .pwr_host_hold        (1'b0),
      .axi_awvalid          (axi_awvalid),
      .axi_awready          (axi_awready),
      .axi_awid             (axi_awid),
      .axi_awaddr           (axi_awaddr),
      .axi_awlen            (axi_awlen),
      .axi_awsize           (axi_awsize),
      .axi_awburst          (axi_awburst),
      .axi_awlock           (axi_awlock),
      .axi_awcache          (axi_awcache),
      .axi_awprot           (axi_awprot),
      .axi_awqos            (axi_awqos),
      .axi_wvalid           (axi_wvalid),
      .axi_wready           (axi_wready),
      .axi_wdata            (axi_wdata),
      .axi_wstrb            (axi_wstrb),
      .axi_wlast            (axi_wlast),
      .axi_bvalid           (axi_bvalid),
      .axi_bready           (axi_bready),
      .axi_bid              (axi_bid),
      .axi_bresp            (axi_bresp),
      .axi_arvalid          (axi_arvalid),
      .axi_arready          (axi_arready),
      .axi_arid             (axi_arid),
      .axi_araddr           (axi_araddr),
      .axi_arlen            (axi_arlen),
      .axi_arsize           (axi_arsize),
      .axi_arburst          (axi_arburst),
      .axi_arlock           (axi_arlock),
      .axi_arcache          (axi_arcache),
      .axi_arprot           (axi_arprot),
      .axi_arqos            (axi_arqos),
      .axi_rvalid           (axi_rvalid),
      .axi_rready           (axi_rready),
      .axi_rid              (axi_rid),
      .axi_rdata            (axi_rdata),
      .axi_rresp            (axi_rresp),
      .axi_rlast            (axi_rlast),
      .axi_ruser            (axi_ruser),
      .host_wbuf_req_valid  (host_wbuf_req_valid),
      .host_wbuf_req        (host_wbuf_req),
      .wbuf_host_rd_ready   (wbuf_host_rd_ready),
      .wbuf_host_wr_ready   (wbuf_host_wr_ready),
      .wbuf_host_wdone_valid(wbuf_host_wdone_valid),
      .wbuf_host_wdone_port (wbuf_host_wdone_port),
      .wbuf_host_wdone_btag (wbuf_host_wdone_btag),
      .wbuf_host_fwd_valid  (wbuf_host_fwd_valid),
      .host_wbuf_fwd_ready  (host_wbuf_fwd_ready),
      .wbuf_host_fwd_slot   (wbuf_host_fwd_slot),
      .wbuf_host_fwd_poison (wbuf_host_fwd_poison),
      .wbuf_host_fwd_data   (wbuf_host_fwd_data),
      .dec_host_valid       (dec_host_valid),
      .dec_host_line        (dec_host_line),
      .host_pwr_wake_valid  (host_pwr_wake_valid),
      .host_pwr_wake_subch  (host_pwr_wake_subch),
      .host_pwr_wake_rank   (host_pwr_wake_rank),
      .host_pwr_busy        (host_pwr_busy),
      .host_regs_evt        (host_regs_evt)
  );

  // subchannels
  for (genvar subch = 0; subch < NUM_SUBCH; subch++) begin : g_subch
    mdn_subch u_subch (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .cfg                  (regs_cfg),
        .regs_mark            (regs_mark[subch]),
        .host_wbuf_req_valid  (host_wbuf_req_valid[subch]),
        .host_wbuf_req        (host_wbuf_req[subch]),
        .wbuf_host_rd_ready   (wbuf_host_rd_ready[subch]),
        .wbuf_host_wr_ready   (wbuf_host_wr_ready[subch]),
        .wbuf_host_wdone_valid(wbuf_host_wdone_valid[subch]),
        .wbuf_host_wdone_port (wbuf_host_wdone_port[subch]),
        .wbuf_host_wdone_btag (wbuf_host_wdone_btag[subch]),
        .wbuf_host_fwd_valid  (wbuf_host_fwd_valid[subch]),
        .host_wbuf_fwd_ready  (host_wbuf_fwd_ready[subch]),
        .wbuf_host_fwd_slot   (wbuf_host_fwd_slot[subch]),
        .wbuf_host_fwd_poison (wbuf_host_fwd_poison[subch]),
        .wbuf_host_fwd_data   (wbuf_host_fwd_data[subch]),
        .dec_host_valid       (dec_host_valid[subch]),
        .dec_host_line        (dec_host_line[subch]),
        .init_sched_req_valid (init_sched_req_valid[subch]),
        .init_sched_req       (init_sched_req[subch]),
        .sched_init_gnt       (sched_init_gnt[subch]),
        .init_phy_dram_rst_n  (init_phy_dram_rst_n[subch]),
        .init_phy_init_start  (init_phy_init_start[subch]),
        .phy_init_complete    (phy_init_complete[subch]),
        .ref_sched_req_valid  (1'b0),
        .ref_sched_req        ('0),
        .ref_sched_lock       ('0),
        .sched_ref_gnt        (sched_ref_gnt[subch]),
        .rh_sched_req_valid   (1'b0),
        .rh_sched_req         ('0),
        .rh_sched_lock        ('0),
        .sched_rh_gnt         (sched_rh_gnt[subch]),
        .pwr_sched_req_valid  (1'b0),
        .pwr_sched_req        ('0),
        .pwr_sched_lock       ('0),
        .sched_pwr_gnt        (sched_pwr_gnt[subch]),
        .pwr_sched_rank_asleep('0),
        .pwr_sched_quiesce    (1'b0),
        .pwr_phy_lp_req       (1'b0),
        .phy_pwr_lp_ack       (phy_pwr_lp_ack[subch]),
        .subch_row_cmd        (subch_row_cmd[subch]),
        .sched_pwr_rank_busy  (sched_pwr_rank_busy[subch]),
        .subch_pwr_busy       (subch_pwr_busy[subch]),
        .subch_err_valid      (subch_regs_err_valid[subch]),
        .subch_err_rpt        (subch_regs_err_rpt[subch]),
        .subch_fatal          (subch_regs_fatal[subch]),
        .subch_evt            (subch_regs_evt[subch]),
        .dfi_cmd              (dfi_cmd[subch]),
        .dfi_wrdata_en        (dfi_wrdata_en[subch]),
        .dfi_wrdata           (dfi_wrdata[subch]),
        .dfi_rddata_en        (dfi_rddata_en[subch]),
        .dfi_rddata_valid     (dfi_rddata_valid[subch]),
        .dfi_rddata           (dfi_rddata[subch]),
        .dfi_reset_n          (dfi_reset_n[subch]),
        .dfi_init_start       (dfi_init_start[subch]),
        .dfi_init_complete    (dfi_init_complete[subch]),
        .dfi_lp_req           (dfi_lp_req[subch]),
        .dfi_lp_ack           (dfi_lp_ack[subch]),
        .dfi_ctrlupd_req      (dfi_ctrlupd_req[subch]),
        .dfi_ctrlupd_ack      (dfi_ctrlupd_ack[subch]),
        .dfi_phyupd_req       (dfi_phyupd_req[subch]),
        .dfi_phyupd_ack       (dfi_phyupd_ack[subch])
    );
  end

  // q-channel: until the power manager exists every quiesce request is denied
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      qstate_q <= QSTATE_RUN;
    end else begin
      case (qstate_q)
        QSTATE_RUN:    if (!qreqn_sync) qstate_q <= QSTATE_DENIED;
        QSTATE_DENIED: if (qreqn_sync) qstate_q <= QSTATE_CONTINUE;
        default:       qstate_q <= QSTATE_RUN;
      endcase
    end
  end

  assign qacceptn = 1'b1;
  assign qdeny = (qstate_q == QSTATE_DENIED);
  assign qactive = host_pwr_busy || (|subch_pwr_busy);

  always_comb begin
    pwr_regs_status = '0;
    pwr_regs_status.q_state = qstate_q;
    pwr_regs_status.qreqn = qreqn_sync;
    pwr_regs_status.qacceptn = qacceptn;
    pwr_regs_status.qdeny = qdeny;
    pwr_regs_status.qactive = qactive;
  end

endmodule
