[tasks]
prove default
cover default
bmc

[options]
bmc: mode bmc
bmc: depth 60
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc bitwuzla
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DMDN_FORMAL_SIZE mdn_pkg.sv mdn_sched_pkg.sv mdn_cmdq.sv mdn_sched_mode.sv mdn_sched_pick.sv mdn_sched_grant.sv mdn_sched.sv mdn_timing.sv mdn_drain_progress_fv.sv --top mdn_drain_progress_fv
prep -top mdn_drain_progress_fv

[files]
../../../rtl/pkg/mdn_pkg.sv
../../../rtl/subch/mdn_sched_pkg.sv
../../../rtl/subch/mdn_cmdq.sv
../../../rtl/subch/mdn_sched_mode.sv
../../../rtl/subch/mdn_sched_pick.sv
../../../rtl/subch/mdn_sched_grant.sv
../../../rtl/subch/mdn_sched.sv
../../../rtl/subch/mdn_timing.sv
mdn_drain_progress_fv.sv
