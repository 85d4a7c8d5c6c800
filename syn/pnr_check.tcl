# Routing and timing checks of a routed unit
foreach lib $::env(LIB_FILES) { read_liberty $lib }
read_db $::env(ODB)
read_sdc $::env(SDC)
set block [ord::get_db_block]
set report [open $::env(REPORT) w]

# Count signal and clock nets with two or more pins and no wire
if { $::env(CHECK) eq "route" } {
  set unrouted 0
  set nets 0
  foreach net [$block getNets] {
    if { [$net getSigType] ni {SIGNAL CLOCK} } { continue }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if { $pins < 2 } { continue }
    incr nets
    if { [$net getWire] eq "NULL" } {
      incr unrouted
      if { $unrouted <= 10 } { puts "unrouted net [$net getName]" }
    }
  }
  puts $report "section route"
  puts $report "signal_nets $nets"
  puts $report "unrouted_nets $unrouted"

  # Count logic cells and macros, leaving out fill and tap cells
  set cells 0
  set macros 0
  foreach inst [$block getInsts] {
    set type [[$inst getMaster] getType]
    if { $type eq "BLOCK" } {
      incr macros
    } elseif { ![regexp {SPACER|WELLTAP|ENDCAP|ANTENNA} $type] } {
      incr cells
    }
  }
  puts $report "cells $cells"
  puts $report "macros $macros"
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  puts $report "core_area_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]"

  # Find ports that lack a minimum or a maximum external delay
  set written $::env(SPEF).sdc
  write_sdc -no_timestamp $written
  set file [open $written]
  set delays {}
  foreach line [split [read $file] "\n"] {
    if { [regexp {^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$} $line -> dir kind port] } {
      dict set delays "$dir $kind $port" 1
    }
  }
  close $file
  set missing 0
  foreach {dir ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach object $ports {
      set port [get_full_name $object]
      foreach kind {min max} {
        if { ![dict exists $delays "$dir $kind $port"] } {
          incr missing
          puts "no $kind $dir delay on $port"
        }
      }
    }
  }
  puts $report "ports [llength [get_ports *]]"
  puts $report "port_delays_missing $missing"

  # Extract once for both corners
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(SPEF)
  puts $report "end route"
  close $report
  exit
}

# Time one corner with the extracted parasitics
read_spef $::env(SPEF)
set_propagated_clock [all_clocks]
puts $report "section time $::env(CORNER)"
puts $report "setup_wns [sta::worst_slack_cmd max]"
puts $report "hold_wns [sta::worst_slack_cmd min]"
puts $report "setup_tns [sta::total_negative_slack_cmd max]"
puts $report "hold_tns [sta::total_negative_slack_cmd min]"
puts $report "end time"
close $report
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay min -group_path_count 5 -format end
report_checks -path_delay max -fields {slew cap fanout}
report_checks -path_delay min
