rtl/dma/chp_dma_records.sv
rtl/dma/chp_dma_export.sv
rtl/dma/chp_dma_ring.sv
rtl/dma/chp_dma_arbiter.sv
rtl/dma/chp_dma_writer.sv
rtl/dma/chp_dma_csr.sv
rtl/dma/chp_dma_abort.sv
rtl/dma/chp_dma.sv
