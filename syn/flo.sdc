# 384 MHz, ASAP7 time unit is the picosecond
set clock_period 2604
set io_max [expr {0.30 * $clock_period}]
set io_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set_input_delay -clock clk -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# the reset is not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst]
