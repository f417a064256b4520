# figures of a finished layout at every corner, printed one per line for the
# layout report check

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {SIGNAL CLOCK} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] in {"" NULL}} {
    incr unrouted
  }
}

set macros 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore]} {
    incr cells
  }
}

puts "figure design [[ord::get_db_block] getName]"
puts "figure signal_nets $signal_nets"
puts "figure unrouted_nets $unrouted"
puts "figure core_cells $cells"
puts "figure macros $macros"

# worst slack of each corner, setup and hold
foreach corner $::env(CORNERS) {
  puts "figure setup_ws.$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts "figure hold_ws.$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# clock arrival at the registers, for the record
foreach corner $::env(CORNERS) {
  puts "latency $corner"
  report_clock_latency -clock clk -corner $corner -include_internal_latency
}

# worst path of each kind, for the record
foreach corner $::env(CORNERS) {
  puts "paths $corner"
  report_checks -path_delay min_max -corner $corner -format end
}
puts "figure end 1"
