-f dv/dma/tb_dma.f
dv/dma/tb_dma_dual.sv
