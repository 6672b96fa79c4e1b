// Snapshot formal environment

module chp_snapshot_formal_env (
    input logic clk,
    input logic rst,
    input logic granted,
    input logic capturing,
    input logic request
);

  logic initial_cycle = 1'b1;
  logic capturing_before;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    capturing_before <= capturing;
  end

  // Start in reset, because the memory has no reset
  always_comb begin
    if (initial_cycle) assume (rst);
  end

  // Read only once the capture's last word is written, which lands in the cycle after capturing
  // falls
  engine_reads_after_capture :
  assume property (@(posedge clk) rst || !(granted && request) || !capturing && !capturing_before);

endmodule

bind chp_snapshot chp_snapshot_formal_env formal_env (
    .clk(clk),
    .rst(rst),
    .granted(granted),
    .capturing(acq.capturing),
    .request(acq.request)
);
