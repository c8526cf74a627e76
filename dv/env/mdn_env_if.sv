interface mdn_dfi_if
  import mdn_pkg::*;
(
  input logic clk
);

  mdn_slot_t [NUM_SLOTS-1:0] cmd;
  logic                      wrdata_en;
  logic [PHY_DATA_W-1:0]     wrdata;
  logic                      rddata_en;
  logic                      rddata_valid;
  logic [PHY_DATA_W-1:0]     rddata;
  logic                      reset_n;
  logic                      init_start;
  logic                      init_complete;
  logic                      lp_req;
  logic                      lp_ack;
  logic                      ctrlupd_req;
  logic                      ctrlupd_ack;
  logic                      phyupd_req;
  logic                      phyupd_ack;

endinterface

interface mdn_axi_if
  import mdn_pkg::*;
(
  input logic clk
);

  logic                   awvalid;
  logic                   awready;
  logic [AXI_ID_W-1:0]    awid;
  logic [AXI_ADDR_W-1:0]  awaddr;
  logic [AXI_LEN_W-1:0]   awlen;
  logic [2:0]             awsize;
  logic [1:0]             awburst;
  logic                   awlock;
  logic [3:0]             awcache;
  logic [2:0]             awprot;
  logic [AXI_QOS_W-1:0]   awqos;
  logic                   wvalid;
  logic                   wready;
  logic [AXI_DATA_W-1:0]  wdata;
  logic [AXI_STRB_W-1:0]  wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic [AXI_ID_W-1:0]    bid;
  logic [1:0]             bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXI_ID_W-1:0]    arid;
  logic [AXI_ADDR_W-1:0]  araddr;
  logic [AXI_LEN_W-1:0]   arlen;
  logic [2:0]             arsize;
  logic [1:0]             arburst;
  logic                   arlock;
  logic [3:0]             arcache;
  logic [2:0]             arprot;
  logic [AXI_QOS_W-1:0]   arqos;
  logic                   rvalid;
  logic                   rready;
  logic [AXI_ID_W-1:0]    rid;
  logic [AXI_DATA_W-1:0]  rdata;
  logic [1:0]             rresp;
  logic                   rlast;
  logic [AXI_RUSER_W-1:0] ruser;

endinterface

interface mdn_apb_if (
  input logic clk
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

endinterface
