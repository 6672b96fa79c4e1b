// FEC checker

module chp_fec_checker
  import chp_pkg::*;
  import chp_fec_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,
    input logic soft_reset,
    input logic symbols_ready,
    input logic write_enable,
    input logic [FifoIndexWidth:0] held_count,
    input logic [NumChannels-1:0][FifoIndexWidth:0] counts,
    input logic decoder_start,
    input logic decoder_busy,
    input logic [DepthWidth-1:0] depth,
    input logic record_valid,
    input logic ack_valid,
    input logic [NumChannels-1:0] ack_pending
);

  logic checking;
  bit   reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // Stay quiet until the first reset, because every register starts random
  assign checking = reset_seen && !rst;

  // Check the symbol FIFOs
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!checking) 32'(counts[c]) <= FifoDepth)
    else $error("%m: channel %0d holds %0d symbols", c, counts[c]);
  end

  a_write_room :
  assert property (@(posedge clk) disable iff (!checking) write_enable |-> 32'(held_count) < FifoDepth)
  else $error("%m: symbol written to a full FIFO");

  // Check the decoder hand-over and settings
  a_start_idle :
  assert property (@(posedge clk) disable iff (!checking) decoder_start |-> !decoder_busy)
  else $error("%m: job started on a busy decoder");
  a_depth_range :
  assert property (@(posedge clk) disable iff (!checking) depth != 0 && 32'(depth) <= SurvivorSlots)
  else $error("%m: traceback depth %0d out of range", depth);

  // Check that nothing is taken or sent in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst || soft_reset |-> !symbols_ready)
  else $error("%m: symbol port ready in reset");
  a_no_record_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |-> !record_valid)
  else $error("%m: record during reset");

  // Check that an acknowledge answers a pending abort
  a_ack_pending :
  assert property (@(posedge clk) disable iff (!checking) ack_valid |-> $past(|ack_pending))
  else $error("%m: abort acknowledged without one pending");

endmodule

bind chp_fec chp_fec_checker #(
    .NumChannels(NumChannels)
) fec_checker (
    .clk(clk),
    .rst(rst),
    // The soft reset as requested and as the unit's registered copy holds it
    .soft_reset(csr.soft_reset || soft_reset),
    .symbols_ready(symbols.ready),
    .write_enable(write_enable),
    .held_count(held_count),
    .counts(counts),
    .decoder_start(decoder_start),
    .decoder_busy(decoder_busy),
    .depth(depth),
    .record_valid(bit_records.valid),
    .ack_valid(ctrl.abort_ack_valid),
    .ack_pending(ack_pending)
);

bind chp_fec chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) fec_record_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(bit_records.valid),
    .item_channel(bit_records.record.header.channel),
    .item_task(bit_records.record.header.task_num)
);
