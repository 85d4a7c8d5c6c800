# Clock balance of the sub-modules in a unit top after clock tree synthesis

# Clock tree synthesis balances the registers of the top against the macro clock pins plus the
# average insertion delay of the macros, so a sub-module with a deep clock tree clocks its own
# registers up to about 200 ps after those of the top and of the other sub-modules. Delay buffers
# are therefore added in front of every other macro clock pin and of the register tree, until each
# sub-module reaches its registers, and the top its own, at the latest of these times. Hold repair
# then runs here, because the unit top sets SKIP_CTS_REPAIR_TIMING.

set tolerance 10
set chain_limit 60

# Read the insertion delay of a sub-module from its slow-corner model
proc abstract_insertion { lib_file } {
  set file [open $lib_file]
  set text [read $file]
  close $file
  if { ![regexp {timing_type : max_clock_tree_path;\s*cell_rise\(scalar\) \{\s*values\("([-0-9.]+)"\)} \
           $text -> rise] } {
    error "no max_clock_tree_path in $lib_file"
  }
  return $rise
}

proc clock_arrival { pin } {
  return [get_property $pin arrival_max_rise]
}

# Find the clock pin of every sub-module instance and the time its registers see the clock
set sinks {}
foreach stem $::env(ABSTRACTS) {
  set module [file tail $stem]
  set insertion [abstract_insertion ${stem}_WC.lib]
  foreach cell [get_cells -quiet -filter "ref_name == $module"] {
    foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
      if { [get_property $pin is_clock] } {
        lappend sinks [list $pin $insertion]
      }
    }
  }
}

# Find the root of the register tree and the mean clock arrival at the registers
set roots [get_cells -quiet clkbuf_regs_0_*]
if { [llength $roots] != 1 } {
  error "expected one register tree root, found [llength $roots]"
}
set root_input [get_pins -of_objects $roots -filter "direction == input"]
set buffer_cell [get_property $roots ref_name]
proc register_arrival { } {
  set flops [get_cells -quiet -filter "ref_name =~ DFF*" [all_registers -cells -edge_triggered]]
  set sum 0.0
  set count 0
  foreach pin [get_pins -of_objects $flops -filter "direction == input"] {
    if { [get_property $pin is_clock] } {
      set sum [expr {$sum + [clock_arrival $pin]}]
      incr count
    }
  }
  return [expr {$sum / $count}]
}

# Take the latest of the sub-module registers and the top registers as the target
estimate_parasitics -placement
set target [register_arrival]
foreach sink $sinks {
  lassign $sink pin insertion
  set target [expr {max($target, [clock_arrival $pin] + $insertion)}]
}
puts [format "Clock target %.1f ps at the registers of the top and the sub-modules" $target]

# Add delay buffers in front of one load pin until its time reaches the target
proc delay_to_target { name load_pin offset target buffer_cell chain_limit tolerance } {
  set count 0
  while { [clock_arrival $load_pin] + $offset < $target - $tolerance } {
    if { $count == $chain_limit } {
      error "$name still early after $count delay buffers"
    }
    set net [get_nets -of_objects $load_pin]
    set driver [lindex [get_pins -of_objects $net -filter "direction == output"] 0]
    lassign [[sta::sta_to_db_pin $driver] getAvgXY] found x y
    set dbu [[ord::get_db_block] getDbUnitsPerMicron]
    set index $::clock_delay_count
    insert_buffer -buffer_cell $buffer_cell -load_pins $load_pin \
      -buffer_name clock_delay_$index -net_name clock_delay_$index \
      -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]
    incr ::clock_delay_count
    estimate_parasitics -placement
    incr count
  }
  puts [format "%s: %d delay buffers, registers at %.1f ps" $name $count \
          [expr {[clock_arrival $load_pin] + $offset}]]
}

set ::clock_delay_count 0
set register_offset [expr {[register_arrival] - [clock_arrival $root_input]}]
delay_to_target "register tree" $root_input $register_offset $target $buffer_cell $chain_limit $tolerance
foreach sink $sinks {
  lassign $sink pin insertion
  delay_to_target [get_full_name $pin] $pin $insertion $target $buffer_cell $chain_limit $tolerance
}

# Legalize, then repair timing as the stage does
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the clock balance: $msg"
}
source [file join [file dirname [info script]] cts_repair.tcl]
