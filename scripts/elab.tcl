# Whole-design elaboration checks
yosys -import

set top $::env(ELAB_TOP)
set filelist $::env(ELAB_FILELIST)
set out_dir $::env(ELAB_DIR)
set defines [expr {[info exists ::env(ELAB_DEFINES)] ? [string trim $::env(ELAB_DEFINES)] : ""}]
set define_args {}
foreach define [split $defines] {
  if {$define ne ""} {
    lappend define_args -D $define
  }
}
set latch_types {t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*}
set failures 0

proc report_failure {message} {
  global failures
  puts "elab: FAIL: $message"
  incr failures
}

# Read and elaborate the design as synthesis sees it
puts "elab: reading $top from $filelist with defines SYNTHESIS $defines"
read_slang -D SYNTHESIS {*}$define_args --keep-hierarchy --top $top -f $filelist
hierarchy -check -top $top
yosys proc

# Find latches while the parent module is still known
set latches [tee -q -s result.string select -list {*}$latch_types]
set latch_count 0
foreach latch $latches {
  incr latch_count
  set parent [lindex [split $latch /] 0]
  if {[regexp {^\\?bth_clock_gate(\$.*)?$} $parent]} {
    puts "elab: latch $latch is the clock gate latch"
  } else {
    report_failure "latch $latch"
  }
}
puts "elab: $latch_count latches before flattening"

flatten
hierarchy -top $top

# Count latches again after flattening
set count_text [tee -q -s result.string select -count {*}$latch_types]
if {![regexp {^([0-9]+) objects} $count_text -> flat_count]} {
  report_failure "could not count latches after flattening ($count_text)"
} elseif {$flat_count != $latch_count} {
  report_failure "$flat_count latches after flattening, $latch_count before"
}

# Drop don't-care mux inputs, such as a latch's closed branch, before looking for x drivers
opt_expr -mux_undef
opt_clean
tee -q -o $out_dir/stat.txt stat

# Run the netlist checks and read back every problem line
tee -q -o $out_dir/check.txt check
set check_file [open $out_dir/check.txt r]
set check_text [read $check_file]
close $check_file
set summary_found 0
foreach line [split $check_text "\n"] {
  if {[regexp {Found and reported ([0-9]+) problems} $line -> problems]} {
    set summary_found 1
    if {$problems != 0} {
      report_failure "check found $problems problems"
    }
  } elseif {[regexp {^Warning: (.*)$} $line -> warning]} {
    report_failure $warning
  }
}
if {!$summary_found} {
  report_failure "no problem summary in $out_dir/check.txt"
}

# Find nets tied to x or z, which is how the frontend drives a signal that is never assigned
write_rtlil $out_dir/flat.il
set netlist [open $out_dir/flat.il r]
set owner "module"
set owner_type ""
set undriven_count 0
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*cell (\S+) (\S+)} $line -> cell_type cell]} {
    set owner "cell $cell"
    set owner_type $cell_type
  } elseif {[regexp {^\s*end$} $line]} {
    set owner "module"
    set owner_type ""
  } elseif {[regexp {^\s*connect (.*)$} $line -> connection]} {
    # Skip x bits that are don't-cares: an asynchronous read port's clock, the padding of a
    # mux over an array that is not a power of two long, and the write data bits that a
    # memory write port masks off
    if {[string match {$memrd*} $owner_type] && [regexp {^\\CLK } $connection]} {
      continue
    }
    if {[lsearch -exact {$mux $pmux $bmux $bwmux $shiftx} $owner_type] >= 0 &&
        [regexp {^\\[AB] } $connection]} {
      continue
    }
    if {[string match {$memwr*} $owner_type] && [regexp {^\\DATA } $connection]} {
      continue
    }
    if {[regexp {[0-9]+'[01xz]*[xz]} $connection]} {
      incr undriven_count
      if {$undriven_count <= 50} {
        report_failure "undriven bits in $owner: connect $connection"
      } else {
        incr failures
      }
    }
  }
}
close $netlist
puts "elab: $undriven_count connections to undriven bits"

if {$failures != 0} {
  error "elab: $failures failures in $top"
}
puts "elab: PASS, $top has no unintended latch, loop, undriven or multiply driven net"
