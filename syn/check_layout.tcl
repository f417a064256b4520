# sign-off figures of a finished layout, read from the flow's metrics and the
# final database

proc metric {stage name} {
  set handle [open $::env(LOG_DIR)/$stage.json]
  set text [read $handle]
  close $handle
  if {![regexp "\"$name\"\\s*:\\s*(\[-0-9.eE+\]+)" $text -> value]} {
    puts "layout check: FAIL (no $name in $stage.json)"
    exit 1
  }
  return $value
}

set failures {}

proc expect {name value rule} {
  set ok [expr "$value $rule"]
  puts [format "  %-30s %12s   %s" $name $value [expr {$ok ? "ok" : "FAIL"}]]
  if {!$ok} {
    lappend ::failures $name
  }
}

# nets with two or more pins and no wire
read_db $::env(RESULTS_DIR)/6_final.odb
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[lsearch -exact {SIGNAL CLOCK} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] in {"" NULL}} {
    incr unrouted
  }
}

# slacks are the worst over all corners
puts "layout $::env(DESIGN_NAME):"
expect "unrouted nets" $unrouted "== 0"
expect "router drc errors" [metric 5_2_route detailedroute__route__drc_errors] "== 0"
expect "antenna violating nets" [metric 5_2_route detailedroute__antenna__violating__nets] "== 0"
expect "setup worst slack (ps)" [metric 6_report finish__timing__setup__ws] ">= 0"
expect "hold worst slack (ps)" [metric 6_report finish__timing__hold__ws] ">= 0"
expect "instances" [metric 6_report finish__design__instance__count__stdcell] "> 0"
expect "macros" [metric 6_report finish__design__instance__count__macros] ">= 0"

if {[llength $failures] == 0} {
  puts "layout check: PASS"
} else {
  puts "layout check: FAIL ([join $failures {, }])"
}
