rtl/pkg/chp_pkg.sv
rtl/pkg/chp_regs_pkg.sv
rtl/if/chp_record_if.sv
rtl/if/chp_export_if.sv
rtl/if/chp_unit_ctrl_if.sv
rtl/if/chp_csr_if.sv
rtl/common/chp_ram_check_pkg.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/dma/dma.f
rtl/common/chp_ram_2p_checker.sv
rtl/common/chp_fifo_checker.sv
rtl/common/chp_abort_tag_checker.sv
rtl/dma/chp_dma_checker.sv
rtl/dma/chp_dma_abort_checker.sv
rtl/dma/chp_dma_records_checker.sv
dv/dma/tb_dma.sv
