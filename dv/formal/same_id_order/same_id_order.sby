[tasks]
bmc : slots8 default
bmc4 : bmc slots4
prove : slots8
prove4 : prove slots4

[options]
bmc: mode bmc
bmc: depth 10
bmc4: depth 11
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
slots8: read_slang -DMDN_FORMAL_SIZE -DSYNTHESIS mdn_pkg.sv mdn_host_pkg.sv mdn_ram_1r1w.sv mdn_rbuf_arb.sv mdn_rbuf.sv mdn_same_id_order_fv.sv --top mdn_same_id_order_fv
slots4: read_slang -G SLOTS=4 -DMDN_FORMAL_SIZE -DSYNTHESIS mdn_pkg.sv mdn_host_pkg.sv mdn_ram_1r1w.sv mdn_rbuf_arb.sv mdn_rbuf.sv mdn_same_id_order_fv.sv --top mdn_same_id_order_fv
prep -top mdn_same_id_order_fv
flatten
memory_map
opt -full
splitcells
splitnets -driver
opt_clean -purge
opt -full

[files]
../../../rtl/pkg/mdn_pkg.sv
../../../rtl/host/mdn_host_pkg.sv
../../../rtl/common/mdn_ram_1r1w.sv
../../../rtl/host/mdn_rbuf_arb.sv
../../../rtl/host/mdn_rbuf.sv
mdn_same_id_order_fv.sv
