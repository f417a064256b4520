# The ports face flops of neighbouring units on the same balanced clock tree,
# so once this unit's tree is built their delays count from the clock's arrival
# at one of its own flops, at each corner. The virtual clock of the SDC has one
# latency for all corners, while the tree of a macro unit reaches its flops
# some 400 ps later at the slow corner than at the fast one.

# port budgets, read from the SDC beside this script without running it; the
# flow hides SDC_FILE from this step
set budgets [interp create]
$budgets eval {proc unknown {args} {return ""}}
$budgets eval [list source [file join [file dirname [file normalize [info script]]] flo.sdc]]
foreach name {io_max io_min deq_valid deq_ports clock_period} {
  set $name [$budgets eval [list set $name]]
}
interp delete $budgets

# the flop with the middle arrival at the slow corner
set arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival]} {
    lappend arrivals [list $arrival $pin]
  }
}
set arrivals [lsort -real -index 0 $arrivals]
lassign [lindex $arrivals [expr {[llength $arrivals] / 2}]] middle reference
puts "port clock: [get_full_name $reference] at $middle of [llength $arrivals] flops from [lindex $arrivals 0 0] to [lindex $arrivals end 0]"

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
unset_input_delay -clock clk_io $inputs
unset_output_delay -clock clk_io $outputs

set port_clock [list -clock clk -reference_pin $reference]
set_input_delay {*}$port_clock -max $io_max $inputs
set_input_delay {*}$port_clock -min $io_min $inputs
set_output_delay {*}$port_clock -max $io_max $outputs
set_output_delay {*}$port_clock -min $io_min $outputs

# The dequeue keeps the split of the cycle between flo_egress and flo_om that
# the SDC gives it, because it crosses both units without a register.
set_input_delay {*}$port_clock -max $deq_valid [get_ports -quiet -filter "direction == input" $deq_ports]
set_output_delay {*}$port_clock -max [expr {$clock_period - $deq_valid}] [get_ports -quiet -filter "direction == output" $deq_ports]
