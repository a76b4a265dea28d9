+incdir+dv/tb
dv/tb/bth_axi_mem.sv
dv/tb/bth_apb_bfm.sv
dv/tb/tb_top.sv
dv/tb/tb_soft_idle_mon.sv
