# Times are in picoseconds and loads in femtofarads, the units of the ASAP7 libraries.

# CLOCK
set clock_period 2600
create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]
set_clock_transition 20 [get_clocks core_clk]

# PORT BUDGETS
# tt_top is told from a unit laid out alone by its reset synchronizer. Its ports face other blocks
# and leave 30% of the period to the logic outside. A unit shares each interface with the unit on
# its other side, so each side gets half of the period, and a path from a flop of one unit into a
# flop of the next meets the clock when both layouts meet it. The minimum delays stand for a
# neighbour flop with no logic after it, which is what the hold checks at the fast corner must
# survive.
set top_level [expr {[llength [get_cells -quiet u_reset_sync*]] > 0}]
set port_share [expr {$top_level ? 0.30 : 0.50}]
set input_max [expr {$port_share * $clock_period}]
set input_min 40
set output_max [expr {$port_share * $clock_period}]
set output_min 0

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

# PORT CLOCK
# Layout counts the port delays from the arrival of clk_i at one register of the block, which the
# tree reaches at each corner's own latency, so a port is timed like a path between two flops of
# this tree. Against the ideal edge every input would lose the whole tree delay in hold, and a
# virtual clock given the tree's latency has one value for both corners, which cost thousands of
# hold buffers on ports. The SRAM macros are passed over because their clock pins sit on branches
# of their own. Synthesis has no tree, and there the delays refer to a virtual clock of the period.
if {[llength [info commands ord::get_db]] > 0} {
  set register_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![string match fake* [get_property [$pin instance] ref_name]]} {
      lappend register_clocks [get_full_name $pin]
    }
  }
  set port_clock core_clk
  set port_reference [list -reference_pin [get_pins [lindex [lsort $register_clocks] 0]]]
} else {
  create_clock -name core_clk_io -period $clock_period
  set_clock_uncertainty -setup 50 [get_clocks core_clk_io]
  set_clock_uncertainty -hold 20 [get_clocks core_clk_io]
  set port_clock core_clk_io
  set port_reference {}
}

set_input_delay -clock $port_clock {*}$port_reference -max $input_max $data_inputs
set_input_delay -clock $port_clock {*}$port_reference -min $input_min $data_inputs
set_output_delay -clock $port_clock {*}$port_reference -max $output_max [all_outputs]
set_output_delay -clock $port_clock {*}$port_reference -min $output_min [all_outputs]

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# RESET
# In tt_top, rst_ni reaches only the asynchronous clear of the reset synchronizer, whose release is
# retimed to clk_i, so its own arrival has no timing relation to the clock. In a unit, rst_ni is
# that synchronized reset, launched by a flop of the same tree, and it is timed to every recovery
# and removal check it reaches. Its delays are the clock-to-output of the synchronizer flop
# (DFFASRHQNx1_ASAP7_75t_R, CLK to QN), 130 ps in the slow library at a 20 ps clock slew and 5.76 fF,
# and 36 ps in the fast one at 5 ps and 0.72 fF.
set reset_max 130
set reset_min 36

if {$top_level} {
  set_false_path -from [get_ports rst_ni]
} else {
  set_input_delay -clock $port_clock {*}$port_reference -max $reset_max [get_ports rst_ni]
  set_input_delay -clock $port_clock {*}$port_reference -min $reset_min [get_ports rst_ni]
}
