# Hold guard band at the SRAM macro inputs

# The repairs in clock tree synthesis and global route see estimated parasitics. In a bth_ctx
# run the extracted parasitics after detailed route took up to 0.59 ns of hold slack from the
# macro inputs, whose library hold time is 0.85 ns at the slow corner. Those two repairs
# therefore aim at a hold uncertainty of 0.8 ns at the macro clock pins, and the final report
# clears it, so sign-off uses the clock uncertainty of constraints.sdc alone.
set bth_hold_guard 0.8

# Find the clock pins of every SRAM macro
proc bth_macro_clock_pins {} {
  set macros [get_cells -hierarchical -quiet -filter "ref_name =~ RM_IHPSG13_*"]
  if {[llength $macros] == 0} {
    return {}
  }
  return [get_pins -quiet -of_objects $macros -filter "lib_pin_name =~ *_CLK"]
}
