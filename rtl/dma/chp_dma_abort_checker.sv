// Record DMA abort checker

module chp_dma_abort_checker
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter int unsigned NumSources     = DmaSources,
    parameter int unsigned SourceWidth    = $clog2(DmaSources),
    parameter int unsigned MaxOutstanding = 8
) (
    input logic clk,
    input logic rst,
    input logic local_rst,
    input logic resetting,

    input logic [NumSources-1:0] channel_sources,
    input logic [NumSources-1:0] after_abort_sources,
    input logic [NumSources-1:0] slave_sources,

    input logic     switch_valid,
    input switch_t  switch_event,
    input logic     abort_valid,
    input channel_t abort_channel,
    input logic     abort_ack_valid,
    input channel_t abort_ack_channel,

    // Channels whose records, and whose slave records, are discarded
    input logic [MaxChannels-1:0] kill,
    input logic [MaxChannels-1:0] slave_kill,

    // Bursts in decision order, record reads of the burst engine and write responses
    input logic                   decide_issue,
    input logic                   export_issue,
    input logic                   engine_load,
    input logic                   engine_export,
    input logic [SourceWidth-1:0] engine_source,
    input logic [            2:0] read_beat,
    input logic [           63:0] record_beat,
    input logic                   burst_answer
);

  localparam int unsigned QueueDepth = 2 * MaxOutstanding;
  localparam int unsigned PointerWidth = $clog2(QueueDepth);

  typedef logic [MaxChannels-1:0] channel_mask_t;

  logic header_due;
  logic [SourceWidth-1:0] header_source;
  record_header_t header;
  logic header_checked;
  channel_mask_t burst_channels[QueueDepth];
  logic [PointerWidth-1:0] head;
  logic [PointerWidth-1:0] tail;
  logic [PointerWidth:0] count;
  channel_mask_t unanswered;

  // Take the header beat one cycle after its read, with the RAM latency
  always_ff @(posedge clk) begin
    if (local_rst) begin
      header_due <= 1'b0;
    end else begin
      header_due <= engine_load && !engine_export && read_beat == 3'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_load) begin
      header_source <= engine_source;
    end
  end

  assign header = record_header_t'(record_beat);
  // Records of work begun after an abort are written whatever the aborts, so they are left out. So
  // are a paired slave's records, which belong to its master's task and are written again once
  // the slave's own abort is acknowledged.
  assign header_checked = header_due && channel_sources[header_source]
      && !(after_abort_sources[header_source] && header.flags[SeqAfterAbortBit])
      && !(slave_sources[header_source] && header.flags[0]);

  // Keep the channels of every burst until its write response, in decision order. The engine works
  // on the burst decided last, so a header joins the newest entry.
  always_ff @(posedge clk) begin
    if (local_rst) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (decide_issue || export_issue) begin
        burst_channels[tail] <= '0;
        tail <= tail + 1'b1;
      end
      if (header_checked && 32'(header.channel) < MaxChannels) begin
        burst_channels[tail-1'b1][channel_t'(header.channel)] <= 1'b1;
      end
      if (burst_answer && count != '0) begin
        head <= head + 1'b1;
      end
      count <= count + (PointerWidth + 1)'(decide_issue || export_issue)
               - (PointerWidth + 1)'(burst_answer && count != '0);
    end
  end

  always_comb begin
    unanswered = '0;
    for (int unsigned n = 0; n < QueueDepth; n++) begin
      if ((PointerWidth + 1)'(PointerWidth'(n - 32'(head))) < count) begin
        unanswered |= burst_channels[n];
      end
    end
  end

  // Keep the channels with an abort waiting for its acknowledge, as they stood at the decision of
  // the burst being read. A burst decided before an abort is still written.
  channel_mask_t waiting;
  channel_mask_t waiting_at_decision;

  always_ff @(posedge clk) begin
    if (rst) begin
      waiting <= '0;
    end else begin
      for (int unsigned c = 0; c < MaxChannels; c++) begin
        if (abort_valid && abort_channel == channel_t'(c)) waiting[c] <= 1'b1;
        if (abort_ack_valid && abort_ack_channel == channel_t'(c)) waiting[c] <= 1'b0;
      end
    end
  end

  // The marks follow the acknowledge in the cycle it is given
  always_ff @(posedge clk) begin
    if (decide_issue) begin
      waiting_at_decision <= waiting & ~(channel_mask_t'(abort_ack_valid) << abort_ack_channel);
    end
  end

  // Check the paired slave's records: discarded while the channel's abort waits, and marked only
  // where the channel is
  a_slave_discarded :
  assert property (@(posedge clk) disable iff (local_rst || resetting)
    header_due && slave_sources[header_source] && header.flags[0] && channel_sources[header_source]
    && 32'(header.channel) < MaxChannels |-> !waiting_at_decision[channel_t'(header.channel)])
  else $error("%m: slave record of channel %0d written while its abort waits", header.channel);

  a_slave_mark_within_mark :
  assert property (@(posedge clk) disable iff (rst) (slave_kill & ~kill) == '0)
  else $error("%m: slave records discarded for a channel without a mark");

  for (genvar c = 0; c < MaxChannels; c++) begin : g_channel
    a_slave_mark_at_abort :
    assert property (@(posedge clk) disable iff (rst)
      abort_valid && abort_channel == channel_t'(c) |=> slave_kill[c])
    else $error("%m: abort of channel %0d left its slave records", c);

    a_slave_release :
    assert property (@(posedge clk) disable iff (rst)
      $past(slave_kill[c]) && !slave_kill[c]
      |-> abort_ack_valid && abort_ack_channel == channel_t'(c)
          || $past(switch_valid && switch_event.started && switch_event.channel == channel_t'(c)))
    else $error("%m: slave records of channel %0d kept before its acknowledge or start", c);
  end

  logic unused_fields;
  assign unused_fields = ^{header.record_type, header.generation, header.sequence_num, header.flags};

  a_queue_bound :
  assert property (@(posedge clk) disable iff (local_rst) count <= (PointerWidth + 1)'(QueueDepth))
  else $error("%m: more than %0d bursts without a write response", QueueDepth);

  a_answer_expected :
  assert property (@(posedge clk) disable iff (local_rst) burst_answer |-> count != '0)
  else $error("%m: write response with no burst outstanding");

  // Check that an abort is acknowledged only after its channel's bursts are answered, except in a
  // soft reset, which loses the records anyway
  a_abort_after_answers :
  assert property (@(posedge clk) disable iff (local_rst || resetting)
    abort_ack_valid |-> !unanswered[abort_ack_channel])
  else $error("%m: abort of channel %0d acknowledged before its answers", abort_ack_channel);

  // Check every record leaving for memory against the acknowledged aborts. A soft reset
  // acknowledges without waiting and still completes its started bursts, so it is left out. The
  // DMA discards by channel until the next start and cannot tell tasks apart, so records after
  // that start are left to the checkers of their sources.
  chp_abort_tag_checker #(
      .NumChannels(MaxChannels),
      .CheckTask  (1'b0)
  ) record_abort_checker (
      .clk(clk),
      .rst(rst),
      .switch_valid(switch_valid),
      .switch_event(switch_event),
      .abort_ack_valid(abort_ack_valid),
      .abort_ack_channel(abort_ack_channel),
      .item_valid(header_checked && !resetting),
      .item_channel(header.channel),
      .item_task(header.task_num)
  );

endmodule

bind chp_dma chp_dma_abort_checker #(
    .NumSources(NumSources),
    .SourceWidth(SourceWidth),
    .MaxOutstanding(MaxOutstanding)
) dma_abort_checker (
    .clk(clk),
    .rst(rst),
    .local_rst(local_rst),
    .resetting(reset_state != StateRun),
    .channel_sources(ChannelSources),
    .after_abort_sources(AfterAbortSources),
    .slave_sources(SlaveSources),
    .switch_valid(ctrl.switch_valid),
    .switch_event(ctrl.switch_event),
    .abort_valid(ctrl.abort_valid),
    .abort_channel(ctrl.abort_channel),
    .kill(kill),
    .slave_kill(slave_kill),
    .abort_ack_valid(ctrl.abort_ack_valid),
    .abort_ack_channel(ctrl.abort_ack_channel),
    .decide_issue(decide_issue),
    .export_issue(export_issue),
    .engine_load(engine_load),
    .engine_export(engine_export),
    .engine_source(engine_source),
    .read_beat(read_beat),
    .record_beat(record_beat),
    .burst_answer(response || export_response)
);
