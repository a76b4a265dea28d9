`verilator_config

// Package parameters are shared limits, and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// BITS chooses between flops and macros only when BTH_SRAM_MACROS is defined
lint_off -rule UNUSEDPARAM -file "*rtl/common/bth_ram_sp.sv" -match "*'BITS'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/bth_ram_tp.sv" -match "*'BITS'*"

// The selection unit's list names the soft engine package too, so that it builds alone
lint_off -rule MODDUP -file "*rtl/gmd/bth_gmd_pkg.sv" -match "*bth_gmd_pkg*"
