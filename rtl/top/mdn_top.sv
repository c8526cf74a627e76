module mdn_top
  import mdn_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic preset_n,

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

  // APB4 register port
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

  // Q-channel
  input  logic                      qreqn,
  output logic                      qacceptn,
  output logic                      qdeny,
  output logic                      qactive,

  // interrupts
  output logic                      irq_error,
  output logic                      irq_fatal,
  output logic                      irq_protocol,

  // DFI-style PHY ports, index is the subchannel
  output mdn_slot_t [NUM_SUBCH-1:0][NUM_SLOTS-1:0] dfi_cmd,
  output logic [NUM_SUBCH-1:0]                 dfi_wrdata_en,
  output logic [NUM_SUBCH-1:0][PHY_DATA_W-1:0] dfi_wrdata,
  output logic [NUM_SUBCH-1:0]                 dfi_rddata_en,
  input  logic [NUM_SUBCH-1:0]                 dfi_rddata_valid,
  input  logic [NUM_SUBCH-1:0][PHY_DATA_W-1:0] dfi_rddata,
  output logic [NUM_SUBCH-1:0]                 dfi_reset_n,
  output logic [NUM_SUBCH-1:0]                 dfi_init_start,
  input  logic [NUM_SUBCH-1:0]                 dfi_init_complete,
  output logic [NUM_SUBCH-1:0]                 dfi_lp_req,
  input  logic [NUM_SUBCH-1:0]                 dfi_lp_ack,
  output logic [NUM_SUBCH-1:0]                 dfi_ctrlupd_req,
  input  logic [NUM_SUBCH-1:0]                 dfi_ctrlupd_ack,
  input  logic [NUM_SUBCH-1:0]                 dfi_phyupd_req,
  output logic [NUM_SUBCH-1:0]                 dfi_phyupd_ack
);

endmodule
