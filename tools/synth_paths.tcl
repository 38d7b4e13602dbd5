# SETTINGS
# Every input comes from the environment that tools.mk sets up.
set top $::env(SYNTH_TOP)
set netlist $::env(SYNTH_NETLIST)
set sdc_file $::env(SYNTH_SDC)
set libraries $::env(SYNTH_LIBS)
set to_pins $::env(PATHS_TO)
set path_count $::env(PATHS_COUNT)

# NETLIST
# The netlist is timed as written, with the wire loads of the synthesis report.
foreach library $libraries {
  read_liberty $library
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc_file

# REPORTS
report_checks -to [get_pins -hierarchical $to_pins] -path_count $path_count
report_checks -path_count 1
