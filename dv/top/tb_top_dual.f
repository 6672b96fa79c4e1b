-f rtl/chp_l5_dual_top.f
-f rtl/chp_checkers.f
-f dv/models/models.f
+incdir+dv/env
dv/env/chp_tb_antenna_if.sv
dv/env/chp_tb_axil_if.sv
dv/env/chp_tb_axi_if.sv
dv/env/chp_tb_control_if.sv
dv/env/chp_env_pkg.sv
dv/model/ref_config_pkg.sv
dv/model/ref_sample_pkg.sv
dv/model/ref_track_fp32_pkg.sv
dv/model/ref_track_cfg_pkg.sv
dv/model/ref_track_idu_pkg.sv
dv/model/ref_track_loop_pkg.sv
dv/model/ref_track_nco_pkg.sv
dv/model/ref_dma_pkg.sv
dv/model/ref_fe_pkg.sv
+incdir+dv/toptrack
dv/toptrack/chp_track_tests.sv
+define+CHP_TRACK_TESTS
dv/top/chp_top_tests.sv
dv/retune/chp_retune_tests.sv
dv/heading/chp_heading_tests.sv
dv/frontend/chp_frontend_tests.sv
dv/top/chp_abort_tests.sv
dv/top/chp_record_tests.sv
+define+CHP_SYSTEM_TESTS
+incdir+dv/top
dv/top/tb_top_dual.sv
