# LOAD
# HOLD_STEP names the saved step to time, by default the clock tree before any hold repair.
source $::env(SCRIPTS_DIR)/load.tcl
set step [expr {[info exists ::env(HOLD_STEP)] ? $::env(HOLD_STEP) : "4_cts"}]
load_design $step.odb $step.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set out_dir $::env(HOLD_DIR)
file mkdir $out_dir
set summary [open $out_dir/hold_paths.rpt w]

# Repair pads every end below the margin of the flow, so that is the limit counted here.
set limit [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]

proc pin_kind {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set cell [get_property [$pin instance] ref_name]
  if {[string match fake* $cell]} {
    return macro
  }
  return register
}

# Bus and array indices are dropped, so one line stands for a whole register or port.
proc pin_group {pin} {
  set name [get_full_name $pin]
  regsub -all {\[[0-9]+\]} $name {} name
  regsub -all {_[0-9]+_} $name {_} name
  return $name
}

# CLOCKS
report_clock_properties
foreach corner [sta::corners] {
  puts "clock skew at [$corner name]"
  report_clock_skew -hold -corner [$corner name]
}

# PATHS BY KIND AND GROUP
foreach corner [sta::corners] {
  set name [$corner name]
  set ends [find_timing_paths -path_delay min -corner $name -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max $limit]
  array unset kinds
  array unset groups
  foreach path_end $ends {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set slack [get_property $path_end slack]
    set kind "[pin_kind $start] -> [pin_kind $end]"
    set group "[pin_group $start] -> [pin_group $end]"
    foreach {table key} [list kinds $kind groups $group] {
      if {![info exists ${table}($key)]} {
        set ${table}($key) [list 0 0.0 $slack]
      }
      lassign [set ${table}($key)] count deficit worst
      set ${table}($key) [list [expr {$count + 1}] [expr {$deficit + $limit - $slack}] \
        [expr {min($worst, $slack)}]]
    }
  }
  puts $summary "corner $name: [llength $ends] ends below $limit ps"
  puts $summary [format "%-28s %8s %12s %10s" kind ends deficit worst]
  foreach key [lsort [array names kinds]] {
    lassign $kinds($key) count deficit worst
    puts $summary [format "%-28s %8d %12.0f %10.1f" $key $count $deficit $worst]
  }
  set ranked {}
  foreach key [array names groups] {
    lappend ranked [list $key {*}$groups($key)]
  }
  puts $summary [format "%-90s %8s %12s %10s" group ends deficit worst]
  foreach row [lrange [lsort -real -decreasing -index 2 $ranked] 0 29] {
    lassign $row key count deficit worst
    puts $summary [format "%-90s %8d %12.0f %10.1f" $key $count $deficit $worst]
  }
  puts $summary ""
}
close $summary
