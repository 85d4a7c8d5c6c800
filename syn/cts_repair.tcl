# Clock tree timing repair and legalization

# Repair hold as the stage does, with the buffer limit of the unit where it sets one
estimate_parasitics -placement
if { [info exists ::env(HOLD_BUFFER_PERCENT)] } {
  repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
} else {
  repair_timing_helper
}

# Legalize the buffers
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
report_metrics 4 "cts final"
