rtl/dma/bth_dma_arb.sv
rtl/dma/bth_dma_bytebuf.sv
rtl/dma/bth_dma_rd.sv
rtl/dma/bth_dma_unpack.sv
rtl/dma/bth_dma_pack.sv
rtl/dma/bth_dma_wr.sv
rtl/dma/bth_dma.sv
