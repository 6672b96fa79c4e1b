rtl/pkg/chp_pkg.sv
rtl/pkg/chp_regs_pkg.sv
rtl/if/chp_stream_if.sv
rtl/if/chp_rate_if.sv
rtl/if/chp_cfg_if.sv
rtl/if/chp_unit_ctrl_if.sv
rtl/if/chp_record_if.sv
rtl/if/chp_csr_if.sv
-f rtl/common/common.f
-f dv/models/models.f
-f rtl/loop/loop.f
rtl/common/chp_ram_check_pkg.sv
rtl/common/chp_ram_1p_checker.sv
rtl/common/chp_ram_2p_checker.sv
rtl/common/chp_fifo_checker.sv
rtl/common/chp_abort_tag_checker.sv
rtl/loop/chp_loop_checker.sv
rtl/loop/chp_loop_queue_checker.sv
dv/loop/loop_fp_ref_pkg.sv
dv/loop/loop_model_pkg.sv
+incdir+dv/loop
dv/loop/tb_loop.sv
