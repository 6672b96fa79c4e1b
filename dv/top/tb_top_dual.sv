// Dual-antenna top-level testbench

module tb_top_dual
  import chp_pkg::*;
  import chp_env_pkg::*;
#(
  parameter int unsigned NumSlices = 12
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NumAntennas = 2;

  `include "chp_tb_common.svh"

  `define CHP_TB_DUAL
  `include "chp_tb_dut.svh"
endmodule
