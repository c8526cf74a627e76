-f rtl/pkg/pkg.f
-f rtl/mdn.f
-f dv/env/mdn_env.f
dv/env/mdn_tb_harness.sv
dv/top/top_init_sequence/mdn_top_init_sequence_tb.sv
