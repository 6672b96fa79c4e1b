// Loop job queue checker

module chp_loop_queue_checker #(
    parameter int unsigned NumChannels = 48
) (
    input logic                   clk,
    input logic                   rst,
    input logic [NumChannels-1:0] queued,
    input logic [            6:0] queued_count,
    input logic                   order_push_valid,
    input logic                   order_push_ready
);

  logic checking;
  bit reset_seen;

  initial reset_seen = 1'b0;

  // Stay quiet until the first reset, because every register starts random
  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = reset_seen && !rst;

  // Check the running count of queued channels against their flags
  a_queued_count :
  assert property (@(posedge clk) disable iff (!checking) queued_count == 7'($countones(queued)))
  else $error("%m: %0d channels counted, %0d queued", queued_count, $countones(queued));

  // Check that no channel is pushed into a full order FIFO, because a seed cannot wait
  a_order_room :
  assert property (@(posedge clk) disable iff (!checking) order_push_valid |-> order_push_ready)
  else $error("%m: channel pushed into a full order FIFO");

endmodule

bind chp_loop_queue chp_loop_queue_checker #(
    .NumChannels(NumChannels)
) queue_checker (
    .clk(clk),
    .rst(rst),
    .queued(queued),
    .queued_count(queued_count),
    .order_push_valid(order_push_valid),
    .order_push_ready(order_push_ready)
);
