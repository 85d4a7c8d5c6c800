# Hold budget of a path between two units at BC
set root [file normalize [file join [file dirname [info script]] ../..]]
set libs [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_FF_nldm_2111*.lib.gz \
              $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
              $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib]
foreach lib [lsort -unique $libs] { read_liberty $lib }
set sdc [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : [file join $root syn/constraint.sdc]}]

# Time the path of one design and print its hold slack
proc hold_slack { design from to } {
  global root sdc
  read_verilog [file join $root syn/hold_budget/hold_budget.v]
  link_design $design
  if { $design eq "itz_hold_top" } {
    create_clock -name core_clock -period 2353 [get_ports clk]
    set_clock_uncertainty 50 [get_clocks core_clock]
  } else {
    set ::env(DESIGN_NAME) $design
    read_sdc $sdc
  }
  set from [eval $from]
  set to [eval $to]
  sta::redirect_string_begin
  report_checks -path_delay min -from $from -to $to -digits 1
  set text [sta::redirect_string_end]
  puts $text
  if { ![regexp {(-?[0-9.]+)\s+slack} $text -> slack] } {
    error "no hold path from [get_full_name $from] to [get_full_name $to]"
  }
  puts "hold slack $design [get_full_name $from] to [get_full_name $to]: $slack ps"
}

# Check the stitched path, then each side against its port budget
puts "SDC $sdc"
hold_slack itz_hold_top {get_pins u_meas/post_valid_reg/CLK} {get_pins u_trk_sched/post_reg/D}
hold_slack itz_hold_send {get_pins post_valid_reg/CLK} {get_ports epoch_post_valid}
hold_slack itz_hold_receive {get_ports epoch_post_valid} {get_pins post_reg/D}
