-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/host/host.f
dv/unit/host_basic/mdn_host_tb_pkg.sv
dv/unit/host_basic/tb.sv
