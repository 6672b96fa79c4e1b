rtl/pkg/chp_pkg.sv
rtl/pkg/chp_regs_pkg.sv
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
dv/top/chp_top_tests.sv
+incdir+dv/top
dv/netlist/tb_netlist_top.sv
