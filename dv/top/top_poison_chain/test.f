-f rtl/pkg/pkg.f
-f rtl/mdn.f
-f dv/env/mdn_env.f
dv/env/mdn_tb_harness.sv
dv/top/top_poison_chain/mdn_top_poison_chain_tb.sv
