rtl/subch/mdn_phy_port.sv
rtl/subch/mdn_phy_port_chk.sv
