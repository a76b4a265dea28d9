+incdir+dv/tb
dv/tb/tb_top.vlt
dv/tb/bth_axi_mem.sv
dv/tb/bth_apb_bfm.sv
dv/tb/tb_gmd_link_mon.sv
dv/tb/tb_top.sv
dv/tb/tb_cover.sv
dv/tb/tb_soft_idle_mon.sv
dv/tb/tb_engine_mon.sv
