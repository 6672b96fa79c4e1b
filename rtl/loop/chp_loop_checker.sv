// Loop engine checker

module chp_loop_checker
  import chp_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        packet_valid,
    input logic        packet_ready,
    input packet_t     packet,
    input logic        cfg_valid,
    input logic        cfg_ready,
    input cfg_access_t cfg_access,
    input logic        event_valid,
    input logic        event_ready,
    input event_t      event_payload,
    input logic        rate_valid,
    input rate_write_t rate_write,
    input logic        abort_valid,
    input logic        abort_ack_valid,
    input logic        job_valid,
    input logic        job_ready,
    input logic        job_seed,
    input logic        job_finish,
    input logic        busy,
    input logic        long_job,

    input logic            slot_lock_valid,
    input channel_t        slot_lock_channel,
    input logic            slot_lock_slot,
    input logic            slot_write_enable,
    input logic     [31:0] slot_write_address,

    input logic            handoff_request_ready,
    input logic            handoff_result_valid,
    input logic            handoff_result_ready,
    input handoff_result_t handoff_result
);

  localparam int unsigned JobLimitCycles = 64;
  localparam int unsigned KalmanLimitCycles = 1200;
  localparam int unsigned CounterWidth = 11;

  logic [CounterWidth-1:0] job_cycles;
  logic job_counting;

  // Count cycles from the start of a packet job to its rate write
  always_ff @(posedge clk) begin
    if (rst) begin
      job_counting <= 1'b0;
      job_cycles   <= '0;
    end else if (job_valid && job_ready) begin
      job_counting <= !job_seed;
      job_cycles   <= '0;
    end else if (rate_valid || job_finish || !busy) begin
      job_counting <= 1'b0;
    end else if (job_counting && job_cycles != '1) begin
      job_cycles <= job_cycles + 1'b1;
    end
  end

  // Check the handshakes on both sides
  a_packet_stable :
  assert property (@(posedge clk) disable iff (rst)
    packet_valid && !packet_ready |=> packet_valid && $stable(
      packet
  ))
  else $error("%m: packet changed or withdrawn before it was taken");

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (rst)
    cfg_valid && !cfg_ready |=> cfg_valid && $stable(
      cfg_access
  ))
  else $error("%m: configuration access changed or withdrawn before it was taken");

  a_event_stable :
  assert property (@(posedge clk) disable iff (rst)
    event_valid && !event_ready |=> event_valid && $stable(
      event_payload
  ))
  else $error("%m: event changed or withdrawn before it was taken");

  a_handoff_result_stable :
  assert property (@(posedge clk) disable iff (rst)
    handoff_result_valid && !handoff_result_ready |=> handoff_result_valid && $stable(
      handoff_result
  ))
  else $error("%m: handoff answer changed or withdrawn before it was taken");

  a_handoff_result_known :
  assert property (@(posedge clk) disable iff (rst) handoff_result_valid |-> !$isunknown(
      handoff_result
  ))
  else $error("%m: handoff answer with unknown bits");

  a_rate_known :
  assert property (@(posedge clk) disable iff (rst) rate_valid |-> !$isunknown(rate_write))
  else $error("%m: rate write with unknown bits");

  // Check that the slot of a job in progress keeps its words
  a_job_slot_unchanged :
  assert property (@(posedge clk) disable iff (rst)
    busy && slot_lock_valid && slot_write_enable
      |-> (slot_write_address >> chp_loop_pkg::SlotWordWidth) != 32'({slot_lock_channel, slot_lock_slot}))
  else $error("%m: a slot word was written while a job was using the slot");

  // Check the reset and abort behaviour of the ports
  a_no_transfer_in_reset :
  assert property (@(posedge clk) rst |-> !packet_ready && !cfg_ready && !handoff_request_ready)
  else $error("%m: a port is ready during reset");

  a_abort_acknowledged :
  assert property (@(posedge clk) disable iff (rst) abort_valid |=> abort_ack_valid)
  else $error("%m: abort not acknowledged on the next cycle");

  // Check the job budgets, a Kalman step or a switch against the longer one
  a_job_within_budget :
  assert property (@(posedge clk) disable iff (rst)
    job_counting && !long_job |-> job_cycles < CounterWidth'(JobLimitCycles))
  else $error("%m: packet job ran past %0d cycles without its rate write", JobLimitCycles);

  a_kalman_within_budget :
  assert property (@(posedge clk) disable iff (rst)
    job_counting && long_job |-> job_cycles < CounterWidth'(KalmanLimitCycles))
  else $error("%m: Kalman job ran past %0d cycles without its rate write", KalmanLimitCycles);

endmodule

bind chp_loop chp_loop_checker loop_checker (
    .clk(clk),
    .rst(rst),
    .packet_valid(packets.valid),
    .packet_ready(packets.ready),
    .packet(packets.payload),
    .cfg_valid(cfg.valid),
    .cfg_ready(cfg.ready),
    .cfg_access(cfg.access),
    .event_valid(events.valid),
    .event_ready(events.ready),
    .event_payload(events.payload),
    .rate_valid(rates.valid),
    .rate_write(rates.write),
    .abort_valid(ctrl.abort_valid),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_seed(job.seed),
    .job_finish(finish_valid),
    .busy(busy),
    .long_job(long_job),
    .slot_lock_valid(cfg_lock_valid),
    .slot_lock_channel(cfg_lock_channel),
    .slot_lock_slot(cfg_lock_slot),
    .slot_write_enable(cfg_store.write_enable),
    .slot_write_address(32'(cfg_store.write_address)),
    .handoff_request_ready(handoff_requests.ready),
    .handoff_result_valid(handoff_results.valid),
    .handoff_result_ready(handoff_results.ready),
    .handoff_result(handoff_results.payload)
);

bind chp_loop chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) loop_rate_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(rates.valid),
    .item_channel(8'(rates.write.channel)),
    .item_task(rates.write.task_num)
);

bind chp_loop chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) loop_record_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(loop_records.valid),
    .item_channel(loop_records.record.header.channel),
    .item_task(loop_records.record.header.task_num)
);
