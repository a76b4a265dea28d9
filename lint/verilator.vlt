`verilator_config

// Package parameters are shared limits, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// BITS chooses between flops and macros only when BTH_SRAM_MACROS is defined
lint_off -rule UNUSEDPARAM -file "*rtl/common/bth_ram_sp.sv" -match "*'BITS'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/bth_ram_tp.sv" -match "*'BITS'*"

