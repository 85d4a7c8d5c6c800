# Macro clock tree without latency padding

# Clock tree synthesis gives the macro clock pins a tree of their own and pads its root with delay
# buffers until its latency matches the flip-flop tree. The write data of a RAM macro comes from
# flip-flops and inputs that change no earlier than that same latency, so every write data bit
# then needs hold buffers for the 50 ps hold time of the macro and the clock uncertainty. The
# padding buffers are therefore taken out again, which lets the macro clock pins lead the
# flip-flops by the depth of the register tree. Hold repair runs here, because the unit sets
# SKIP_CTS_REPAIR_TIMING.

set block [ord::get_db_block]

# Bypass and remove the padding buffers
set removed 0
foreach inst [$block getInsts] {
  if { ![string match delaybuf_* [$inst getName]] } {
    continue
  }
  set input ""
  set output ""
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] } {
      set input [$iterm getNet]
    } elseif { [$iterm isOutputSignal] } {
      set output [$iterm getNet]
    }
  }
  if { $input eq "" || $input eq "NULL" || $output eq "" || $output eq "NULL" } {
    error "padding buffer [$inst getName] is not connected on both sides"
  }
  foreach iterm [$output getITerms] {
    if { [$iterm getInst] ne $inst } {
      $iterm disconnect
      $iterm connect $input
    }
  }
  odb::dbInst_destroy $inst
  odb::dbNet_destroy $output
  incr removed
}
puts "Removed $removed padding buffers from the macro clock tree."

# Repair timing and legalize as the stage does
source [file join [file dirname [info script]] cts_repair.tcl]
