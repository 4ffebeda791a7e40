# Times in ps, as in the ASAP7 libraries.
set clock_period 2353
set input_max [expr {0.40 * $clock_period}]
set output_max [expr {0.40 * $clock_period}]

# HOLD BUDGET
# The engine is laid out in pieces, so no hold check sees a path between two
# of them. Every output must hold its data for hold_budget after the edge, and
# every input assumes exactly that of its sender, so the two checks compose.
# Both are taken from the edge at the piece's own clk_i, so once the pieces
# are joined, skew between their clock pins comes out of their hold slack.
set hold_budget 60
set input_min $hold_budget
set output_min [expr {-$hold_budget}]

# CLOCK
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORTS
# A piece of the engine laid out alone may have no reset input.
set reset_port [get_ports -quiet rst_ni]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
if {[llength $reset_port] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
}
set_input_delay -clock clk_i -max $input_max $data_inputs
set_input_delay -clock clk_i -min $input_min $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# RESET
# False path before placement, because the reset net is not buffered until
# then and its timing says nothing. Layout takes the false path back once the
# reset net is buffered (syn/pf_time_reset.tcl, before the clock tree).
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk_i -max $input_max $reset_port
  set_input_delay -clock clk_i -min $input_min $reset_port
  if {![info exists ::env(PF_RESET_TIMED)]} {
    set_false_path -from $reset_port
  }
}
