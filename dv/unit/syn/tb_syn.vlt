`verilator_config

// The testbench keeps its own bookkeeping in blocking variables at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/syn/tb_syn.sv"
