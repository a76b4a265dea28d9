# Hold guard band set before clock tree synthesis

source [file join [file dirname [info script]] hold_guard.tcl]
set bth_guard_pins [bth_macro_clock_pins]
if {[llength $bth_guard_pins]} {
  set_clock_uncertainty -hold $bth_hold_guard $bth_guard_pins
}
puts "hold guard: $bth_hold_guard ns on [llength $bth_guard_pins] macro clock pins"
