// IDU checker

module chp_idu_checker
  import chp_pkg::*;
(
    input logic           clk,
    input logic           rst,
    input logic           dump_valid,
    input logic           dump_ready,
    input dump_t          dump_payload,
    input logic           packet_valid,
    input logic           packet_ready,
    input packet_t        packet_payload,
    input logic           event_valid,
    input logic           event_ready,
    input event_t         event_payload,
    input logic           front_busy,
    input logic           packet_push,
    input logic           packet_push_ready,
    input logic           dump_record_due,
    input logic           pair_valid,
    input logic           start,
    input channel_t       start_channel,
    input logic           next_slot,
    input logic     [1:0] busy,
    input channel_t       job_channel_0,
    input channel_t       job_channel_1,
    input logic           prefetch,
    input channel_t       prefetch_channel,
    input logic           track_write,
    input channel_t       track_write_channel,
    input logic           cfg_ready,
    input logic           step_shared,
    input logic           multiply_shared,
    input logic           cordic_refused,
    input logic           sums_symbol,
    input logic           sums_square_done,
    input logic           sums_power,
    input logic           sums_read,
    input logic           search_start,
    input logic           search_running
);

  // Check that no dump is taken during reset or inside a window
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !dump_ready)
  else $error("%m: dump port open during reset");
  a_one_dump_per_window :
  assert property (@(posedge clk) disable iff (rst) front_busy |-> !dump_ready)
  else $error("%m: dump taken inside the integration window");

  // Check the handshakes on both sides
  a_dump_held :
  assert property (@(posedge clk) disable iff (rst)
      dump_valid && !dump_ready |=> dump_valid && $stable(
      dump_payload
  ))
  else $error("%m: dump withdrawn or changed before it was taken");
  a_packet_held :
  assert property (@(posedge clk) disable iff (rst)
      packet_valid && !packet_ready |=> packet_valid && $stable(
      packet_payload
  ))
  else $error("%m: packet withdrawn or changed before it was taken");
  a_event_held :
  assert property (@(posedge clk) disable iff (rst)
      event_valid && !event_ready |=> event_valid && $stable(
      event_payload
  ))
  else $error("%m: event withdrawn or changed before it was taken");

  // Check that the packet queue always has room for a finished job
  a_packet_room :
  assert property (@(posedge clk) disable iff (rst) packet_push |-> packet_push_ready)
  else $error("%m: packet lost on a full queue");

  // Check that the two record sources never meet
  a_one_record :
  assert property (@(posedge clk) disable iff (rst) !(dump_record_due && pair_valid))
  else $error("%m: dump record and pair record in one cycle");

  // Check that a job never overwrites a busy context or follows its own channel too closely
  a_context_free :
  assert property (@(posedge clk) disable iff (rst) start |-> !busy[next_slot])
  else $error("%m: job context overwritten");
  a_channel_spacing :
  assert property (@(posedge clk) disable iff (rst)
      start |-> !(busy[0] && job_channel_0 == start_channel) && !(busy[1] && job_channel_1 == start_channel))
  else $error("%m: two dumps of channel %0d in the pipeline", start_channel);

  a_track_read_after_write :
  assert property (@(posedge clk) disable iff (rst)
      prefetch |-> !(busy[0] && job_channel_0 == prefetch_channel)
      && !(busy[1] && job_channel_1 == prefetch_channel)
      && !(track_write && track_write_channel == prefetch_channel))
  else
    $error("%m: tracking state of channel %0d read before its last job wrote it", prefetch_channel);

  // Check that the two jobs never reach one step of the shared datapath together
  a_step_shared :
  assert property (@(posedge clk) disable iff (rst) !step_shared)
  else $error("%m: two jobs on one step of the discriminator schedule");

  a_multiply_shared :
  assert property (@(posedge clk) disable iff (rst) !multiply_shared)
  else $error("%m: C/N0 square and discriminator job on the shared multiplier");

  // Check that no CORDIC operation meets one that returns to the first stage
  a_cordic_ring :
  assert property (@(posedge clk) disable iff (rst) !cordic_refused)
  else $error("%m: CORDIC operation issued while the ring takes one back");

  // Track the sums that the shared adders have only half written. The interval sums and the block
  // sum are partial from the symbol step to the pilot step, and the block power from its first
  // square to its second.
  logic interval_partial;
  logic block_partial;
  logic power_partial;

  always_ff @(posedge clk) begin
    if (rst) begin
      interval_partial <= 1'b0;
      block_partial <= 1'b0;
      power_partial <= 1'b0;
    end else begin
      if (sums_symbol) begin
        interval_partial <= 1'b1;
        block_partial <= 1'b1;
      end
      if (sums_square_done) begin
        interval_partial <= 1'b0;
        block_partial <= 1'b0;
        power_partial <= 1'b1;
      end
      if (sums_power) begin
        power_partial <= 1'b0;
      end
    end
  end

  // Check that the job hand-off and the state write never take a partial sum
  a_sums_complete :
  assert property (@(posedge clk) disable iff (rst)
      sums_read |-> !interval_partial && !block_partial && !power_partial)
  else $error("%m: integration state read while it holds a partial sum");

  // Check that a search ends before the next one starts, so that a read never meets an older write
  a_search_apart :
  assert property (@(posedge clk) disable iff (rst) search_start |-> !search_running)
  else $error("%m: NH20 search started while the last one still runs");

  a_cfg_ready :
  assert property (@(posedge clk) disable iff (rst) !cfg_ready |-> dump_valid && dump_ready)
  else $error("%m: configuration bus held without a dump lookup");

endmodule

bind chp_idu chp_idu_checker idu_checker (
    .clk(clk),
    .rst(rst),
    .dump_valid(dumps.valid),
    .dump_ready(dumps.ready),
    .dump_payload(dumps.payload),
    .packet_valid(packets.valid),
    .packet_ready(packets.ready),
    .packet_payload(packets.payload),
    .event_valid(events.valid),
    .event_ready(events.ready),
    .event_payload(events.payload),
    .front_busy(front_busy),
    .packet_push(packet_push),
    .packet_push_ready(packet_push_ready),
    .dump_record_due(dump_record_due),
    .pair_valid(pair_valid),
    .start(discriminate.start),
    .start_channel(discriminate.start_job.channel),
    .next_slot(discriminate.next_slot),
    .busy(busy),
    .job_channel_0(discriminate.job_q[0].channel),
    .job_channel_1(discriminate.job_q[1].channel),
    .prefetch(discriminate.prefetch),
    .prefetch_channel(discriminate.prefetch_channel),
    .track_write(discriminate.status_valid),
    .track_write_channel(discriminate.status_channel),
    .cfg_ready(cfg.ready),
    .step_shared((discriminate.at_cycle[0] & discriminate.at_cycle[1]) != '0),
    .multiply_shared(square_turn && job_multiply_busy),
    .cordic_refused(discriminate.normal_valid && !discriminate.cordic_ready),
    .sums_symbol(sums.symbol),
    .sums_square_done(sums.square_done),
    .sums_power(sums.power),
    .sums_read(discriminate.start || state_ram.write),
    .search_start(nh20_search.start),
    .search_running(nh20_search.running)
);

bind chp_idu chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) idu_packet_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(packets.valid && packets.ready),
    .item_channel(8'(packets.payload.channel)),
    .item_task(packets.payload.task_num)
);

bind chp_idu chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) idu_symbol_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(symbols.valid && symbols.ready),
    .item_channel(8'(symbols.payload.channel)),
    .item_task(symbols.payload.task_num)
);

// Pair records carry the task number of the dump that completed them, master or slave, so only
// dump records are checked. A slave's dump records are left out too, because they carry the
// master's task number, and a slave aborted by its pairing runs on without a start of its own.
bind chp_idu chp_abort_tag_checker #(
    .NumChannels(NumChannels)
) idu_record_abort_checker (
    .clk(clk),
    .rst(rst),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .item_valid(dump_records.valid && dump_records.record.header.record_type == RecordDump
                && !dump_records.record.header.flags[0]),
    .item_channel(dump_records.record.header.channel),
    .item_task(dump_records.record.header.task_num)
);
