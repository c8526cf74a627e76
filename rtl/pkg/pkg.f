rtl/pkg/mdn_pkg.sv
