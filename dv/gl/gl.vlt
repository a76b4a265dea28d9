`verilator_config

// The netlist, its wrapper and the cell library are written by tools or the PDK
lint_off -file "*/gl/bth_top_flat.v"
lint_off -file "*/gl/bth_top_wrapper.v"
lint_off -file "*/sg13g2_stdcell/verilog/*"

// Timing is not simulated, so the specify blocks of the cell models are left out
lint_off -rule SPECIFYIGN -file "*/sg13g2_stdcell/verilog/*"

// Port B of a one-port macro model is left open
lint_off -rule PINCONNECTEMPTY -file "*dv/gl/RM_IHPSG13_1P_*"

// BIST pins other than the enable are idle whenever the enable is low
lint_off -rule UNUSEDSIGNAL -file "*dv/gl/RM_IHPSG13_1P_*" -match "*'A_BIST_*"

// Both ports of the model share one array and may run on different clocks
lint_off -rule MULTIDRIVEN -file "*dv/gl/bth_gl_sram.sv"

// The gate-level latency, race and engine commands keep their arguments only to match the callers
lint_off -rule UNUSEDSIGNAL -file "*dv/gl/tb_latency.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/gl/tb_race.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/gl/tb_engine_mon.sv"

// Only the latency and race probes read these
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_scenario.svh" -match "*'last_class'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/bth_axi_mem.sv" -match "*'rbeat_addr'*"
