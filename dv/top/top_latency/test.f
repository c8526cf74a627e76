-f rtl/pkg/pkg.f
-f rtl/mdn.f
-f dv/env/mdn_env.f
dv/env/mdn_tb_harness.sv
dv/top/top_latency/mdn_top_latency_tb.sv
