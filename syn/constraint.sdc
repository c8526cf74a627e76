set clk_period 1667
set io_max [expr {$clk_period * 0.3}]
set io_min 20

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# resets are asynchronous assertions released through reset synchronizers
set_false_path -from [get_ports {rst_n}]
