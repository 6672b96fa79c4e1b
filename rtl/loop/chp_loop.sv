// Loop engine

module chp_loop
  import chp_pkg::*;
  import chp_loop_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic                 clk,
    input logic                 rst,
          chp_stream_if.sink    packets,
          chp_rate_if.source    rates,
          chp_cfg_if.sink       cfg,
          chp_unit_ctrl_if.unit ctrl,
          chp_record_if.source  loop_records,
          chp_stream_if.source  events,
          chp_csr_if.unit       csr,
          chp_stream_if.sink    handoff_requests,
          chp_stream_if.source  handoff_results
);

  logic [ArrivalWidth-1:0] now;

  logic cfg_read_enable;
  channel_t cfg_read_channel;
  logic cfg_read_slot;
  slot_word_t cfg_read_word;
  logic [31:0] cfg_read_data;
  logic cfg_lock_valid;
  channel_t cfg_lock_channel;
  logic cfg_lock_slot;
  logic cfg_lock_copying;
  channel_t cfg_take_channel;
  logic cfg_take_slot;
  logic [NumChannels-1:0][1:0] filled;
  logic [NumChannels-1:0][1:0] pair;
  logic [NumChannels-1:0] switch_slot;
  float_t [GlobalCount-1:0] globals;
  gain_set_t [GainSetCount-1:0] gain_sets;

  logic seed_valid;
  channel_t seed_channel;
  generation_t seed_generation;
  task_num_t seed_task;

  logic job_valid;
  logic job_ready;
  job_t job;
  logic superseded;
  logic stale_dropped;
  logic [6:0] waiting;

  logic finish_valid;
  channel_t finish_channel;
  generation_t finish_generation;
  logic busy;
  logic long_job;
  logic job_done;
  logic fault_seen;
  logic stale_seen;
  logic unsupported_seen;
  logic latency_valid;
  logic [ArrivalWidth-1:0] latency;
  logic record_dropped;

  logic handoff_valid;
  logic handoff_start;
  float_t handoff_early;
  float_t handoff_late;
  float_t handoff_peak;
  float_t handoff_below;
  float_t handoff_above;
  float_t handoff_carrier;
  float_t handoff_elapsed;
  float_t handoff_half;
  float_t handoff_left;
  logic handoff_capture;
  float_t handoff_value_a;
  float_t handoff_value_b;
  logic handoff_finish;
  logic handoff_fault;

  // Free-running cycle count for arrival stamps
  always_ff @(posedge clk) begin
    if (rst) begin
      now <= '0;
      record_dropped <= 1'b0;
    end else begin
      now <= now + 1'b1;
      record_dropped <= loop_records.dropped;
    end
  end

  chp_loop_cfg_store #(
      .NumChannels(NumChannels)
  ) cfg_store (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .read_enable(cfg_read_enable),
      .read_channel(cfg_read_channel),
      .read_slot(cfg_read_slot),
      .read_word(cfg_read_word),
      .read_data(cfg_read_data),
      .lock_valid(cfg_lock_valid),
      .lock_channel(cfg_lock_channel),
      .lock_slot(cfg_lock_slot),
      .take_channel(cfg_take_channel),
      .take_slot(cfg_take_slot),
      .lock_copying(cfg_lock_copying),
      .filled(filled),
      .pair(pair)
  );

  chp_loop_control #(
      .NumChannels(NumChannels)
  ) control (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl),
      .pair(pair),
      .finish_valid(finish_valid),
      .finish_channel(finish_channel),
      .finish_generation(finish_generation),
      .seed_valid(seed_valid),
      .seed_channel(seed_channel),
      .seed_generation(seed_generation),
      .seed_task(seed_task),
      .switch_slot(switch_slot)
  );

  chp_loop_queue #(
      .NumChannels(NumChannels)
  ) queue (
      .clk(clk),
      .rst(rst),
      .now(now),
      .packet_valid(packets.valid),
      .packet_ready(packets.ready),
      .packet(packets.payload),
      .seed_valid(seed_valid),
      .seed_channel(seed_channel),
      .seed_generation(seed_generation),
      .seed_task(seed_task),
      .abort_valid(ctrl.abort_valid),
      .abort_channel(ctrl.abort_channel),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .superseded(superseded),
      .stale_dropped(stale_dropped),
      .waiting(waiting)
  );

  chp_loop_sequencer #(
      .NumChannels(NumChannels)
  ) sequencer (
      .clk(clk),
      .rst(rst),
      .now(now),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .cfg_read_enable(cfg_read_enable),
      .cfg_read_channel(cfg_read_channel),
      .cfg_read_slot(cfg_read_slot),
      .cfg_read_word(cfg_read_word),
      .cfg_read_data(cfg_read_data),
      .filled(filled),
      .switch_slot(switch_slot),
      .globals(globals),
      .gain_sets(gain_sets),
      .cfg_lock_valid(cfg_lock_valid),
      .cfg_lock_channel(cfg_lock_channel),
      .cfg_lock_slot(cfg_lock_slot),
      .cfg_take_channel(cfg_take_channel),
      .cfg_take_slot(cfg_take_slot),
      .cfg_lock_copying(cfg_lock_copying),
      .abort_valid(ctrl.abort_valid),
      .abort_channel(ctrl.abort_channel),
      .handoff_valid(handoff_valid),
      .handoff_start(handoff_start),
      .handoff_early(handoff_early),
      .handoff_late(handoff_late),
      .handoff_peak(handoff_peak),
      .handoff_below(handoff_below),
      .handoff_above(handoff_above),
      .handoff_carrier(handoff_carrier),
      .handoff_elapsed(handoff_elapsed),
      .handoff_half(handoff_half),
      .handoff_left(handoff_left),
      .handoff_capture(handoff_capture),
      .handoff_value_a(handoff_value_a),
      .handoff_value_b(handoff_value_b),
      .handoff_finish(handoff_finish),
      .handoff_fault(handoff_fault),
      .rate_valid(rates.valid),
      .rate_write(rates.write),
      .record_valid(loop_records.valid),
      .record(loop_records.record),
      .event_valid(events.valid),
      .event_ready(events.ready),
      .event_out(events.payload),
      .finish_valid(finish_valid),
      .finish_channel(finish_channel),
      .finish_generation(finish_generation),
      .busy(busy),
      .long_job(long_job),
      .job_done(job_done),
      .fault_seen(fault_seen),
      .stale_seen(stale_seen),
      .unsupported_seen(unsupported_seen),
      .latency_valid(latency_valid),
      .latency(latency)
  );

  chp_loop_handoff handoff (
      .clk(clk),
      .rst(rst),
      .requests(handoff_requests),
      .results(handoff_results),
      .job_valid(handoff_valid),
      .job_start(handoff_start),
      .operand_early(handoff_early),
      .operand_late(handoff_late),
      .operand_peak(handoff_peak),
      .operand_below(handoff_below),
      .operand_above(handoff_above),
      .operand_carrier(handoff_carrier),
      .operand_elapsed(handoff_elapsed),
      .operand_half(handoff_half),
      .operand_left(handoff_left),
      .capture_valid(handoff_capture),
      .capture_a(handoff_value_a),
      .capture_b(handoff_value_b),
      .finish_valid(handoff_finish),
      .finish_fault(handoff_fault)
  );

  chp_loop_csr registers (
      .clk(clk),
      .rst(rst),
      .csr(csr),
      .waiting(waiting),
      .busy(busy),
      .job_done(job_done),
      .fault_seen(fault_seen),
      .fault_channel(finish_channel),
      .stale_seen(stale_seen),
      .stale_dropped(stale_dropped),
      .superseded(superseded),
      .unsupported_seen(unsupported_seen),
      .record_dropped(record_dropped),
      .latency_valid(latency_valid),
      .latency(latency),
      .globals(globals),
      .gain_sets(gain_sets)
  );

endmodule
