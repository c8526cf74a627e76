[tasks]
induction unit default
bmc unit plain
prove unit plain
cover unit plain
sys_bmc sys
sys_cover sys

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
induction: mode prove
induction: depth 3
cover: mode cover
cover: depth 24
sys_bmc: mode bmc
sys_bmc: depth 12
sys_cover: mode cover
sys_cover: depth 12

[engines]
bmc: abc bmc3
prove: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla
sys: smtbmc bitwuzla

[script]
induction: read_slang -DMDN_FORMAL_SIZE -DMDN_TIMING_INDUCTION mdn_pkg.sv mdn_timing.sv mdn_cmd_checker.sv mdn_cmd_timing_inv.sv mdn_cmd_timing_fv.sv --top mdn_cmd_timing_fv
plain: read_slang -DMDN_FORMAL_SIZE mdn_pkg.sv mdn_timing.sv mdn_cmd_checker.sv mdn_cmd_timing_fv.sv --top mdn_cmd_timing_fv
unit: prep -top mdn_cmd_timing_fv
sys: read_slang -DMDN_FORMAL_SIZE mdn_pkg.sv mdn_sched_pkg.sv mdn_cmdq.sv mdn_sched_mode.sv mdn_sched_pick.sv mdn_sched_grant.sv mdn_sched.sv mdn_phy_port.sv mdn_timing.sv mdn_cmd_checker.sv mdn_cmd_timing_sys_fv.sv --top mdn_cmd_timing_sys_fv
sys: prep -top mdn_cmd_timing_sys_fv

[files]
../../../rtl/pkg/mdn_pkg.sv
../../../rtl/subch/mdn_timing.sv
../../common/mdn_cmd_checker.sv
mdn_cmd_timing_fv.sv
mdn_cmd_timing_inv.sv
sys: ../../../rtl/subch/mdn_sched_pkg.sv
sys: ../../../rtl/subch/mdn_cmdq.sv
sys: ../../../rtl/subch/mdn_sched_mode.sv
sys: ../../../rtl/subch/mdn_sched_pick.sv
sys: ../../../rtl/subch/mdn_sched_grant.sv
sys: ../../../rtl/subch/mdn_sched.sv
sys: ../../../rtl/subch/mdn_phy_port.sv
sys: mdn_cmd_timing_sys_fv.sv
