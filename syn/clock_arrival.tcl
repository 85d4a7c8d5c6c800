# Clock arrival at macros and flip-flops
foreach lib $::env(LIB_FILES) { read_liberty $lib }
read_db $::env(ODB)
read_sdc $::env(SDC)
source $::env(SET_RC_TCL)

# Propagate the clocks first, because the estimate leaves out the wires of ideal clock nets
set_propagated_clock [all_clocks]
estimate_parasitics -placement

# Collect the clock pins of the macros and the flip-flops
set macro_pins {}
foreach macro [get_cells -quiet -filter "ref_name =~ fake*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if { [get_property $pin is_clock] } { lappend macro_pins $pin }
  }
}
set flop_pins {}
foreach pin [all_registers -clock_pins] {
  if { ![string match fake* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend flop_pins $pin
  }
}

# Report the earliest and latest rising arrival of each group
proc arrival_range { pins kind } {
  set low 1e9
  set high -1e9
  set low_pin ""
  set high_pin ""
  set missing 0
  foreach pin $pins {
    set arrival [get_property $pin arrival_${kind}_rise]
    if { $arrival eq "" } {
      incr missing
      continue
    }
    if { $arrival < $low } { set low $arrival; set low_pin [get_full_name $pin] }
    if { $arrival > $high } { set high $arrival; set high_pin [get_full_name $pin] }
  }
  return [list $low $high $low_pin $high_pin $missing]
}

puts "corner $::env(CORNER) macro_clock_pins [llength $macro_pins] flop_clock_pins [llength $flop_pins]"
set ranges [dict create]
foreach {name pins} [list macro $macro_pins flop $flop_pins] {
  if { [llength $pins] == 0 } { continue }
  lassign [arrival_range $pins max] low high low_pin high_pin missing
  if { $missing > 0 } { puts "no_arrival $::env(CORNER) $name $missing" }
  dict set ranges $name [list $low $high]
  puts [format "arrival %s %s %.1f to %.1f ps (earliest %s, latest %s)" \
          $::env(CORNER) $name $low $high $low_pin $high_pin]
}

# Report how far the latest macro clock pin trails the earliest flip-flop
if { [dict exists $ranges macro] && [dict exists $ranges flop] } {
  puts [format "macro_lag %s %.1f ps" $::env(CORNER) \
          [expr {[lindex [dict get $ranges macro] 1] - [lindex [dict get $ranges flop] 0]}]]
}
puts [format "slack %s setup %.1f hold %.1f ps" $::env(CORNER) \
        [expr {[sta::worst_slack_cmd max] * 1e12}] [expr {[sta::worst_slack_cmd min] * 1e12}]]
