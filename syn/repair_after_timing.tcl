# Timing repair after global routing buffers and resizes after the flow's own
# design repair, so the nets of the buffers it inserts (hold buffers most of
# all) were never checked for slew and load, and some broke the slew limit once
# routed. Repair them here with the same margins and route the changed nets.

proc report_rule_violations {when} {
  puts "$when: [sta::max_slew_violation_count] slew,\
    [sta::max_capacitance_violation_count] cap,\
    [sta::max_fanout_violation_count] fanout violations"
}

estimate_parasitics -global_routing
report_rule_violations "before design repair"

repair_design_helper
global_route -start_incremental
detailed_placement
global_route -end_incremental \
  -congestion_report_file $::env(REPORTS_DIR)/congestion_post_repair_slew.rpt

estimate_parasitics -global_routing
report_rule_violations "after design repair"
report_worst_slack -max
report_worst_slack -min
