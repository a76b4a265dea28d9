`verilator_config

// The link monitor reads only the header fields it can predict
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_gmd_link_mon.sv"

// The self-test leaves the link outputs to the bound monitor
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/link_selftest/tb_top.sv"
