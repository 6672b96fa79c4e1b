// Record DMA testbench, dual-antenna build

module tb_dma_dual;

  tb_dma #(
      .PairRecords(1'b1)
  ) bench ();

endmodule
