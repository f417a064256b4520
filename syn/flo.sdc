# 384 MHz, ASAP7 time unit is the picosecond
set clock_period 2604
set io_max [expr {0.30 * $clock_period}]

# neighbouring units meet the ports with flops, so the least external delay is
# a clock-to-output
set io_min 50

# Clock tree insertion delay before the tree is built, about 120 ps at the
# fast corner and 210 ps at the slow one in the small units. The ports take a
# value near the slow corner, where input hold is tightest. The trees of the
# units with many RAM macros are far deeper (flo_om at C(4,4,4): 392 to 712 ps
# at WC and 230 to 421 ps at BC), and one latency cannot follow both corners,
# so the layout times the ports against the unit's own tree once it is built
# (syn/port_clock.tcl).
set clock_latency 180

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_latency $clock_latency [get_clocks clk]

# the ports face flops of neighbouring units on the same clock tree, so their
# clock is a virtual one that arrives as late as the tree
create_clock -name clk_io -period $clock_period
set_clock_latency -source $clock_latency [get_clocks clk_io]

# hold sees skew but no jitter
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set_input_delay -clock clk_io -max $io_max [all_inputs -no_clocks]
set_input_delay -clock clk_io -min $io_min [all_inputs -no_clocks]
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]

# The egress scheduler's dequeue reaches the output module's tag queues without
# a register, so the two units share one cycle at these ports. The scheduler
# gets a port share for its path from its inputs, and the output module the
# rest of the cycle.
set deq_valid [expr {2 * $io_max}]
set deq_ports {deq_vld* deq_class* deq_drop*}
set_input_delay -clock clk_io -max $deq_valid [get_ports -quiet -filter "direction == input" $deq_ports]
set_output_delay -clock clk_io -max [expr {$clock_period - $deq_valid}] [get_ports -quiet -filter "direction == output" $deq_ports]

# The reset net has no buffers until placement repairs it, so it is cut here to
# keep one unbuffered net from driving synthesis and placement. The layout
# removes this exception before clock tree synthesis.
set_false_path -from [get_ports rst]
