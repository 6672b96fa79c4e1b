// Channel sequencer

module chp_seq
  import chp_pkg::*;
  import chp_seq_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,

    // Events, results and requests
    chp_stream_if.sink   idu_events,
    chp_stream_if.sink   loop_events,
    chp_stream_if.sink   acq_results,
    chp_stream_if.source acq_requests,
    chp_stream_if.source acq_cancels,
    chp_stream_if.source handoff_requests,
    chp_stream_if.sink   handoff_results,

    // Register file
    chp_stream_if.source  commits,
    chp_unit_ctrl_if.unit ctrl,
    chp_csr_if.unit       csr,

    // Watched buses
    chp_cfg_if.monitor    cfg,
    chp_stream_if.monitor dumps,
    chp_rate_if.sink      rates,
    chp_time_if.sink      time_bus,

    // Event records
    chp_record_if.source event_records
);

  seq_settings_t settings;
  logic command_valid;
  channel_t command_channel;
  logic [1:0] command_op;
  logic command_take;
  logic record_built;
  logic [15:0] next_sequence;
  logic record_overflow;
  logic result_dropped;
  logic command_refused;

  logic [NumChannels-1:0] anchor_enable;
  logic anchor_forget;
  logic anchor_read;
  channel_t anchor_channel;
  logic [1:0] anchor_select;
  logic [63:0] anchor_data;
  logic [NumChannels-1:0] anchor_valid;
  logic switch_write;
  channel_t switch_channel;
  logic [15:0] switch_value;
  logic generator_read;
  channel_t generator_channel;
  logic [2:0] generator_word;
  logic generator_read_ok;
  logic [GeneratorWidth-1:0] generator_data;
  logic generator_load;
  logic [2:0] generator_load_word;
  logic generator_used;
  logic [NumChannels-1:0] generator_valid;

  logic commit_busy;
  channel_t commit_channel;
  logic handoff_busy;
  logic search_busy;
  channel_t task_channel;
  channel_state_t current;
  channel_state_t next;
  logic send_commit;
  logic send_handoff_result;
  logic send_handoff_anchor;
  logic send_search;
  logic record_now;
  cause_e cause;
  acq_result_t result_held;
  rx_time_t anchor_time;
  generation_t switch_generation;
  task_num_t switch_task;
  logic after_abort_here;
  logic anchor_valid_here;
  logic abort_done;
  logic abort_release;
  channel_t abort_release_channel;
  logic abort_holding;

  chp_seq_csr registers (
      .clk(clk),
      .rst(rst),
      .csr(csr),
      .settings(settings),
      .command_valid(command_valid),
      .command_channel(command_channel),
      .command_op(command_op),
      .command_take(command_take),
      .record_built(record_built),
      .record_overflow(record_overflow),
      .record_dropped(event_records.dropped),
      .result_dropped(result_dropped),
      .command_refused(command_refused),
      .next_sequence(next_sequence)
  );

  chp_seq_watch #(
      .NumChannels(NumChannels)
  ) watch (
      .clk(clk),
      .rst(rst),
      .dumps(dumps),
      .rates(rates),
      .cfg(cfg),
      .anchor_enable(anchor_enable),
      .anchor_forget(anchor_forget),
      .anchor_forget_channel(anchor_channel),
      .anchor_read(anchor_read),
      .anchor_channel(anchor_channel),
      .anchor_select(anchor_select),
      .anchor_data(anchor_data),
      .anchor_valid(anchor_valid),
      .switch_write(switch_write),
      .switch_channel(switch_channel),
      .switch_value(switch_value),
      .generator_read(generator_read),
      .generator_channel(generator_channel),
      .generator_word(generator_word),
      .generator_read_ok(generator_read_ok),
      .generator_data(generator_data),
      .generator_valid(generator_valid)
  );

  chp_seq_engine #(
      .NumChannels(NumChannels)
  ) engine (
      .clk(clk),
      .rst(rst),
      .settings(settings),
      .ms_tick(time_bus.ms_tick),
      .command_valid(command_valid),
      .command_channel(command_channel),
      .command_op(command_op),
      .command_take(command_take),
      .idu_events(idu_events),
      .loop_events(loop_events),
      .acq_results(acq_results),
      .acq_cancels(acq_cancels),
      .handoff_results(handoff_results),
      .ctrl(ctrl),
      .anchor_enable(anchor_enable),
      .anchor_forget(anchor_forget),
      .anchor_read(anchor_read),
      .anchor_channel(anchor_channel),
      .anchor_select(anchor_select),
      .anchor_data(anchor_data),
      .anchor_valid(anchor_valid),
      .switch_write(switch_write),
      .switch_channel(switch_channel),
      .switch_value(switch_value),
      .generator_read(generator_read),
      .generator_channel(generator_channel),
      .generator_word(generator_word),
      .generator_read_ok(generator_read_ok),
      .generator_load(generator_load),
      .generator_load_word(generator_load_word),
      .generator_used(generator_used),
      .generator_valid(generator_valid),
      .commit_busy(commit_busy),
      .commit_channel(commit_channel),
      .handoff_busy(handoff_busy),
      .search_busy(search_busy),
      .search_ready(acq_requests.ready),
      .task_channel(task_channel),
      .current(current),
      .next(next),
      .send_commit(send_commit),
      .send_handoff_result(send_handoff_result),
      .send_handoff_anchor(send_handoff_anchor),
      .send_search(send_search),
      .record_now(record_now),
      .cause(cause),
      .result_held(result_held),
      .anchor_time(anchor_time),
      .switch_generation(switch_generation),
      .switch_task(switch_task),
      .after_abort_here(after_abort_here),
      .anchor_valid_here(anchor_valid_here),
      .abort_done(abort_done),
      .abort_release(abort_release),
      .abort_release_channel(abort_release_channel),
      .abort_holding(abort_holding),
      .result_dropped(result_dropped),
      .command_refused(command_refused)
  );

  chp_seq_output output_registers (
      .clk(clk),
      .rst(rst),
      .settings(settings),
      .sample_index(time_bus.sample_index),
      .task_channel(task_channel),
      .current(current),
      .next(next),
      .send_commit(send_commit),
      .send_handoff_result(send_handoff_result),
      .send_handoff_anchor(send_handoff_anchor),
      .send_search(send_search),
      .result_held(result_held),
      .anchor_time(anchor_time),
      .anchor_freq(anchor_data[PhaseWidth-1:0]),
      .anchor_valid_here(anchor_valid_here),
      .generator_load(generator_load),
      .generator_load_word(generator_load_word),
      .generator_data(generator_data),
      .generator_valid_here(generator_used),
      .commits(commits),
      .handoff_requests(handoff_requests),
      .acq_requests(acq_requests),
      .commit_busy(commit_busy),
      .commit_channel(commit_channel),
      .handoff_busy(handoff_busy),
      .search_busy(search_busy)
  );

  chp_seq_records records (
      .clk(clk),
      .rst(rst),
      .sample_index(time_bus.sample_index),
      .sequence_num(next_sequence),
      .task_channel(task_channel),
      .old_stage(current.stage),
      .new_stage(next.stage),
      .search_pending(next.search_pending),
      .step(next.step),
      .retries(next.retries),
      .reacquisitions(next.reacquisitions),
      .nh_phase(next.nh_phase),
      .record_now(record_now),
      .cause(cause),
      .switch_generation(switch_generation),
      .switch_task(switch_task),
      .after_abort_here(after_abort_here),
      .abort_done(abort_done),
      .abort_release(abort_release),
      .abort_release_channel(abort_release_channel),
      .abort_holding(abort_holding),
      .record_built(record_built),
      .record_overflow(record_overflow),
      .event_records(event_records)
  );

endmodule
