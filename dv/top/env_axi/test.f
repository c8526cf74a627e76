-f rtl/pkg/pkg.f
-f dv/env/mdn_env.f
dv/top/env_axi/mdn_axi_mem_slave.sv
dv/top/env_axi/mdn_env_axi_tb.sv
