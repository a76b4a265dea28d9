rtl/common/bth_ram_macro_pkg.sv
rtl/common/bth_sync.sv
rtl/common/bth_clock_gate.sv
rtl/common/bth_fifo.sv
rtl/common/bth_ws_reader.sv
rtl/common/bth_ram_sp_macro.sv
rtl/common/bth_ram_sp.sv
rtl/common/bth_ram_tp_macro.sv
rtl/common/bth_ram_tp.sv
rtl/common/bth_gf_mul.sv
rtl/common/bth_gf_inv.sv
rtl/common/bth_synd_lanes.sv
