# Sign-off figures after the final report

set checks [open $::env(REPORTS_DIR)/6_checks.rpt w]

# Worst setup and hold slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner]
    if {[llength $paths] == 0} {
      error "final checks: no $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $checks [format "Worst %s slack, %s corner: %.3f ns" $check $corner $slack]
  }
}

# Count signal nets with two or more pins and no routed wire
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "Signal nets: $signal_nets"
puts $checks "Unrouted nets: $unrouted"
close $checks
puts "final checks: wrote $::env(REPORTS_DIR)/6_checks.rpt"
