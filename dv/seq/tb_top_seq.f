-f rtl/chp_l5_top.f
-f rtl/chp_checkers.f
-f dv/models/models.f
+incdir+dv/env
dv/env/chp_tb_antenna_if.sv
dv/env/chp_tb_axil_if.sv
dv/env/chp_tb_axi_if.sv
dv/env/chp_tb_control_if.sv
dv/env/chp_env_pkg.sv
+incdir+dv/top
dv/seq/tb_top_seq.sv
