# Slow-corner timing of the synthesized netlist

set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_DIR)

read_liberty $::env(STDCELL_LIB)
foreach lib $::env(SRAM_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top
read_sdc [file join [file dirname [info script]] constraints.sdc]

# Resets are not buffered before placement, so only data pins are timed here
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -group_path_count 10 -format full_clock_expanded > $out_dir/setup_paths.txt
report_checks -path_delay min -group_path_count 10 > $out_dir/hold_paths.txt
# Keep the abort tags of bth_ctx_resume off its sort ready, which bth_sort reads in the same
# cycle. A path found here fails the run before the report is written.
if {$top eq "bth_ctx_resume"} {
  set abort_from [get_ports i_abort_tags*]
  set abort_to [get_ports o_sort_ready]
  report_checks -from $abort_from -to $abort_to -unconstrained > $out_dir/abort_paths.txt
  if {[llength [find_timing_paths -from $abort_from -to $abort_to -unconstrained]]} {
    file delete -force $out_dir/report.txt
    puts "sta: the abort tags reach o_sort_ready, see $out_dir/abort_paths.txt"
    exit 1
  }
  puts "sta: no path from the abort tags to o_sort_ready"
}

set setup_slack [worst_slack -max]
set cells [llength [get_cells *]]
set macros [llength [get_cells -filter "ref_name =~ RM_IHPSG13_*" *]]
set flops [llength [get_cells -filter "ref_name =~ sg13g2_*" [all_registers -cells]]]

# Sum the library areas of the cells and macros
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property [get_property $cell liberty_cell] area]}]
}

set report [open $out_dir/report.txt w]
puts $report "Design: $top at 64 MHz (15.625 ns), IHP SG13G2 slow corner 1.08 V 125 C"
puts $report "Worst setup slack: [format %.3f $setup_slack] ns"
puts $report "Cell count: $cells"
puts $report "SRAM macros: $macros"
puts $report "Flops: $flops"
puts $report "Area: [format %.1f $area] um^2"
close $report
puts "sta: wrote $out_dir/report.txt"
