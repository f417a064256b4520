# timing model of one synthesized unit, for the top level where the unit is a
# black box; settings come from the environment, as the make include sets them

foreach lef $::env(MODEL_LEFS) {
  read_lef $lef
}
foreach lib $::env(MODEL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(MODEL_NETLIST)
link_design $::env(MODEL_TOP)
read_sdc $::env(MODEL_SDC)
set_dont_use $::env(MODEL_DONT_USE)

# Synthesis leaves the buffering of nets with many loads to layout. Repair the
# slew, load and fanout limits first, with no wires yet, or the model carries
# slews of nanoseconds that the layout never sees.
repair_design -pre_placement

# The top level gives its own clock latency to the model's clock pin, so the
# model is written without it to avoid counting the latency twice.
set_clock_latency 0 [get_clocks clk]

report_checks -path_delay max -format end
write_timing_model -library_name $::env(MODEL_TOP)_model -cell_name $::env(MODEL_TOP) $::env(MODEL_OUT)
