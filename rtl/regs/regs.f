rtl/regs/chp_regs_axi.sv
rtl/regs/chp_regs_decode.sv
rtl/regs/chp_regs_channels.sv
rtl/regs/chp_regs_copy.sv
rtl/regs/chp_regs_windows.sv
rtl/regs/chp_regs_globals.sv
rtl/regs/chp_regs_cfg_split.sv
rtl/regs/chp_regs.sv
