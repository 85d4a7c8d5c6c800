# Static timing of a synthesized netlist at one corner
foreach lib $::env(LIB_FILES) { read_liberty $lib }
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
report_checks -path_delay max -format summary -group_path_count 10
report_checks -path_delay max
report_checks -path_delay min
puts "setup_wns [sta::worst_slack_cmd max]"
puts "hold_wns [sta::worst_slack_cmd min]"
