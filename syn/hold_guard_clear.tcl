# Hold guard band cleared for sign-off

source [file join [file dirname [info script]] hold_guard.tcl]
set bth_guard_pins [bth_macro_clock_pins]
if {[llength $bth_guard_pins]} {
  unset_clock_uncertainty -hold $bth_guard_pins
}
puts "hold guard: cleared on [llength $bth_guard_pins] macro clock pins"
