# Macro clock drivers after clock tree synthesis

# The macro tree of the clock tree synthesis ends in buffers that drive the 25 fF clock pins of
# up to four macros over long star wires, and the latency balancing does not see their RC delay.
# A buffer is therefore placed next to the clock pins of every macro before hold repair, which
# runs here because the unit sets SKIP_CTS_REPAIR_TIMING.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set macros [get_cells -quiet -filter "ref_name =~ fake*"]

# Collect the macro outlines with their halo
set keepout [expr {3 * $dbu}]
set outlines {}
foreach macro $macros {
  set box [[sta::sta_to_db_inst $macro] getBBox]
  lappend outlines [list [expr {[$box xMin] - $keepout}] [expr {[$box yMin] - $keepout}] \
                        [expr {[$box xMax] + $keepout}] [expr {[$box yMax] + $keepout}]]
}

proc macro_clock_free { core outlines x y } {
  if { $x < [$core xMin] || $x > [$core xMax] || $y < [$core yMin] || $y > [$core yMax] } {
    return 0
  }
  foreach outline $outlines {
    lassign $outline x0 y0 x1 y1
    if { $x > $x0 && $x < $x1 && $y > $y0 && $y < $y1 } {
      return 0
    }
  }
  return 1
}

# Find the nearest free point around a pin, in steps of 2 um
proc macro_clock_location { core outlines dbu px py } {
  for { set step 2 } { $step <= 60 } { incr step 2 } {
    foreach { dx dy } { -1 0 1 0 0 1 0 -1 -1 1 1 1 -1 -1 1 -1 } {
      set x [expr {$px + $dx * $step * $dbu}]
      set y [expr {$py + $dy * $step * $dbu}]
      if { [macro_clock_free $core $outlines $x $y] } {
        return [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
      }
    }
  }
  error "no free location for a macro clock driver near ([expr {$px / $dbu}], [expr {$py / $dbu}])"
}

# Insert one driver per macro and clock net, of the cell that clock tree synthesis used there
set count 0
foreach macro $macros {
  set groups [dict create]
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if { [get_property $pin is_clock] } {
      dict lappend groups [get_full_name [get_nets -of_objects $pin]] $pin
    }
  }
  dict for { net clock_pins } $groups {
    set clock_net [get_nets -of_objects [lindex $clock_pins 0]]
    set driver [lindex [get_pins -of_objects $clock_net -filter "direction == output"] 0]
    set cell [get_property [get_cells -of_objects $driver] ref_name]
    lassign [[sta::sta_to_db_pin [lindex $clock_pins 0]] getAvgXY] found px py
    set location [macro_clock_location $core $outlines $dbu $px $py]
    insert_buffer -buffer_cell $cell -buffer_name macro_clock_driver_$count \
      -net_name macro_clock_$count -location $location -load_pins $clock_pins
    puts "Macro clock driver $count ($cell) at $location for [llength $clock_pins] clock pins of [get_full_name $macro]"
    incr count
  }
}
puts "Inserted $count macro clock drivers."

# Legalize, then repair timing as the stage does
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the macro clock drivers: $msg"
}
source [file join [file dirname [info script]] cts_repair.tcl]
