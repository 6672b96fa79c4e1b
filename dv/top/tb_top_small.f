-f rtl/chp_l5_top.f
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
dv/model/ref_viterbi_pkg.sv
dv/loop/loop_fp_ref_pkg.sv
+incdir+dv/loop
dv/loop/loop_model_pkg.sv
+define+CHP_KALMAN_MODEL
+incdir+dv/toptrack
dv/toptrack/chp_track_tests.sv
+define+CHP_TRACK_TESTS
dv/top/chp_top_tests.sv
dv/retune/chp_retune_tests.sv
dv/heading/chp_heading_tests.sv
dv/frontend/chp_frontend_tests.sv
dv/top/chp_abort_tests.sv
+define+CHP_SYSTEM_TESTS
dv/top/chp_corner_tests.sv
+define+CHP_CORNER_TESTS
dv/acqtop/chp_acq_tests.sv
+define+CHP_ACQ_TESTS
dv/top/chp_search_tests.sv
+define+CHP_SEARCH_TESTS
dv/blanking/chp_blanking_tests.sv
+define+CHP_BLANKING_TESTS
dv/fectop/chp_fec_tests.sv
+define+CHP_FEC_TESTS
dv/top/chp_record_tests.sv
+incdir+dv/cascade
dv/cascade/tb_cascade.sv
+define+CHP_CASCADE_TESTS
dv/seq/tb_top_seq.sv
+define+CHP_SEQUENCER_TESTS
+incdir+dv/top
dv/top/tb_top_single.sv
dv/top/tb_top_small.sv
