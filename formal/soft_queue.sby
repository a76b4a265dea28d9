# Soft queue delivery proof, two engines at the reduced size

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D BTH_REDUCED --top soft_queue_props bth_pkg.sv bth_ram_tp.sv bth_sort_queue.sv soft_queue_props.sv
prep -top soft_queue_props
flatten
opt -full

[files]
../rtl/pkg/bth_pkg.sv
../rtl/common/bth_ram_tp.sv
../rtl/sort/bth_sort_queue.sv
soft_queue_props.sv
