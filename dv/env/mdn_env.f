dv/env/mdn_env_if.sv
dv/env/mdn_dv_pkg.sv
dv/env/mdn_dram_model.sv
dv/env/mdn_axi_bfm.sv
dv/env/mdn_apb_bfm.sv
dv/env/mdn_ref_model.sv
