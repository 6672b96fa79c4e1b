rtl/loop/chp_loop_pkg.sv
rtl/loop/chp_fp_add.sv
rtl/loop/chp_fp_mul.sv
rtl/loop/chp_fp_rcp.sv
rtl/loop/chp_fp_convert.sv
rtl/loop/chp_loop_kalman_program.sv
rtl/loop/chp_loop_program.sv
rtl/loop/chp_loop_cfg_store.sv
rtl/loop/chp_loop_queue.sv
rtl/loop/chp_loop_control.sv
rtl/loop/chp_loop_datapath.sv
rtl/loop/chp_loop_operands.sv
rtl/loop/chp_loop_sequencer.sv
rtl/loop/chp_loop_csr.sv
rtl/loop/chp_loop_handoff.sv
rtl/loop/chp_loop.sv
