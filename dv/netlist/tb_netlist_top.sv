// Top-level testbench on the synthesized netlist

module tb_netlist_top
  import chp_pkg::*;
  import chp_env_pkg::*;
#(
  parameter int unsigned NumSlices = 1
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NumAntennas = 1;
  localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;

  logic clk = 1'b0;
  chp_env env;

  // Run the clock at 81.84 MHz
  always #6.11ns clk = ~clk;

  chp_tb_antenna_if antenna0 (.clk(clk));
  chp_tb_axil_if lite (.clk(clk));
  chp_tb_axi_if master (.clk(clk));
  chp_tb_control_if control (.clk(clk));

  // The netlist has no internal interfaces to watch, so only the environment's cycle count runs
  always @(posedge clk) begin
    if (env != null) env.next_cycle();
  end

  `define CHP_TB_NETLIST
  `include "chp_tb_dut.svh"

  // Build the environment, reset, and run the selected test
  initial begin
    string test_name;
    bit found;

    env = new(antenna0, null, lite, master, control, NumChannels);
    if (!$value$plusargs("test=%s", test_name)) begin
      chp_report::fatal("harness", "no +test=<name> given");
    end
    chp_report::info("harness", $sformatf("netlist test %s, %0d channels", test_name, NumChannels));
    env.start();
    env.hardware_reset(chp_random::range(4, 40));
    chp_top_tests::run(env, test_name, found);
    if (!found) chp_report::fatal("harness", {"unknown test ", test_name});
    chp_report::finish();
  end
endmodule
