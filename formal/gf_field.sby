# GF(2^8) field proof

# The field blocks hold no state, so depth 1 covers every operand pair
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top gf_field_props bth_pkg.sv bth_gf_tables_pkg.sv bth_gf_pkg.sv bth_gf_mul.sv bth_gf_inv.sv gf_field_props.sv
prep -top gf_field_props
# Map the case tables to logic, since induction would treat a ROM as free state
memory_map
opt -fast

[files]
../rtl/pkg/bth_pkg.sv
../rtl/pkg/bth_gf_tables_pkg.sv
../rtl/pkg/bth_gf_pkg.sv
../rtl/common/bth_gf_mul.sv
../rtl/common/bth_gf_inv.sv
gf_field_props.sv
