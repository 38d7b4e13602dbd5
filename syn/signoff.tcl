# LOAD
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source_step_tcl PRE SIGNOFF
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1
read_spef $::env(RESULTS_DIR)/6_final.spef

set out_dir $::env(SIGNOFF_DIR)
file mkdir $out_dir
set summary [open $out_dir/signoff.rpt w]
set failures 0

proc record {channel name value} {
  puts $channel "$name $value"
  puts "signoff: $name $value"
}

# ROUTING
# A signal net with more than one pin and no wire is left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
record $summary unrouted_nets $unrouted
if {$unrouted > 0} {
  incr failures
}

# ROUTER DRC
set drc_violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set channel [open $drc_report r]
  foreach line [split [read $channel] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_violations
    }
  }
  close $channel
} else {
  set drc_violations missing
}
record $summary drc_violations $drc_violations
if {$drc_violations ne "0"} {
  incr failures
}

# TIMING
# Recovery and removal are the late and early checks of the asynchronous path group. A corner
# without either check records it as missing, which fails.
proc async_slack {corner role} {
  set delay [expr {$role eq "recovery" ? "max" : "min"}]
  set worst missing
  foreach path_end [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner \
                      -group_path_count 1] {
    if {[$path_end check_role] eq $role} {
      set worst [sta::time_sta_ui [$path_end slack]]
    }
  }
  return $worst
}

foreach corner [sta::corners] {
  set name [$corner name]
  set setup [worst_slack -max -corner $name]
  set hold [worst_slack -min -corner $name]
  record $summary setup_slack_$name [format %.1f $setup]
  record $summary hold_slack_$name [format %.1f $hold]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }
  foreach role {recovery removal} {
    set slack [async_slack $name $role]
    if {$slack eq "missing"} {
      record $summary ${role}_slack_$name missing
      incr failures
      continue
    }
    record $summary ${role}_slack_$name [format %.1f $slack]
    if {$slack < 0} {
      incr failures
    }
  }
  report_checks -corner $name -path_delay max -group_path_count 10 -format end \
    > $out_dir/setup_$name.rpt
  report_checks -corner $name -path_delay min -group_path_count 10 -format end \
    > $out_dir/hold_$name.rpt
  report_checks -corner $name -path_delay min_max -fields {slew cap fanout} \
    > $out_dir/paths_$name.rpt
  # Every failing end with its start, so that a miss can be grouped by where it begins and ends
  set channel [open $out_dir/violators_$name.rpt w]
  foreach path_end [find_timing_paths -path_delay min_max -corner $name -slack_max 0 \
                      -group_path_count 1000000 -endpoint_path_count 1] {
    puts $channel [format "%-13s %9.1f  %s -> %s" [string map {" " _} [$path_end check_role]] \
      [get_property $path_end slack] [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  close $channel
  report_check_types -corner $name -recovery -removal -verbose > $out_dir/async_$name.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt

record $summary result [expr {$failures == 0 ? "pass" : "fail"}]
close $summary
