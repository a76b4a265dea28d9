# Full-design synthesis for IHP SG13G2
yosys -import

set top $::env(SYNTH_TOP)
set filelist $::env(SYNTH_FILELIST)
set out_dir $::env(SYNTH_DIR)
set stdcell_lib $::env(STDCELL_LIB)
set sram_libs $::env(SRAM_LIBS)
set dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set clock_period_ps 15625
set defines [expr {[info exists ::env(SYNTH_DEFINES)] ? [string trim $::env(SYNTH_DEFINES)] : ""}]
set define_args {}
foreach define [split $defines] {
  if {$define ne ""} {
    lappend define_args -D $define
  }
}

# Read the cells and SRAM macros as black boxes
read_liberty -lib $stdcell_lib
foreach lib $sram_libs {
  read_liberty -lib $lib
}

# Read the design with the macro tilings and the library clock gate
puts "synth: reading $top with defines SYNTHESIS BTH_SRAM_MACROS BTH_IHP_CELLS $defines"
read_slang -D SYNTHESIS -D BTH_SRAM_MACROS -D BTH_IHP_CELLS {*}$define_args --ignore-assertions --top $top \
  -f $filelist
hierarchy -check -top $top

# Map to generic gates, with Kogge-Stone carry chains for the adders
puts "synth: generic synthesis"
synth -top $top -flatten -noabc -extra-map +/choices/kogge-stone.v

# Map flops and logic to the slow corner library
puts "synth: mapping to [file tail $stdcell_lib]"
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $stdcell_lib {*}$dont_use_args

# Give ABC a driver and a load, so that it buffers and sizes the mapped logic
set constraints [open $out_dir/abc.constr w]
puts $constraints "set_driving_cell sg13g2_buf_4"
puts $constraints "set_load 6.0"
close $constraints
abc -liberty $stdcell_lib -constr $out_dir/abc.constr -D $clock_period_ps {*}$dont_use_args
opt_clean -purge

# Tie constants to cells and write the netlist
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
setundef -zero
splitnets -ports
opt_clean -purge
tee -q -o $out_dir/stat.txt stat -liberty $stdcell_lib
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
puts "synth: wrote $out_dir/netlist.v"
