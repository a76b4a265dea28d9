# Flops and memories of the design
yosys -import

set top $::env(FLOP_TOP)
set filelist $::env(FLOP_FILELIST)
set out_file $::env(FLOP_LIST)

# Keep one module per instance, so that each module name carries its instance path
puts "flop_list: reading $top from $filelist"
read_slang -D SYNTHESIS --keep-hierarchy --top $top -f $filelist
hierarchy -check -top $top
yosys proc
memory_collect

# Find the flops that drive nothing on a copy, because opt_clean renames the nets it keeps.
# Such a flop holds a variable that is only read in the cycle that assigns it.
set all_flops [tee -q -s result.string select -list t:\$*dff*]
design -save elaborated
opt_clean
set live_flops [tee -q -s result.string select -list t:\$*dff*]
design -load elaborated
set live [dict create]
foreach flop $live_flops {
  dict set live $flop 1
}
set dead {}
foreach flop $all_flops {
  if {![dict exists $live $flop]} {
    lappend dead $flop
  }
}
puts "flop_list: [llength $all_flops] flop cells, [llength $dead] of them drive nothing"

# Write the live flops with their Q wires, and every memory
if {[llength $dead] > 0} {
  foreach flop $dead {
    puts "flop_list: left out, drives nothing: $flop"
  }
  select -set dead {*}$dead
  select t:\$*dff* @dead %d
} else {
  select t:\$*dff*
}
select -add % %co:+\[Q\] w:* %i t:\$mem_v2
write_rtlil -selected $out_file
puts "flop_list: wrote $out_file"
