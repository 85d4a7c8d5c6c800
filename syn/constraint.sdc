# Core clock at 425 MHz (ASAP7 units are picoseconds)
current_design $::env(DESIGN_NAME)

set clk_period 2353
create_clock -name core_clock -period $clk_period [get_ports clk]
set clk_uncertainty 50
set_clock_uncertainty $clk_uncertainty [get_clocks core_clock]

# Pick the clock pin that the port delays refer to
# The flip-flops that drive the inputs and capture the outputs of a unit sit in
# the neighbouring units on the same clock tree, so they see the clock at the
# same insertion delay as the flip-flops inside. Every port delay is therefore
# given against the clock pin of one flip-flop of the unit, which carries the
# propagated latency after clock tree synthesis (0 while the clock is ideal).
# Against the clk port the delays left out that latency (about 110 ps at WC),
# and hold repair at the inputs of itz_sync ran out of buffers.
set flops [get_cells -quiet -filter "ref_name =~ DFF*" [all_registers -cells -edge_triggered]]
set clock_pins [list]
foreach pin [get_pins -quiet -of_objects $flops -filter "direction == input"] {
  if { [get_property $pin is_clock] } {
    lappend clock_pins [get_full_name $pin]
  }
}
set clock_pins [lsort $clock_pins]
if { [llength $clock_pins] == 0 } {
  error "no flip-flop clock pin for the port delays"
}
set reference [list -reference_pin [get_pins [lindex $clock_pins 0]]]

# Set port delays, separate minimum and maximum
# The minimum delays give the whole hold margin of a path between two units to the receiving
# unit, so the two budgets add up to the stitched path. An input may change 27 ps after the
# clock, the fastest clock-to-Q of a driver at BC with no logic after it (DFFHQNx1, 27.1 ps at an
# ideal clock edge with no load, 32.2 ps at the first point of its table, 218 ps for the RAM and
# register file macros). An output must then hold for those 27 ps and no longer, and the hold
# check of an output port subtracts the clock uncertainty, which is therefore added back.
set hold_input_delay 27
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock {*}$reference $data_inputs
set_input_delay -min $hold_input_delay -clock core_clock {*}$reference $data_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock {*}$reference [all_outputs]
set_output_delay -min [expr {$clk_uncertainty - $hold_input_delay}] -clock core_clock {*}$reference [all_outputs]

# The time mark input is asynchronous and enters through the synchronizer
# (only itz_meas and the top have it)
set time_mark [get_ports -quiet time_mark]
if { [llength $time_mark] > 0 } {
  set_false_path -from $time_mark
}
