`verilator_config

// The testbench keeps its own bookkeeping in blocking variables at the clock edge and drives the sort with nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/sort/tb_sort.sv"
lint_off -rule BLKSEQ -file "*dv/unit/sort/tb_sort_queue.sv"

// Slot numbers are kept as int and index arrays of eight
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sort/tb_sort_queue.sv"
