// Sequencer cascade testbench with all 48 channels

module tb_cascade_full;
  tb_top_single #(
    .NumSlices(12)
  ) harness ();
endmodule
