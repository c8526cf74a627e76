rtl/subch/mdn_timing.sv
