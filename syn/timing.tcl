# pre-placement timing of the synthesized netlist at the slow corner, data pins only
foreach lib [split $::env(TIMING_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(TIMING_SDC)

report_checks -path_delay max -group_path_count 5 -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
