// Single-antenna top-level testbench

module tb_top_single
  import chp_pkg::*;
  import chp_env_pkg::*;
#(
  parameter int unsigned NumSlices = 12
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NumAntennas = 1;

  `include "chp_tb_common.svh"

  `include "chp_tb_dut.svh"

  assign antenna1.gain = '0;
endmodule
