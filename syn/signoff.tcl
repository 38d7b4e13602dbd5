# LOAD
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source_step_tcl PRE SIGNOFF
set_propagated_clock [all_clocks]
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
foreach corner [sta::corners] {
  set name [$corner name]
  set setup [worst_slack -max -corner $name]
  set hold [worst_slack -min -corner $name]
  record $summary setup_slack_$name [format %.1f $setup]
  record $summary hold_slack_$name [format %.1f $hold]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }
  report_checks -corner $name -path_delay max -group_path_count 10 -format end \
    > $out_dir/setup_$name.rpt
  report_checks -corner $name -path_delay min -group_path_count 10 -format end \
    > $out_dir/hold_$name.rpt
  report_checks -corner $name -path_delay min_max -fields {slew cap fanout} \
    > $out_dir/paths_$name.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt

record $summary result [expr {$failures == 0 ? "pass" : "fail"}]
close $summary
