# Clock tree timing repair with a larger buffer limit

# Repair hold as the stage does, with the buffer limit of the unit
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)

# Legalize the buffers
set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
report_metrics 4 "cts final"
