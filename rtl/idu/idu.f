rtl/idu/chp_idu_pkg.sv
rtl/idu/chp_idu_cordic.sv
rtl/idu/chp_idu_multiply.sv
rtl/idu/chp_idu_normalize.sv
rtl/idu/chp_idu_operands.sv
rtl/idu/chp_idu_lock.sv
rtl/idu/chp_idu_queue.sv
rtl/idu/chp_idu_nh20.sv
rtl/idu/chp_idu_pair.sv
rtl/idu/chp_idu_abort.sv
rtl/idu/chp_idu_registers.sv
rtl/idu/chp_idu_outputs.sv
rtl/idu/chp_idu_records.sv
rtl/idu/chp_idu_wipe.sv
rtl/idu/chp_idu_config.sv
rtl/idu/chp_idu_grid.sv
rtl/idu/chp_idu_sums.sv
rtl/idu/chp_idu_discriminate.sv
rtl/idu/chp_idu.sv
