// IDU commit completion and abort drain

module chp_idu_abort
  import chp_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic                 clk,
    input logic                 rst,
          chp_unit_ctrl_if.unit ctrl,

    input logic                   front_busy,
    input logic [NumChannels-1:0] known,

    // Dump of the window, checked against an awaited switch
    input logic        check_valid,
    input channel_t    check_channel,
    input generation_t check_generation,
    input logic        check_fresh,

    // Items on the output ports, which an abort cannot withdraw
    input logic     symbol_offered,
    input channel_t symbol_offered_channel,
    input logic     packet_offered,
    input channel_t packet_offered_channel,
    input logic     event_offered,
    input channel_t event_offered_channel,

    output logic     abort_turn,
    output channel_t abort_turn_channel
);

  typedef logic [NumChannels-1:0] channel_mask_t;

  channel_mask_t abort_pending;
  channel_mask_t done_pending;
  channel_mask_t awaiting;
  generation_t awaited[NumChannels];
  task_num_t started_task[NumChannels];
  logic switch_stops;
  logic abort_active;
  channel_t abort_channel;
  logic abort_release;

  function automatic channel_t lowest(channel_mask_t mask);
    channel_t index;
    index = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (mask[c]) index = channel_t'(c);
    end
    return index;
  endfunction

  // Take one abort at a time while no dump is in the window
  assign abort_turn = !front_busy && abort_pending != '0 && !abort_active;
  assign abort_turn_channel = lowest(abort_pending);

  // A switch without a start that changes the task number is a retask whose start sample had passed,
  // so the channel stops and no dump of the new generation follows
  assign switch_stops = !ctrl.switch_event.started
      && ctrl.switch_event.task_num != started_task[ctrl.switch_event.channel];

  // Commit completion and abort drain
  always_ff @(posedge clk) begin
    if (rst) begin
      abort_pending <= '0;
      done_pending <= '0;
      awaiting <= '0;
      ctrl.done_valid <= 1'b0;
      ctrl.abort_ack_valid <= 1'b0;
    end else begin
      channel_mask_t abort_next;
      channel_mask_t done_next;
      channel_mask_t awaiting_next;
      abort_next = abort_pending;
      done_next = done_pending;
      awaiting_next = awaiting;

      ctrl.done_valid <= done_pending != '0;
      if (done_pending != '0) begin
        done_next[lowest(done_pending)] = 1'b0;
      end

      ctrl.abort_ack_valid <= abort_release;
      if (abort_turn) begin
        abort_next[lowest(abort_pending)] = 1'b0;
        if (awaiting[lowest(abort_pending)]) begin
          awaiting_next[lowest(abort_pending)] = 1'b0;
          done_next[lowest(abort_pending)] = 1'b1;
        end
      end

      if (check_valid && awaiting[check_channel]
          && (check_fresh || check_generation == awaited[check_channel])) begin
        awaiting_next[check_channel] = 1'b0;
        done_next[check_channel] = 1'b1;
      end

      if (ctrl.switch_valid && 32'(ctrl.switch_event.channel) < NumChannels) begin
        if (ctrl.switch_event.started || switch_stops || !known[ctrl.switch_event.channel]) begin
          done_next[ctrl.switch_event.channel] = 1'b1;
          awaiting_next[ctrl.switch_event.channel] = 1'b0;
        end else begin
          awaiting_next[ctrl.switch_event.channel] = 1'b1;
        end
      end

      if (ctrl.abort_valid && 32'(ctrl.abort_channel) < NumChannels) begin
        abort_next[ctrl.abort_channel] = 1'b1;
      end

      abort_pending <= abort_next;
      done_pending <= done_next;
      awaiting <= awaiting_next;
    end
  end

  // Keep the task number of every start
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < NumChannels; c++) started_task[c] <= '0;
    end else if (ctrl.switch_valid && ctrl.switch_event.started
                 && 32'(ctrl.switch_event.channel) < NumChannels) begin
      started_task[ctrl.switch_event.channel] <= ctrl.switch_event.task_num;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.switch_valid && 32'(ctrl.switch_event.channel) < NumChannels) begin
      awaited[ctrl.switch_event.channel] <= ctrl.switch_event.generation;
    end
    ctrl.done_channel <= lowest(done_pending);
    ctrl.abort_ack_channel <= abort_channel;
  end

  // Hold the acknowledge until the channel's last offered item has left
  assign abort_release = abort_active && !(symbol_offered && symbol_offered_channel == abort_channel)
      && !(packet_offered && packet_offered_channel == abort_channel)
      && !(event_offered && event_offered_channel == abort_channel);

  always_ff @(posedge clk) begin
    if (rst) begin
      abort_active <= 1'b0;
    end else if (abort_turn) begin
      abort_active <= 1'b1;
    end else if (abort_release) begin
      abort_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_turn) begin
      abort_channel <= abort_turn_channel;
    end
  end

endmodule
