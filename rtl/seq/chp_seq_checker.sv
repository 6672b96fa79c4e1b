// Channel sequencer checker

module chp_seq_checker
  import chp_pkg::*;
(
    input logic             clk,
    input logic             rst,
    input logic             commit_valid,
    input logic             commit_ready,
    input seq_commit_t      commit,
    input logic             handoff_valid,
    input logic             handoff_ready,
    input handoff_request_t handoff,
    input logic             search_valid,
    input logic             search_ready,
    input acq_request_t     search,
    input logic             record_valid,
    input logic             record_ready,
    input record_t          record,
    input logic             result_valid,
    input logic             result_named,
    input logic             result_from_request,
    input channel_t         result_channel,
    input logic             built_valid,
    input channel_t         built_channel,
    input logic             built_search_pending,
    input logic             idu_event_ready,
    input logic             loop_event_ready,
    input logic             result_ready,
    input logic             handoff_result_valid,
    input logic             handoff_result_ready,
    input logic             switch_valid,
    input logic             done_valid,
    input logic             abort_valid,
    input logic             abort_ack_valid,
    input logic             cancel_valid,
    input logic             cancel_ready,
    input channel_t         cancel_channel,
    input logic             engine_busy,
    input logic             engine_ready
);

  localparam int unsigned AckLimitCycles = 4096;
  localparam logic [2:0] ResultTaskCycles = 3'd4;

  logic [12:0] aborts_open;
  logic [12:0] abort_age;

  // Note a reset that has reached the flops, because the state starts random
  bit reset_flopped;

  initial reset_flopped = 1'b0;

  always @(posedge clk) reset_flopped <= rst;

  // Count aborts waiting for their acknowledge
  always_ff @(posedge clk) begin
    if (rst) begin
      aborts_open <= '0;
      abort_age   <= '0;
    end else begin
      aborts_open <= aborts_open + 13'(abort_valid) - 13'(abort_ack_valid);
      abort_age   <= (aborts_open == '0 || abort_ack_valid) ? '0 : abort_age + 1'b1;
    end
  end

  // Shadow the narrow search request from the ports. A request is withdrawn by every record of its
  // channel built with the search pending bit clear, and the next result taken from a request is its
  // answer. The records are watched where they are built, because the record queue delays them at
  // the port.
  logic search_offer_withdrawn;
  logic search_running;
  channel_t search_running_channel;
  logic search_running_withdrawn;
  logic [2:0] withdrawn_window;
  channel_t withdrawn_channel;
  logic handoff_valid_last;
  logic record_leaves;
  logic cancel_expected;
  channel_t cancel_expected_channel;

  assign record_leaves = built_valid && !built_search_pending;

  always_ff @(posedge clk) begin
    if (rst) begin
      search_offer_withdrawn <= 1'b0;
      search_running <= 1'b0;
      search_running_channel <= '0;
      search_running_withdrawn <= 1'b0;
      withdrawn_window <= '0;
      withdrawn_channel <= '0;
      handoff_valid_last <= 1'b0;
      cancel_expected <= 1'b0;
      cancel_expected_channel <= '0;
    end else begin
      handoff_valid_last <= handoff_valid;
      cancel_expected <= record_leaves && (search_valid && !search_offer_withdrawn
          && built_channel == search.channel || search_running && !search_running_withdrawn
          && built_channel == search_running_channel);
      cancel_expected_channel <= built_channel;
      if (!search_valid || search_ready) begin
        search_offer_withdrawn <= 1'b0;
      end else if (record_leaves && built_channel == search.channel) begin
        search_offer_withdrawn <= 1'b1;
      end
      if (record_leaves && built_channel == search_running_channel) begin
        search_running_withdrawn <= 1'b1;
      end
      if (withdrawn_window != '0) withdrawn_window <= withdrawn_window - 1'b1;
      if (result_valid && result_ready && result_from_request) begin
        search_running <= 1'b0;
        if (!(result_named && search_running && !search_running_withdrawn
            && result_channel == search_running_channel)) begin
          withdrawn_window  <= ResultTaskCycles;
          withdrawn_channel <= result_channel;
        end
      end
      // A request taken with its cancel is dropped by the engine and never runs
      if (search_valid && search_ready && !(cancel_valid && cancel_channel == search.channel)) begin
        search_running <= 1'b1;
        search_running_channel <= search.channel;
        search_running_withdrawn <= search_offer_withdrawn
            || (record_leaves && built_channel == search.channel);
      end
    end
  end

  // Check that the result of a withdrawn request changes nothing in the task that takes it
  a_withdrawn_result_dropped :
  assert property (@(posedge clk) disable iff (rst)
    withdrawn_window != '0 |-> !(built_valid && built_channel == withdrawn_channel)
      && !(handoff_valid && !handoff_valid_last))
  else $error("%m: result of a withdrawn search request changed channel %0d", withdrawn_channel);

  // Check that a withdrawn request held at the port or by the engine is cancelled in the next cycle,
  // and that no other cancel is sent
  a_cancel_sent :
  assert property (@(posedge clk) disable iff (rst)
    cancel_expected |-> cancel_valid && cancel_channel == cancel_expected_channel)
  else $error("%m: withdrawn search request of channel %0d not cancelled", cancel_expected_channel);

  a_cancel_has_request :
  assert property (@(posedge clk) disable iff (rst) cancel_valid |-> cancel_expected)
  else $error("%m: cancel of channel %0d without a withdrawn request", cancel_channel);

  a_cancel_taken :
  assert property (@(posedge clk) disable iff (rst) cancel_valid |-> cancel_ready)
  else $error("%m: cancel of channel %0d not taken", cancel_channel);

  // Check the handshakes of the outputs
  a_commit_stable :
  assert property (@(posedge clk) disable iff (rst)
    commit_valid && !commit_ready |=> commit_valid && $stable(
      commit
  ))
  else $error("%m: commit changed or withdrawn before it was taken");

  a_handoff_stable :
  assert property (@(posedge clk) disable iff (rst)
    handoff_valid && !handoff_ready |=> handoff_valid && $stable(
      handoff
  ))
  else $error("%m: handoff request changed or withdrawn before it was taken");

  a_search_stable :
  assert property (@(posedge clk) disable iff (rst)
    search_valid && !search_ready |=> search_valid && $stable(
      search
  ))
  else $error("%m: search request changed or withdrawn before it was taken");

  a_record_stable :
  assert property (@(posedge clk) disable iff (rst)
    record_valid && !record_ready |=> record_valid && $stable(
      record
  ))
  else $error("%m: event record changed or withdrawn before it was taken");

  // Check that nothing moves in reset once the reset has reached the flops
  a_no_transfer_in_reset :
  assert property (@(posedge clk) rst && reset_flopped |-> !idu_event_ready && !loop_event_ready && !result_ready && !handoff_result_ready &&
      !commit_valid && !handoff_valid && !search_valid && !record_valid && !cancel_valid)
  else $error("%m: a port moves during reset");

  // Check the unit control answers
  a_done_follows_switch :
  assert property (@(posedge clk) disable iff (rst) switch_valid |=> done_valid)
  else $error("%m: switch not reported done on the next cycle");

  a_ack_has_abort :
  assert property (@(posedge clk) disable iff (rst) abort_ack_valid |-> aborts_open != '0 || abort_valid)
  else $error("%m: abort acknowledged that was never sent");

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (rst) abort_age < 13'(AckLimitCycles))
  else $error("%m: abort waited %0d cycles for its acknowledge", AckLimitCycles);

  // Check that no switch arrives while the switch words are cleared after reset, which holds
  // because no channel runs then
  a_no_switch_in_init :
  assert property (@(posedge clk) disable iff (rst) !engine_ready |-> !switch_valid)
  else $error("%m: switch during the initialization after reset");

  a_one_input_at_a_time :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {idu_event_ready, loop_event_ready, result_ready, handoff_result_ready}
  ))
  else $error("%m: two inputs taken in one cycle");

  a_idle_takes_nothing :
  assert property (@(posedge clk) disable iff (rst) engine_busy |-> !result_ready)
  else $error("%m: acquisition result taken while a task runs");

  // Check that an event is taken only by the task that reads it
  a_event_in_task :
  assert property (@(posedge clk) disable iff (rst)
    idu_event_ready || loop_event_ready |-> engine_busy)
  else $error("%m: event taken outside its task");

  // Check that a handoff result is taken only by the task that reads it, and is still offered then
  a_handoff_result_in_task :
  assert property (@(posedge clk) disable iff (rst)
    handoff_result_ready |-> engine_busy && handoff_result_valid)
  else $error("%m: handoff result taken outside its task or after it was withdrawn");

endmodule

bind chp_seq chp_seq_checker seq_checker (
    .clk(clk),
    .rst(rst),
    .commit_valid(commits.valid),
    .commit_ready(commits.ready),
    .commit(commits.payload),
    .handoff_valid(handoff_requests.valid),
    .handoff_ready(handoff_requests.ready),
    .handoff(handoff_requests.payload),
    .search_valid(acq_requests.valid),
    .search_ready(acq_requests.ready),
    .search(acq_requests.payload),
    .record_valid(event_records.valid),
    .record_ready(event_records.ready),
    .record(event_records.record),
    .result_valid(acq_results.valid),
    .result_named(acq_results.payload.named_channel),
    .result_from_request(acq_results.payload.from_request),
    .result_channel(acq_results.payload.channel),
    // Records as they are built, ahead of the record queue
    .built_valid(record_now),
    .built_channel(task_channel),
    .built_search_pending(next.search_pending),
    .idu_event_ready(idu_events.ready),
    .loop_event_ready(loop_events.ready),
    .result_ready(acq_results.ready),
    .handoff_result_valid(handoff_results.valid),
    .handoff_result_ready(handoff_results.ready),
    .switch_valid(ctrl.switch_valid),
    .done_valid(ctrl.done_valid),
    .abort_valid(ctrl.abort_valid),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .cancel_valid(acq_cancels.valid),
    .cancel_ready(acq_cancels.ready),
    .cancel_channel(acq_cancels.payload),
    .engine_busy(engine.busy),
    .engine_ready(engine.init_done)
);

// Records after an abort carry the abort's task number and may come before the next start, so they
// are held to the task number alone
bind chp_seq chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) seq_record_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(event_records.valid && !event_records.record.header.flags[chp_pkg::SeqAfterAbortBit]),
    .item_channel(event_records.record.header.channel),
    .item_task(event_records.record.header.task_num)
);

bind chp_seq chp_abort_tag_checker #(
    .NumChannels(NumChannels),
    .CheckClosed(1'b0)
) seq_after_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(event_records.valid && event_records.record.header.flags[chp_pkg::SeqAfterAbortBit]),
    .item_channel(event_records.record.header.channel),
    .item_task(event_records.record.header.task_num)
);
