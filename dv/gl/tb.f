+incdir+dv/gl
+incdir+dv/tb
dv/tb/tb_top.vlt
dv/gl/gl.vlt
dv/tb/bth_axi_mem.sv
dv/tb/bth_apb_bfm.sv
dv/tb/tb_top.sv
dv/gl/tb_engine_mon.sv
