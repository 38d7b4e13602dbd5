# SETTINGS
# Every input comes from the environment that tools.mk sets up.
set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT_DIR)
set file_list $::env(SYNTH_FILE_LIST)
set sdc_file $::env(SYNTH_SDC)
set params $::env(SYNTH_PARAMS)
set libraries $::env(SYNTH_LIBS)
set dont_use $::env(SYNTH_DONT_USE)
set tie_high $::env(SYNTH_TIE_HIGH)
set tie_low $::env(SYNTH_TIE_LOW)
set memory_max_bits $::env(SYNTH_MEMORY_MAX_BITS)
set threads $::env(SYNTH_THREADS)
set keep_modules [expr {[info exists ::env(SYNTH_KEEP)] ? $::env(SYNTH_KEEP) : ""}]

proc read_file_list {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

# LIBRARIES
# The standard cells come first because the first library sets the time unit (ps).
foreach library $libraries {
  read_liberty $library
}
set_dont_use $dont_use
set_tie_cells -per_port -high $tie_high -low $tie_low
set_memory_limit $memory_max_bits
set_thread_count $threads

# DESIGN
# Repeated units named in SYNTH_KEEP are built once with their own ports, which keeps the memory of
# a whole-build run within the machine.
if {$keep_modules ne ""} {
  set_keep_hierarchy -ports {*}$keep_modules
}
set parameter_args {}
foreach assignment $params {
  lappend parameter_args -parameter $assignment
}
read_rtl -top $top -ignore_assertions {*}$parameter_args {*}[read_file_list $file_list]

# A register must never hold its complement, so the equivalence check can pair registers.
set_design_rules -same_polarity
read_sdc $sdc_file

# BUILD
synthesize -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/area.rpt
report_design_area >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max > $out_dir/timing.rpt
report_tns -max >> $out_dir/timing.rpt
report_checks -path_count 200 -format end >> $out_dir/timing.rpt
report_checks -path_count 20 > $out_dir/paths.rpt
# Every failing endpoint, so the count is not capped by the list above
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/violators.rpt
report_checks -path_count 600 -slack_max 0 > $out_dir/failing_paths.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# NETLIST
write_netlist $out_dir/$top.v
