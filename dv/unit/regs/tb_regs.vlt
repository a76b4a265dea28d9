`verilator_config

// Checks pass fields of every width through one 64-bit argument
lint_off -rule WIDTHEXPAND -file "*dv/unit/regs/tb_regs.sv"

// Model helpers take whole integers as indices, and one transfer task serves reads and writes
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/regs/tb_regs.sv"
