rtl/common/chp_ram_check_pkg.sv
rtl/common/chp_ram_1p_checker.sv
rtl/common/chp_ram_2p_checker.sv
rtl/common/chp_fifo_checker.sv
rtl/common/chp_reset_sync_checker.sv
rtl/common/chp_abort_tag_checker.sv
rtl/dma/chp_dma_checker.sv
rtl/dma/chp_dma_abort_checker.sv
rtl/dma/chp_dma_records_checker.sv
rtl/fec/chp_fec_checker.sv
rtl/regs/chp_regs_checker.sv
rtl/timebase/chp_timebase_checker.sv
rtl/idu/chp_idu_checker.sv
rtl/fe/chp_fe_checker.sv
rtl/loop/chp_loop_checker.sv
rtl/loop/chp_loop_switch_checker.sv
rtl/loop/chp_loop_queue_checker.sv
rtl/seq/chp_seq_checker.sv
rtl/corr/chp_corr_checker.sv
rtl/corr/chp_corr_slice_checker.sv
formal/chp_corr_slot_invariant_checker.sv
formal/chp_corr_dump_invariant_checker.sv
rtl/acq/chp_acq_fft_checker.sv
rtl/acq/chp_acq_checker.sv
rtl/snapshot/chp_snapshot_checker.sv
formal/chp_snapshot_owner_checker.sv
