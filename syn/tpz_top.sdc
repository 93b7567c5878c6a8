# tpz_top timing constraints, one clock at 2,600 ps (ASAP7 works in ps)

set clock_period 2600

# External logic is given a fifth of the period on either side of every port
set io_max [expr {$clock_period * 0.2}]
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
