+incdir+dv/tb
dv/unit/dma/tb_dma.vlt
dv/tb/bth_axi_mem.sv
dv/unit/dma/tb_dma.sv
