`verilator_config

// The testbench keeps its own bookkeeping in blocking variables at the clock edge and drives the decoder with nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/newt/tb_newt.sv"
