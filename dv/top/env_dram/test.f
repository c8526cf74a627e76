-f rtl/pkg/pkg.f
-f dv/env/mdn_env.f
dv/top/env_dram/mdn_env_dram_tb.sv
