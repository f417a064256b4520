# settings come from the environment, as tools/flow.mk sets them

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# file lists, nested, with +incdir+
set sources {}
set include_dirs {}

proc add_list {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  regsub -all -line {(//|#).*$} $text "" text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      add_list [lindex $words $index]
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne "" && [lsearch -exact $::include_dirs $dir] < 0} {
          lappend ::include_dirs $dir
        }
      }
    } elseif {[lsearch -exact $::sources $word] < 0} {
      lappend ::sources $word
    }
  }
}

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
file mkdir $out

foreach list $::env(SYN_LISTS) {
  add_list $list
}

set_thread_count [env_or SYN_THREADS 4]

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set dont_use [env_or SYN_DONT_USE ""]
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

set options {}
foreach dir $include_dirs {
  lappend options -include $dir
}
foreach param [env_or SYN_PARAMS ""] {
  lappend options -parameter $param
}

# the macros are Liberty cells here, so their simulation models stay out
set macros [env_or SYN_MACROS ""]
set rtl {}
foreach source $sources {
  if {[lsearch -exact $macros [file rootname [file tail $source]]] < 0} {
    lappend rtl $source
  }
}

# a register must keep its polarity for the equivalence check
set_design_rules -same_polarity

# units timed from their own models one level down
foreach box [env_or SYN_BLACKBOX ""] {
  lappend options -blackbox $box
}

read_rtl -top $top {*}$options $rtl
link_design $top
read_sdc $::env(SYN_SDC)
synthesize -stages $out/stages

write_netlist $out/$top.v
report_cell_usage

# The timer sees the netlist without the buffers left to layout and without
# the estimate's wire model, so its slack can be hundreds of picoseconds off
# the estimate that FLOW-040 gives. The log shows the estimate instead.
report_estimate -path_count 1
