// Channel sequencer record queue

module chp_seq_records
  import chp_pkg::*;
  import chp_seq_pkg::*;
(
    input logic clk,
    input logic rst,

    input rx_time_t    sample_index,
    // Records built so far, whose low bits number the next record
    input logic [15:0] sequence_num,

    // Transition of the engine's compute cycle
    input channel_t                       task_channel,
    input stage_e                         old_stage,
    input stage_e                         new_stage,
    input logic                           search_pending,
    input logic        [   StepWidth-1:0] step,
    input logic        [  CountWidth-1:0] retries,
    input logic        [  CountWidth-1:0] reacquisitions,
    input logic        [NhPhaseWidth-1:0] nh_phase,
    input logic                           record_now,
    input cause_e                         cause,
    input generation_t                    switch_generation,
    input task_num_t                      switch_task,
    input logic                           after_abort_here,

    // Abort acknowledge, held until every earlier record has gone to the DMA
    input  logic     abort_done,
    output logic     abort_release,
    output channel_t abort_release_channel,
    output logic     abort_holding,

    // Counts for the registers
    output logic record_built,
    output logic record_overflow,

    chp_record_if.source event_records
);

  localparam int unsigned SlotWidth = $clog2(RecordQueueDepth);
  localparam int unsigned FillWidth = $clog2(RecordQueueDepth + 1);
  localparam int unsigned EntryWidth = $bits(stage_record_t);

  stage_record_t entry;
  stage_record_t head;
  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] read_slot;
  logic [FillWidth-1:0] stored;
  logic drained;
  logic presenting;
  logic push;
  logic fetch;
  logic take;
  logic [EntryWidth-1:0] read_data;
  channel_t holding_channel;

  // Build the entry of this cycle's transition
  always_comb begin
    entry.after_abort = after_abort_here;
    entry.sequence_num = sequence_num;
    entry.generation = switch_generation;
    entry.task_num = switch_task;
    entry.channel = task_channel;
    entry.time_stamp = sample_index;
    entry.reacquisitions = reacquisitions;
    entry.retries = retries;
    entry.step = step;
    entry.cause = cause;
    entry.search_pending = search_pending;
    entry.old_stage = old_stage;
    entry.new_stage = new_stage;
    entry.nh_phase = nh_phase;
  end

  // Write a new record, else read the next one into the port when it is free or taken now.
  // A record that finds the queue full is lost and counted.
  assign take = event_records.valid && event_records.ready;
  assign push = record_now && stored != FillWidth'(RecordQueueDepth);
  assign fetch = !push && stored != '0 && (!presenting || take);
  assign record_built = record_now;
  assign record_overflow = record_now && !push;

  chp_ram_1p #(
      .Words(RecordQueueDepth),
      .Width(EntryWidth)
  ) queue (
      .clk(clk),
      .enable(push || fetch),
      .write(push),
      .address(push ? write_slot : read_slot),
      .write_data(entry),
      .read_data(read_data)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      write_slot <= '0;
      read_slot <= '0;
      stored <= '0;
      presenting <= 1'b0;
    end else begin
      if (push) write_slot <= write_slot + 1'b1;
      if (fetch) read_slot <= read_slot + 1'b1;
      stored <= stored + FillWidth'(push) - FillWidth'(fetch);
      if (fetch) presenting <= 1'b1;
      else if (take) presenting <= 1'b0;
    end
  end

  // Present the head record, whose constant fields need no storage
  assign head = stage_record_t'(read_data);

  always_comb begin
    event_records.valid = presenting;
    event_records.record = '0;
    event_records.record.header.record_type = RecordEvent;
    event_records.record.header.channel = 8'(head.channel);
    event_records.record.header.generation = head.generation;
    event_records.record.header.task_num = head.task_num;
    event_records.record.header.sequence_num = head.sequence_num;
    event_records.record.header.flags[SeqAfterAbortBit] = head.after_abort;
    event_records.record.time_stamp = head.time_stamp;
    event_records.record.payload[0] = {
      20'd0,
      4'(head.reacquisitions),
      4'd0,
      4'(head.retries),
      5'd0,
      3'(head.step),
      3'd0,
      5'(head.cause),
      head.search_pending,
      3'(head.old_stage),
      1'b0,
      3'(head.new_stage),
      4'd0,
      EventStageChange
    };
    event_records.record.payload[1] = 64'(head.nh_phase);
  end

  // Hold an abort acknowledge until the queue and the port are empty, which takes every record
  // built up to the abort, its own included. The DMA discards them under its abort mark, which a
  // start clears only after every acknowledge.
  assign drained = stored == '0 && !push && (!presenting || take);

  always_comb begin
    abort_release = 1'b0;
    abort_release_channel = holding_channel;
    if (abort_done) begin
      abort_release = drained;
      abort_release_channel = task_channel;
    end else if (abort_holding) begin
      abort_release = drained;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      abort_holding <= 1'b0;
    end else if (abort_done || abort_holding) begin
      abort_holding <= !drained;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_done) holding_channel <= task_channel;
  end

endmodule
