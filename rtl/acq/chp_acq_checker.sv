// Acquisition engine checker

module chp_acq_checker
  import chp_acq_pkg::*;
#(
    parameter  int unsigned WriteDepth  = 128,
    localparam int unsigned CreditWidth = $clog2(WriteDepth + 1)
) (
    input logic clk,
    input logic rst,
    input logic soft_reset,
    input logic write_overflow,
    input logic [CreditWidth:0] write_reserved,
    input logic write_retire,
    input logic [CreditWidth-1:0] write_in_flight,
    input logic fft_out_valid,
    input logic [2:0] track_count,
    input logic forward_needed,
    input logic [2:0] queue_count,
    input logic sum_read,
    input logic sum_write,
    input logic fetch_read,
    input logic hypothesis_read,
    input logic hypothesis_write,
    input logic snapshot_request,
    input logic snapshot_granted,
    input logic requests_valid,
    input logic requests_ready,
    input logic cancel_valid,
    input chp_pkg::channel_t cancel_channel,
    input logic cancel_offer,
    input logic request_running,
    input chp_pkg::channel_t running_channel,
    input logic engine_busy,
    input logic answering,
    input logic flush,
    input logic results_valid,
    input logic results_ready,
    input logic [$bits(chp_pkg::acq_result_t)-1:0] results_payload,
    input logic results_from_request
);

  localparam int unsigned CancelCycles = 4;

  logic checking;
  bit   reset_seen;

  initial reset_seen = 1'b0;

  // Stay quiet until the first reset, because every register starts random
  assign checking = reset_seen && !rst;

  always @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  // Check the stores and the streams between the stages
  a_write_queue :
  assert property (@(posedge clk) disable iff (!checking) !write_overflow)
  else $error("%m: spectrum write queue overflowed");
  a_write_credit :
  assert property (@(posedge clk) disable iff (!checking) write_reserved <= (CreditWidth + 1)'(WriteDepth))
  else $error("%m: %0d spectrum write entries reserved", write_reserved);
  a_write_retire :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   write_retire |-> write_in_flight != '0)
  else $error("%m: FFT output step without a sample in flight");
  a_tracked_output :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   fft_out_valid |-> track_count != '0)
  else $error("%m: FFT output without a pass in flight");
  a_forward_queue :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   forward_needed |-> queue_count != '0)
  else $error("%m: forward pass found no snapshot word");
  a_sum_port :
  assert property (@(posedge clk) disable iff (!checking)
                   !(sum_write && (sum_read || fetch_read)) && !(sum_read && fetch_read))
  else $error("%m: sum store read and written in one cycle");
  a_hypothesis_port :
  assert property (@(posedge clk) disable iff (!checking) !(hypothesis_read && hypothesis_write))
  else $error("%m: hypothesis store read and written in one cycle");
  a_snapshot_owned :
  assert property (@(posedge clk) disable iff (!checking) snapshot_request |-> snapshot_granted)
  else $error("%m: snapshot read without ownership");
  a_requests_in_reset :
  assert property (@(posedge clk) disable iff (!checking) requests_ready |-> !soft_reset)
  else $error("%m: request taken in soft reset");
  // Check the cancels of sequencer requests and the source of every result
  a_cancel_ends_request :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   cancel_valid && request_running && cancel_channel == running_channel && !answering
                   |=> !request_running ##(CancelCycles - 1) !engine_busy)
  else $error("%m: cancelled request of channel %0d still holds the engine", cancel_channel);
  a_cancel_spares_host_job :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   cancel_valid && engine_busy && !request_running |=> !flush)
  else $error("%m: host job ended by a cancel");
  // A request already running behind the dropped offer keeps running, so only a new start fails
  a_cancelled_offer_dropped :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   requests_valid && requests_ready && cancel_offer |=> !$rose(request_running))
  else $error("%m: cancelled request started");
  a_offer_cancel_taken :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   requests_valid && cancel_offer |-> requests_ready)
  else $error("%m: cancelled request left on the port");
  a_result_source :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   results_valid |-> results_from_request == request_running)
  else $error("%m: result source bit does not match its job");

  a_result_held :
  assert property (@(posedge clk) disable iff (!checking || soft_reset)
                   results_valid && !results_ready |=> results_valid
                   && $stable(
      results_payload
  ))
  else $error("%m: result dropped or changed before it was taken");

endmodule

bind chp_acq chp_acq_checker #(
    .WriteDepth(WriteDepth)
) acq_checker (
    .clk(clk),
    .rst(rst),
    .soft_reset(csr.soft_reset),
    .write_overflow(write_overflow),
    .write_reserved(spectra.reserved),
    .write_retire(fft_out_step),
    .write_in_flight(spectra.in_flight),
    .fft_out_valid(fft_out_valid),
    .track_count(sink.track_count),
    .forward_needed(source.issue && source.current.kind == chp_acq_pkg::PassForward
                    && source.sample_in_block),
    .queue_count(source.queue_count),
    .sum_read(sink.stage_valid[2] && sink.stage_second[2] && !sink.stage_first[2]),
    .sum_write(sink.sum_write),
    .fetch_read(sink.fetch_read),
    .hypothesis_read(sink.stage_valid[2] && sink.stage_second[2]),
    .hypothesis_write(sink.hypothesis_write),
    .snapshot_request(snapshot.request),
    .snapshot_granted(snapshot.granted),
    .requests_valid(acq_requests.valid),
    .requests_ready(acq_requests.ready),
    .cancel_valid(acq_cancels.valid),
    .cancel_channel(acq_cancels.payload),
    .cancel_offer(cancel_offer),
    .request_running(request_running),
    .running_channel(active.channel),
    .engine_busy(busy),
    .answering(control.answering),
    .flush(flush),
    .results_valid(acq_results.valid),
    .results_ready(acq_results.ready),
    .results_payload(acq_results.payload),
    .results_from_request(acq_results.payload.from_request)
);
