-f rtl/pkg/pkg.f
-f rtl/mdn.f
-f dv/env/mdn_env.f
dv/env/mdn_tb_harness.sv
dv/top/top_read_drained_line/mdn_top_read_drained_line_tb.sv
