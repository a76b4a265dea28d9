`verilator_config

// The soft engine's package comes in again once bth_gmd is in the design's file list
lint_off -rule MODDUP -file "*rtl/gmd/bth_gmd_pkg.sv"

// The link monitor reads only the header fields it can predict
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb_gmd_link_mon.sv"

// The self-test leaves the link outputs to the bound monitor
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/link_selftest/tb_top.sv"
