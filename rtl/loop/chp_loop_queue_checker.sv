// Loop job queue checker

module chp_loop_queue_checker #(
    parameter int unsigned NumChannels = 48
) (
    input logic                             clk,
    input logic                             rst,
    input logic [          NumChannels-1:0] queued,
    input logic [          NumChannels-1:0] placed,
    input logic [                      6:0] queued_count,
    input logic                             order_push_valid,
    input logic                             order_push_ready,
    input logic [$clog2(NumChannels+1)-1:0] order_count,
    input logic                             pop,
    input logic                             store_write
);

  logic checking;
  bit   reset_seen;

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

  // Check the bound of the order FIFO: one place per channel at most, and one for every queued job
  a_one_place_per_channel :
  assert property (@(posedge clk) disable iff (!checking) 32'(order_count) == $countones(placed))
  else
    $error(
        "%m: %0d places in the order FIFO, %0d channels placed", order_count, $countones(placed)
    );

  a_queued_placed :
  assert property (@(posedge clk) disable iff (!checking) (queued & ~placed) == '0)
  else $error("%m: a queued channel holds no place in the order FIFO");

  // Check that no channel is pushed into a full order FIFO, because a seed cannot wait
  a_order_room :
  assert property (@(posedge clk) disable iff (!checking) order_push_valid |-> order_push_ready)
  else $error("%m: channel pushed into a full order FIFO");

  // Check that a pop and a store never meet, which the place flags rely on
  a_pop_apart_from_store :
  assert property (@(posedge clk) disable iff (!checking) !(pop && store_write))
  else $error("%m: a pop and a store in the same cycle");

endmodule

bind chp_loop_queue chp_loop_queue_checker #(
    .NumChannels(NumChannels)
) queue_checker (
    .clk(clk),
    .rst(rst),
    .queued(queued),
    .placed(placed),
    .queued_count(queued_count),
    .order_push_valid(order_push_valid),
    .order_push_ready(order_push_ready),
    .order_count(order_count),
    .pop(pop),
    .store_write(store_write)
);
