module mdn_axi_rd_split
  import mdn_pkg::*;
  import mdn_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input mdn_map_cfg_t                      cfg_map,
    input logic         [2:0][AXI_QOS_W-1:0] cfg_qos_thr,
    input logic                              host_port_open,

    // AR channel
    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_arid,
    input  logic [AXI_ADDR_W-1:0] axi_araddr,
    input  logic [ AXI_LEN_W-1:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    input  logic [ AXI_QOS_W-1:0] axi_arqos,

    // return slot
    input  logic                            rbuf_rd_slot_valid,
    input  logic            [RB_SLOT_W-1:0] rbuf_rd_slot,
    output logic                            rd_rbuf_alloc_valid,
    output mdn_rbuf_alloc_t                 rd_rbuf_alloc,

    // read lines to the crossbar queue
    input  logic             lineq_rd_not_full,
    output logic             rd_lineq_push,
    output mdn_host_rdline_t rd_lineq_line,

    // wake hint and status
    output logic              rd_pwr_wake_valid,
    output logic              rd_pwr_wake_subch,
    output logic [RANK_W-1:0] rd_pwr_wake_rank,
    output logic              rd_regs_line,
    output logic              rd_regs_decerr,
    output logic              rd_pwr_busy
);

  logic                          busy_q;
  logic                          busy_d;
  mdn_burst_pos_t                pos_q;
  mdn_burst_pos_t                pos_d;
  logic           [AXI_ID_W-1:0] id_q;
  logic           [  PRIO_W-1:0] prio_q;
  logic                          ar_fire;
  logic                          line_go;
  logic                          load_en;
  mdn_burst_pos_t                cur_pos;
  logic           [AXI_ID_W-1:0] cur_id;
  logic           [  PRIO_W-1:0] cur_prio;
  logic           [  PRIO_W-1:0] ar_prio;
  mdn_line_run_t                 run;
  mdn_map_line_t                 map_line;

  // qos to priority
  always_comb begin
    ar_prio = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (axi_arqos >= cfg_qos_thr[i]) ar_prio = ar_prio + PRIO_W'(1'b1);
    end
  end

  // current burst, straight from AR in the handshake cycle
  assign axi_arready = host_port_open && !busy_q && lineq_rd_not_full && rbuf_rd_slot_valid;
  assign ar_fire = axi_arvalid && axi_arready;

  always_comb begin
    if (busy_q) begin
      cur_pos  = pos_q;
      cur_id   = id_q;
      cur_prio = prio_q;
    end else begin
      cur_pos.addr = axi_araddr;
      cur_pos.beats_left = BEATS_W'(axi_arlen) + BEATS_W'(1'b1);
      cur_pos.size = axi_arsize;
      cur_pos.burst = mdn_burst_e'(axi_arburst);
      cur_pos.len = axi_arlen;
      cur_id = axi_arid;
      cur_prio = ar_prio;
    end
    run = mdn_next_run(cur_pos);
  end

  mdn_addr_map u_map (
      .cfg_map           (cfg_map),
      .port_map_line_addr(run.line_addr),
      .map_port_line     (map_line)
  );

  // one line per cycle
  assign line_go = (busy_q && lineq_rd_not_full && rbuf_rd_slot_valid) || ar_fire;

  always_comb begin
    busy_d = busy_q;
    pos_d = cur_pos;
    pos_d.addr = run.next_addr;
    pos_d.beats_left = cur_pos.beats_left - run.beats;
    if (line_go) busy_d = !run.last;
  end

  assign load_en = line_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load_en) begin
      pos_q  <= pos_d;
      id_q   <= cur_id;
      prio_q <= cur_prio;
    end
  end

  // slot allocation and line out
  always_comb begin
    rd_rbuf_alloc_valid = line_go;
    rd_rbuf_alloc.id = cur_id;
    rd_rbuf_alloc.beat_max = AXI_LEN_W'(run.beats - BEATS_W'(1'b1));
    rd_rbuf_alloc.last = run.last;
    rd_rbuf_alloc.decerr = map_line.decerr;
    rd_lineq_push = line_go && !map_line.decerr;
    rd_lineq_line.subch = map_line.subch;
    rd_lineq_line.coord = map_line.coord;
    rd_lineq_line.prio = cur_prio;
    rd_lineq_line.slot = rbuf_rd_slot;
  end

  assign rd_pwr_wake_valid = ar_fire;
  assign rd_pwr_wake_subch = map_line.subch;
  assign rd_pwr_wake_rank = map_line.coord.rank;
  assign rd_regs_line = line_go;
  assign rd_regs_decerr = line_go && map_line.decerr;
  assign rd_pwr_busy = busy_q;

endmodule
