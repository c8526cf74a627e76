rtl/host/mdn_host_pkg.sv
rtl/host/mdn_host_fifo.sv
rtl/host/mdn_addr_map.sv
rtl/host/mdn_axi_rd_split.sv
rtl/host/mdn_axi_wr_split.sv
rtl/host/mdn_bresp.sv
rtl/host/mdn_xbar.sv
rtl/host/mdn_rbuf_arb.sv
rtl/host/mdn_rbuf.sv
rtl/host/mdn_host.sv
rtl/host/mdn_host_fifo_chk.sv
rtl/host/mdn_bresp_chk.sv
rtl/host/mdn_rbuf_chk.sv
rtl/host/mdn_host_chk.sv
