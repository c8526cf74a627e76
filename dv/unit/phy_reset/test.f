-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/subch/phy.f
dv/unit/phy_latency/mdn_phy_tb.sv
