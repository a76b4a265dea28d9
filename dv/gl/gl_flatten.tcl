# Gate-level netlist for Verilator
yosys -import

set top $::env(GL_TOP)
set gates $::env(GL_GATES)
set out $::env(GL_OUT)
set stdcell_lib $::env(STDCELL_LIB)
set sram_libs $::env(SRAM_LIBS)

# Read the cell functions. The clock gate cells have a state table that the reader skips,
# so they stay black boxes here and Verilator takes them from the cell library.
read_liberty -ignore_miss_func $stdcell_lib
read_liberty -lib -nooverwrite $stdcell_lib
foreach lib $sram_libs {
  read_liberty -lib $lib
}

# Read the netlist and inline every cell
puts "gl: reading $gates"
read_verilog $gates
hierarchy -check -top $top
puts "gl: flattening $top"
flatten
hierarchy -top $top
opt_clean
tee -q -o [file rootname $out].stat stat
write_verilog -noattr $out
puts "gl: wrote $out"
