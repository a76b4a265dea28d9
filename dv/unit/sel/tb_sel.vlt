`verilator_config

// The testbench keeps its own bookkeeping in blocking variables at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/sel/tb_sel.sv"

// Integer bookkeeping is narrowed into the port fields
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sel/tb_sel.sv"
