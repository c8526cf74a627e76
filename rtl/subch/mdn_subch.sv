module mdn_subch
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // the refresh, row-hammer, scrub and power fields feed units not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  input  mdn_cfg_t                  cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  mdn_mark_t                 regs_mark,

  // host side
  input  logic                      host_wbuf_req_valid,
  input  mdn_line_req_t             host_wbuf_req,
  output logic                      wbuf_host_rd_ready,
  output logic                      wbuf_host_wr_ready,
  output logic                      wbuf_host_wdone_valid,
  output logic                      wbuf_host_wdone_port,
  output logic [BTAG_W-1:0]         wbuf_host_wdone_btag,
  output logic                      wbuf_host_fwd_valid,
  input  logic                      host_wbuf_fwd_ready,
  output logic [RB_SLOT_W-1:0]      wbuf_host_fwd_slot,
  output logic                      wbuf_host_fwd_poison,
  output logic [LINE_BITS-1:0]      wbuf_host_fwd_data,
  output logic                      dec_host_valid,
  output mdn_rdline_t               dec_host_line,

  // init sequencer
  input  logic                      init_sched_req_valid,
  input  mdn_rowreq_t               init_sched_req,
  output logic                      sched_init_gnt,
  input  logic                      init_phy_dram_rst_n,
  input  logic                      init_phy_init_start,
  output logic                      phy_init_complete,

  // refresh, row hammer and power sources
  input  logic                      ref_sched_req_valid,
  input  mdn_rowreq_t               ref_sched_req,
  input  logic [NUM_BANKS-1:0]      ref_sched_lock,
  output logic                      sched_ref_gnt,
  input  logic                      rh_sched_req_valid,
  input  mdn_rowreq_t               rh_sched_req,
  input  logic [NUM_BANKS-1:0]      rh_sched_lock,
  output logic                      sched_rh_gnt,
  input  logic                      pwr_sched_req_valid,
  input  mdn_rowreq_t               pwr_sched_req,
  input  logic [NUM_BANKS-1:0]      pwr_sched_lock,
  output logic                      sched_pwr_gnt,
  input  logic [NUM_RANKS-1:0]      pwr_sched_rank_asleep,
  input  logic                      pwr_sched_quiesce,
  input  logic                      pwr_phy_lp_req,
  output logic                      phy_pwr_lp_ack,

  // status
  output mdn_slot_t                 subch_row_cmd,
  output logic [NUM_RANKS-1:0]      sched_pwr_rank_busy,
  output logic                      subch_pwr_busy,
  output logic                      subch_err_valid,
  output mdn_err_rpt_t              subch_err_rpt,
  output logic                      subch_fatal,
  output mdn_subch_evt_t            subch_evt,

  // DFI-style PHY port
  output mdn_slot_t [NUM_SLOTS-1:0] dfi_cmd,
  output logic                      dfi_wrdata_en,
  output logic [PHY_DATA_W-1:0]     dfi_wrdata,
  output logic                      dfi_rddata_en,
  input  logic                      dfi_rddata_valid,
  input  logic [PHY_DATA_W-1:0]     dfi_rddata,
  output logic                      dfi_reset_n,
  output logic                      dfi_init_start,
  input  logic                      dfi_init_complete,
  output logic                      dfi_lp_req,
  input  logic                      dfi_lp_ack,
  output logic                      dfi_ctrlupd_req,
  input  logic                      dfi_ctrlupd_ack,
  input  logic                      dfi_phyupd_req,
  output logic                      dfi_phyupd_ack
);

  logic                  wbuf_cmdq_rd_ins_valid;
  logic [RQ_IDX_W-1:0]   wbuf_cmdq_rd_ins_idx;
  mdn_cq_ins_t           wbuf_cmdq_rd_ins;
  logic                  wbuf_cmdq_wr_ins_valid;
  logic [WQ_IDX_W-1:0]   wbuf_cmdq_wr_ins_idx;
  mdn_cq_ins_t           wbuf_cmdq_wr_ins;
  logic [RQ_DEPTH-1:0]   cmdq_wbuf_rq_free;
  logic [WQ_DEPTH-1:0]   wbuf_cmdq_wr_ready;
  logic                  sched_wbuf_wr_pick_valid;
  logic [WQ_IDX_W-1:0]   sched_wbuf_wr_pick_idx;
  logic                  phy_wbuf_fetch_valid;
  logic [WQ_IDX_W-1:0]   phy_wbuf_fetch_idx;
  logic                  wbuf_enc_valid;
  logic [LINE_BITS-1:0]  wbuf_enc_data;
  logic                  wbuf_enc_poison;
  logic                  enc_phy_valid;
  logic [LINE_CW_W-1:0]  enc_phy_cw;
  logic                  phy_dec_valid;
  logic [LINE_CW_W-1:0]  phy_dec_cw;
  mdn_rtag_t             phy_dec_tag;
  mdn_coord_t            phy_dec_coord;
  logic                  phy_dec_fatal;
  logic                  dec_valid;
  mdn_rdline_t           dec_line;
  logic                  wbuf_pwr_busy;
  logic                  wbuf_evt_fwd;
  logic                  wbuf_evt_merge;
  logic                  sched_pwr_empty;
  logic                  sched_evt_turnaround;
  logic                  phy_sched_phyupd_req;
  logic                  sched_phy_phyupd_ack;

  mdn_slot_t             sched_tim_row;
  mdn_slot_t             sched_tim_col;
  mdn_slot_t             sched_phy_row;
  mdn_slot_t             sched_phy_col;
  mdn_rtag_t             sched_phy_col_tag;
  logic [NUM_BANKS-1:0]  tim_sched_act_ok;
  logic [NUM_BANKS-1:0]  tim_sched_pre_ok;
  logic [NUM_BANKS-1:0]  tim_sched_rd_ok;
  logic [NUM_BANKS-1:0]  tim_sched_wr_ok;
  logic [NUM_RANKS-1:0]  tim_sched_preab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_presb_ok;
  logic [NUM_RANKS-1:0]  tim_sched_refab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_refsb_ok;
  logic [NUM_RANKS-1:0]  tim_sched_rfmab_ok;
  logic [NUM_RANKS-1:0][NUM_BA-1:0] tim_sched_rfmsb_ok;
  logic [NUM_RANKS-1:0]  tim_sched_mrw_ok;
  logic [NUM_RANKS-1:0]  tim_sched_mpc_ok;
  logic [NUM_RANKS-1:0]  tim_sched_pde_ok;
  logic [NUM_RANKS-1:0]  tim_sched_pdx_ok;
  logic [NUM_RANKS-1:0]  tim_sched_sre_ok;
  logic [NUM_RANKS-1:0]  tim_sched_srx_ok;

  // ordering point
  mdn_wbuf u_wbuf (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .host_wbuf_req_valid     (host_wbuf_req_valid),
    .host_wbuf_req           (host_wbuf_req),
    .wbuf_host_rd_ready      (wbuf_host_rd_ready),
    .wbuf_host_wr_ready      (wbuf_host_wr_ready),
    .wbuf_host_wdone_valid   (wbuf_host_wdone_valid),
    .wbuf_host_wdone_port    (wbuf_host_wdone_port),
    .wbuf_host_wdone_btag    (wbuf_host_wdone_btag),
    .wbuf_host_fwd_valid     (wbuf_host_fwd_valid),
    .host_wbuf_fwd_ready     (host_wbuf_fwd_ready),
    .wbuf_host_fwd_slot      (wbuf_host_fwd_slot),
    .wbuf_host_fwd_poison    (wbuf_host_fwd_poison),
    .wbuf_host_fwd_data      (wbuf_host_fwd_data),
    .wbuf_cmdq_rd_ins_valid  (wbuf_cmdq_rd_ins_valid),
    .wbuf_cmdq_rd_ins_idx    (wbuf_cmdq_rd_ins_idx),
    .wbuf_cmdq_rd_ins        (wbuf_cmdq_rd_ins),
    .wbuf_cmdq_wr_ins_valid  (wbuf_cmdq_wr_ins_valid),
    .wbuf_cmdq_wr_ins_idx    (wbuf_cmdq_wr_ins_idx),
    .wbuf_cmdq_wr_ins        (wbuf_cmdq_wr_ins),
    .cmdq_wbuf_rq_free       (cmdq_wbuf_rq_free),
    .wbuf_cmdq_wr_ready      (wbuf_cmdq_wr_ready),
    .sched_wbuf_wr_pick_valid(sched_wbuf_wr_pick_valid),
    .sched_wbuf_wr_pick_idx  (sched_wbuf_wr_pick_idx),
    .phy_wbuf_fetch_valid    (phy_wbuf_fetch_valid),
    .phy_wbuf_fetch_idx      (phy_wbuf_fetch_idx),
    .wbuf_enc_valid          (wbuf_enc_valid),
    .wbuf_enc_data           (wbuf_enc_data),
    .wbuf_enc_poison         (wbuf_enc_poison),
    .dec_wbuf_valid          (dec_valid),
    .dec_wbuf_line           (dec_line),
    .wbuf_pwr_busy           (wbuf_pwr_busy),
    .wbuf_evt_fwd            (wbuf_evt_fwd),
    .wbuf_evt_merge          (wbuf_evt_merge)
  );

  // command queue and scheduler
  mdn_sched u_sched (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .cfg_sched               (cfg.sched),
    .cfg_two_ranks           (cfg.map.two_ranks),
    .cfg_sb_mode             (cfg.refresh.sb_mode),
    .wbuf_cmdq_rd_ins_valid  (wbuf_cmdq_rd_ins_valid),
    .wbuf_cmdq_rd_ins_idx    (wbuf_cmdq_rd_ins_idx),
    .wbuf_cmdq_rd_ins        (wbuf_cmdq_rd_ins),
    .wbuf_cmdq_wr_ins_valid  (wbuf_cmdq_wr_ins_valid),
    .wbuf_cmdq_wr_ins_idx    (wbuf_cmdq_wr_ins_idx),
    .wbuf_cmdq_wr_ins        (wbuf_cmdq_wr_ins),
    .cmdq_wbuf_rq_free       (cmdq_wbuf_rq_free),
    .wbuf_cmdq_wr_ready      (wbuf_cmdq_wr_ready),
    .sched_wbuf_wr_pick_valid(sched_wbuf_wr_pick_valid),
    .sched_wbuf_wr_pick_idx  (sched_wbuf_wr_pick_idx),
    .sched_tim_row           (sched_tim_row),
    .sched_tim_col           (sched_tim_col),
    .tim_sched_act_ok        (tim_sched_act_ok),
    .tim_sched_pre_ok        (tim_sched_pre_ok),
    .tim_sched_rd_ok         (tim_sched_rd_ok),
    .tim_sched_wr_ok         (tim_sched_wr_ok),
    .tim_sched_preab_ok      (tim_sched_preab_ok),
    .tim_sched_presb_ok      (tim_sched_presb_ok),
    .tim_sched_refab_ok      (tim_sched_refab_ok),
    .tim_sched_refsb_ok      (tim_sched_refsb_ok),
    .tim_sched_rfmab_ok      (tim_sched_rfmab_ok),
    .tim_sched_rfmsb_ok      (tim_sched_rfmsb_ok),
    .tim_sched_mrw_ok        (tim_sched_mrw_ok),
    .tim_sched_mpc_ok        (tim_sched_mpc_ok),
    .tim_sched_pde_ok        (tim_sched_pde_ok),
    .tim_sched_pdx_ok        (tim_sched_pdx_ok),
    .tim_sched_sre_ok        (tim_sched_sre_ok),
    .tim_sched_srx_ok        (tim_sched_srx_ok),
    .sched_phy_row           (sched_phy_row),
    .sched_phy_col           (sched_phy_col),
    .sched_phy_col_tag       (sched_phy_col_tag),
    .init_sched_req_valid    (init_sched_req_valid),
    .init_sched_req          (init_sched_req),
    .sched_init_gnt          (sched_init_gnt),
    .ref_sched_req_valid     (ref_sched_req_valid),
    .ref_sched_req           (ref_sched_req),
    .ref_sched_lock          (ref_sched_lock),
    .sched_ref_gnt           (sched_ref_gnt),
    .rh_sched_req_valid      (rh_sched_req_valid),
    .rh_sched_req            (rh_sched_req),
    .rh_sched_lock           (rh_sched_lock),
    .sched_rh_gnt            (sched_rh_gnt),
    .pwr_sched_req_valid     (pwr_sched_req_valid),
    .pwr_sched_req           (pwr_sched_req),
    .pwr_sched_lock          (pwr_sched_lock),
    .sched_pwr_gnt           (sched_pwr_gnt),
    .pwr_sched_rank_asleep   (pwr_sched_rank_asleep),
    .pwr_sched_quiesce       (pwr_sched_quiesce),
    .phy_sched_phyupd_req    (phy_sched_phyupd_req),
    .sched_phy_phyupd_ack    (sched_phy_phyupd_ack),
    .sched_pwr_rank_busy     (sched_pwr_rank_busy),
    .sched_pwr_empty         (sched_pwr_empty),
    .sched_evt_turnaround    (sched_evt_turnaround)
  );

  // timing checker
  mdn_timing u_timing (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_timing        (cfg.timing),
    .sched_tim_row     (sched_tim_row),
    .sched_tim_col     (sched_tim_col),
    .tim_sched_act_ok  (tim_sched_act_ok),
    .tim_sched_pre_ok  (tim_sched_pre_ok),
    .tim_sched_rd_ok   (tim_sched_rd_ok),
    .tim_sched_wr_ok   (tim_sched_wr_ok),
    .tim_sched_preab_ok(tim_sched_preab_ok),
    .tim_sched_presb_ok(tim_sched_presb_ok),
    .tim_sched_refab_ok(tim_sched_refab_ok),
    .tim_sched_refsb_ok(tim_sched_refsb_ok),
    .tim_sched_rfmab_ok(tim_sched_rfmab_ok),
    .tim_sched_rfmsb_ok(tim_sched_rfmsb_ok),
    .tim_sched_mrw_ok  (tim_sched_mrw_ok),
    .tim_sched_mpc_ok  (tim_sched_mpc_ok),
    .tim_sched_pde_ok  (tim_sched_pde_ok),
    .tim_sched_pdx_ok  (tim_sched_pdx_ok),
    .tim_sched_sre_ok  (tim_sched_sre_ok),
    .tim_sched_srx_ok  (tim_sched_srx_ok)
  );

  // write data encoder
  mdn_ecc_enc u_enc (
    .clk            (clk),
    .rst_n          (rst_n),
    .wbuf_enc_valid (wbuf_enc_valid),
    .wbuf_enc_data  (wbuf_enc_data),
    .wbuf_enc_poison(wbuf_enc_poison),
    .enc_phy_valid  (enc_phy_valid),
    .enc_phy_cw     (enc_phy_cw)
  );

  // PHY port
  mdn_phy_port u_phy_port (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_timing          (cfg.timing),
    .sched_phy_row       (sched_phy_row),
    .sched_phy_col       (sched_phy_col),
    .sched_phy_col_tag   (sched_phy_col_tag),
    .phy_wbuf_fetch_valid(phy_wbuf_fetch_valid),
    .phy_wbuf_fetch_idx  (phy_wbuf_fetch_idx),
    .enc_phy_valid       (enc_phy_valid),
    .enc_phy_cw          (enc_phy_cw),
    .phy_dec_valid       (phy_dec_valid),
    .phy_dec_cw          (phy_dec_cw),
    .phy_dec_tag         (phy_dec_tag),
    .phy_dec_coord       (phy_dec_coord),
    .phy_dec_fatal       (phy_dec_fatal),
    .phy_fatal           (subch_fatal),
    .init_phy_dram_rst_n (init_phy_dram_rst_n),
    .init_phy_init_start (init_phy_init_start),
    .phy_init_complete   (phy_init_complete),
    .pwr_phy_lp_req      (pwr_phy_lp_req),
    .phy_pwr_lp_ack      (phy_pwr_lp_ack),
    .phy_sched_phyupd_req(phy_sched_phyupd_req),
    .sched_phy_phyupd_ack(sched_phy_phyupd_ack),
    .dfi_cmd             (dfi_cmd),
    .dfi_wrdata_en       (dfi_wrdata_en),
    .dfi_wrdata          (dfi_wrdata),
    .dfi_rddata_en       (dfi_rddata_en),
    .dfi_rddata_valid    (dfi_rddata_valid),
    .dfi_rddata          (dfi_rddata),
    .dfi_reset_n         (dfi_reset_n),
    .dfi_init_start      (dfi_init_start),
    .dfi_init_complete   (dfi_init_complete),
    .dfi_lp_req          (dfi_lp_req),
    .dfi_lp_ack          (dfi_lp_ack),
    .dfi_ctrlupd_req     (dfi_ctrlupd_req),
    .dfi_ctrlupd_ack     (dfi_ctrlupd_ack),
    .dfi_phyupd_req      (dfi_phyupd_req),
    .dfi_phyupd_ack      (dfi_phyupd_ack)
  );

  // read data decoder
  mdn_ecc_dec u_dec (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_ecc_mode (cfg.ecc.mode),
    .err_dec_mark (regs_mark),
    .phy_dec_valid(phy_dec_valid),
    .phy_dec_cw   (phy_dec_cw),
    .phy_dec_tag  (phy_dec_tag),
    .phy_dec_coord(phy_dec_coord),
    .phy_dec_fatal(phy_dec_fatal),
    .dec_valid    (dec_valid),
    .dec_line     (dec_line)
  );

  // decoded lines by source
  assign dec_host_valid = dec_valid && (dec_line.tag.src == SRC_HOST);
  assign dec_host_line = dec_line;

  // error reports for every line that was not clean
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subch_err_valid <= 1'b0;
    end else begin
      subch_err_valid <= dec_valid && (dec_line.status != ECC_CLEAN);
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid) begin
      subch_err_rpt.status <= dec_line.status;
      subch_err_rpt.src <= dec_line.tag.src;
      subch_err_rpt.coord <= dec_line.coord;
      subch_err_rpt.dev <= dec_line.dev;
      subch_err_rpt.cw <= dec_line.cw;
      subch_err_rpt.synd <= dec_line.synd;
    end
  end

  // status
  logic fatal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= subch_fatal;
    end
  end

  assign subch_row_cmd = sched_phy_row;
  assign subch_pwr_busy = wbuf_pwr_busy || !sched_pwr_empty;

  always_comb begin
    subch_evt = '0;
    subch_evt.rd_cas = (sched_phy_col.cmd == CMD_RD) || (sched_phy_col.cmd == CMD_RDA);
    subch_evt.wr_cas = (sched_phy_col.cmd == CMD_WR) || (sched_phy_col.cmd == CMD_WRA);
    subch_evt.act = (sched_phy_row.cmd == CMD_ACT);
    subch_evt.pre = (sched_phy_row.cmd == CMD_PREPB) || (sched_phy_row.cmd == CMD_PREAB)
        || (sched_phy_row.cmd == CMD_PRESB);
    subch_evt.refresh = (sched_phy_row.cmd == CMD_REFAB) || (sched_phy_row.cmd == CMD_REFSB);
    subch_evt.rfm = (sched_phy_row.cmd == CMD_RFMAB) || (sched_phy_row.cmd == CMD_RFMSB);
    subch_evt.corrected = subch_err_valid && (subch_err_rpt.status == ECC_CORRECTED);
    subch_evt.uncorrectable = subch_err_valid && (subch_err_rpt.status == ECC_UNCORR);
    subch_evt.rd_timeout = subch_fatal && !fatal_q;
    subch_evt.turnaround = sched_evt_turnaround;
    subch_evt.fwd = wbuf_evt_fwd;
    subch_evt.merge = wbuf_evt_merge;
    subch_evt.rh_drop = 1'b0;
  end

endmodule
