rtl/common/mdn_sync.sv
rtl/common/mdn_reset_sync.sv
rtl/common/mdn_clock_gate.sv
rtl/common/mdn_ram_1r1w.sv
rtl/common/sim/fakeregfile_32x46.sv
rtl/common/sim/fakeregfile_64x64.sv
rtl/common/sim/fakeregfile_128x64.sv
