dv/unit/dma/tb_dma.vlt
dv/unit/dma/tb_dma_axi_mem.sv
dv/unit/dma/tb_dma.sv
