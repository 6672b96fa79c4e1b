// Record DMA abort drain and commit handshake

module chp_dma_abort
  import chp_pkg::*;
#(
    parameter  int unsigned NumSources     = 7,
    parameter  int unsigned OccupancyWidth = 5,
    localparam int unsigned CounterWidth   = 16,
    localparam int unsigned AnswerWidth    = 6
) (
    input logic clk,
    input logic rst,
    input logic local_rst,

    // Soft reset under way, which empties every FIFO
    input logic resetting,

    chp_unit_ctrl_if.unit ctrl,

    // Channels whose records are discarded, and whose slave records are
    output logic [MaxChannels-1:0] kill,
    output logic [MaxChannels-1:0] slave_kill,
    output logic                   slave_clear_valid,
    output channel_t               slave_clear_channel,

    // Records held and records leaving
    input logic [NumSources-1:0][OccupancyWidth-1:0] occupancy,
    input logic [NumSources-1:0]                     release_head,
    input logic                                      decide_kill,
    input logic [NumSources-1:0]                     move_killed,

    // Bursts decided and bursts answered on the write response channel
    input logic burst_issue,
    input logic burst_answer,

    // Records discarded for aborts
    output logic [CounterWidth-1:0] abort_drops,
    input  logic                    abort_drops_write
);

  logic abort_waiting;
  channel_t abort_head;
  logic abort_ack;
  logic abort_queue_ready;
  logic [$clog2(MaxChannels+1)-1:0] aborts_queued;
  logic [$clog2(MaxChannels+1)-1:0] batch;
  logic snapshot_taken;
  logic [NumSources-1:0][OccupancyWidth-1:0] remaining;
  logic regions_left;
  logic answer_phase;
  logic [AnswerWidth-1:0] unanswered;
  logic [AnswerWidth-1:0] answers_due;

  // Finish commits at once
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.done_valid <= 1'b0;
    end else begin
      ctrl.done_valid <= ctrl.switch_valid;
    end
  end

  always_ff @(posedge clk) begin
    ctrl.done_channel <= ctrl.switch_event.channel;
  end

  // Discard the records of an aborted channel until the channel starts again
  always_ff @(posedge clk) begin
    if (rst) begin
      kill <= '0;
    end else begin
      for (int unsigned c = 0; c < MaxChannels; c++) begin
        if (ctrl.switch_valid && ctrl.switch_event.started && ctrl.switch_event.channel == channel_t'(c)) begin
          kill[c] <= 1'b0;
        end
        if (ctrl.abort_valid && ctrl.abort_channel == channel_t'(c)) kill[c] <= 1'b1;
      end
    end
  end

  // Keep the slave records of a channel once its abort is acknowledged. A slave's records carry its
  // master's task, which the slave's abort leaves running, so no later start of the slave ends it.
  logic [MaxChannels-1:0] released;

  always_ff @(posedge clk) begin
    if (rst) begin
      released <= '0;
    end else begin
      for (int unsigned c = 0; c < MaxChannels; c++) begin
        if (ctrl.switch_valid && ctrl.switch_event.started && ctrl.switch_event.channel == channel_t'(c)) begin
          released[c] <= 1'b0;
        end
        if (abort_ack && abort_head == channel_t'(c)) released[c] <= 1'b1;
        if (ctrl.abort_valid && ctrl.abort_channel == channel_t'(c)) released[c] <= 1'b0;
      end
    end
  end

  assign slave_kill = kill & ~released;
  assign slave_clear_valid = abort_ack;
  assign slave_clear_channel = abort_head;

  // Acknowledge aborts in batches. When an abort reaches the head of the queue, it and every abort
  // queued behind it wait until the records held at that moment have left, and those of their
  // channels are discarded on the way out. The batch is then acknowledged one abort a cycle.
  chp_fifo #(
      .Width(ChannelWidth),
      .Depth(MaxChannels)
  ) abort_queue (
      .clk(clk),
      .rst(rst),
      .push_valid(ctrl.abort_valid),
      .push_ready(abort_queue_ready),
      .push_data(ctrl.abort_channel),
      .pop_valid(abort_waiting),
      .pop_ready(abort_ack),
      .pop_data(abort_head),
      .count(aborts_queued)
  );

  // Acknowledge once the held records have left their regions and every burst decided until then
  // has its write response. A record chosen for a burst before the abort is still written, and it
  // must reach memory before the channel can start again, so leaving the region is not enough.
  assign regions_left = remaining == '0;
  assign abort_ack = abort_waiting && snapshot_taken
                     && (resetting || (answer_phase && answers_due == '0));

  // Count the bursts that wait for their write response
  always_ff @(posedge clk) begin
    if (local_rst) begin
      unanswered <= '0;
    end else begin
      unanswered <= unanswered + AnswerWidth'(burst_issue) - AnswerWidth'(burst_answer);
    end
  end

  // Take the bursts still unanswered when the held records have left, and wait for their responses,
  // which arrive in order
  always_ff @(posedge clk) begin
    if (local_rst) begin
      answer_phase <= 1'b0;
      answers_due <= '0;
    end else if (snapshot_taken && regions_left && !answer_phase) begin
      answer_phase <= 1'b1;
      answers_due <= unanswered - AnswerWidth'(burst_answer);
    end else begin
      if (burst_answer && answers_due != '0) answers_due <= answers_due - 1'b1;
      if (abort_ack && batch == $bits(batch)'(1)) answer_phase <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      snapshot_taken <= 1'b0;
      batch <= '0;
    end else if (abort_waiting && !snapshot_taken) begin
      snapshot_taken <= 1'b1;
      batch <= aborts_queued;
    end else if (abort_ack) begin
      batch <= batch - 1'b1;
      if (batch == $bits(batch)'(1)) snapshot_taken <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (local_rst) begin
      remaining <= '0;
    end else if (abort_waiting && !snapshot_taken) begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        remaining[s] <= occupancy[s] - OccupancyWidth'(release_head[s]);
      end
    end else begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (release_head[s] && remaining[s] != '0) remaining[s] <= remaining[s] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.abort_ack_valid <= 1'b0;
    end else begin
      ctrl.abort_ack_valid <= abort_ack;
    end
  end

  always_ff @(posedge clk) begin
    ctrl.abort_ack_channel <= abort_head;
  end

  // Count the records discarded for aborts
  always_ff @(posedge clk) begin
    if (local_rst) begin
      abort_drops <= '0;
    end else if (abort_drops_write) begin
      abort_drops <= '0;
    end else begin
      logic [CounterWidth:0] total;
      total = {1'b0, abort_drops} + (CounterWidth + 1)'(decide_kill)
              + (CounterWidth + 1)'($countones(move_killed));
      abort_drops <= total[CounterWidth] ? '1 : total[CounterWidth-1:0];
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{abort_queue_ready, ctrl.switch_event};

endmodule
