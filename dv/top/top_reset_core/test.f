-f rtl/pkg/pkg.f
-f rtl/mdn.f
-f dv/env/mdn_env.f
dv/env/mdn_tb_harness.sv
dv/top/top_reset_core/mdn_top_reset_core_tb.sv
