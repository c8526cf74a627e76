module mdn_host
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,

  // configuration
  input  mdn_map_cfg_t                cfg_map,
  input  logic [2:0][AXI_QOS_W-1:0]   cfg_qos_thr,
  input  logic                        init_host_open,
  input  logic                        pwr_host_hold,

  // AXI4 slave ports, index is the port
  input  logic [NUM_PORTS-1:0]                 axi_awvalid,
  output logic [NUM_PORTS-1:0]                 axi_awready,
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   axi_awid,
  input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] axi_awaddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  axi_awlen,
  input  logic [NUM_PORTS-1:0][2:0]            axi_awsize,
  input  logic [NUM_PORTS-1:0][1:0]            axi_awburst,
  input  logic [NUM_PORTS-1:0]                 axi_awlock,
  input  logic [NUM_PORTS-1:0][3:0]            axi_awcache,
  input  logic [NUM_PORTS-1:0][2:0]            axi_awprot,
  input  logic [NUM_PORTS-1:0][AXI_QOS_W-1:0]  axi_awqos,
  input  logic [NUM_PORTS-1:0]                 axi_wvalid,
  output logic [NUM_PORTS-1:0]                 axi_wready,
  input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] axi_wdata,
  input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] axi_wstrb,
  input  logic [NUM_PORTS-1:0]                 axi_wlast,
  output logic [NUM_PORTS-1:0]                 axi_bvalid,
  input  logic [NUM_PORTS-1:0]                 axi_bready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   axi_bid,
  output logic [NUM_PORTS-1:0][1:0]            axi_bresp,
  input  logic [NUM_PORTS-1:0]                 axi_arvalid,
  output logic [NUM_PORTS-1:0]                 axi_arready,
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   axi_arid,
  input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] axi_araddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  axi_arlen,
  input  logic [NUM_PORTS-1:0][2:0]            axi_arsize,
  input  logic [NUM_PORTS-1:0][1:0]            axi_arburst,
  input  logic [NUM_PORTS-1:0]                 axi_arlock,
  input  logic [NUM_PORTS-1:0][3:0]            axi_arcache,
  input  logic [NUM_PORTS-1:0][2:0]            axi_arprot,
  input  logic [NUM_PORTS-1:0][AXI_QOS_W-1:0]  axi_arqos,
  output logic [NUM_PORTS-1:0]                 axi_rvalid,
  input  logic [NUM_PORTS-1:0]                 axi_rready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   axi_rid,
  output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] axi_rdata,
  output logic [NUM_PORTS-1:0][1:0]            axi_rresp,
  output logic [NUM_PORTS-1:0]                 axi_rlast,
  output logic [NUM_PORTS-1:0][AXI_RUSER_W-1:0] axi_ruser,

  // line requests to the subchannels' ordering points
  output logic [NUM_SUBCH-1:0]                 host_wbuf_req_valid,
  output mdn_line_req_t [NUM_SUBCH-1:0]        host_wbuf_req,
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_rd_ready,
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_wr_ready,

  // write lines that passed an ordering point
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_wdone_valid,
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_wdone_port,
  input  logic [NUM_SUBCH-1:0][BTAG_W-1:0]     wbuf_host_wdone_btag,

  // read lines forwarded from a write buffer
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_fwd_valid,
  output logic [NUM_SUBCH-1:0]                 host_wbuf_fwd_ready,
  input  logic [NUM_SUBCH-1:0][RB_SLOT_W-1:0]  wbuf_host_fwd_slot,
  input  logic [NUM_SUBCH-1:0]                 wbuf_host_fwd_poison,
  input  logic [NUM_SUBCH-1:0][LINE_BITS-1:0]  wbuf_host_fwd_data,

  // read lines from the decoders, never stalled
  input  logic [NUM_SUBCH-1:0]                 dec_host_valid,
  input  mdn_rdline_t [NUM_SUBCH-1:0]          dec_host_line,

  // wake hints in the AR or AW handshake cycle
  output logic [NUM_PORTS-1:0]                 host_pwr_wake_valid,
  output logic [NUM_PORTS-1:0]                 host_pwr_wake_subch,
  output logic [NUM_PORTS-1:0][RANK_W-1:0]     host_pwr_wake_rank,

  // status
  output logic                                 host_pwr_busy,
  output mdn_port_evt_t [NUM_PORTS-1:0]        host_regs_evt
);

endmodule
