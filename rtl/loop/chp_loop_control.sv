// Loop engine commit completion and abort handling

module chp_loop_control
  import chp_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic                 clk,
    input logic                 rst,
          chp_unit_ctrl_if.unit ctrl,

    input logic [NumChannels-1:0][1:0] pair,

    // Every finished job, whatever its outcome
    input logic        finish_valid,
    input channel_t    finish_channel,
    input generation_t finish_generation,

    output logic        seed_valid,
    output channel_t    seed_channel,
    output generation_t seed_generation,
    output task_num_t   seed_task,

    // Slot of each channel's last switch
    output logic [NumChannels-1:0] switch_slot
);

  localparam int unsigned IndexWidth = $clog2(NumChannels);
  localparam int unsigned TreeWidth = 1 << IndexWidth;

  logic [NumChannels-1:0] active;
  logic [NumChannels-1:0] task_low;
  logic [NumChannels-1:0] done_pending;
  logic [GenerationWidth-1:1] done_generation[NumChannels];
  logic [NumChannels-1:0] done_request;
  logic [NumChannels-1:0] done_immediate;
  logic [NumChannels-1:0] done_matched;
  logic [NumChannels-1:0] done_sent;
  logic [IndexWidth-1:0] next_done;
  logic next_done_found;

  channel_t switch_channel;
  logic switch_slave;
  logic switch_stopped;
  logic switch_waits;

  assign switch_channel = ctrl.switch_event.channel;
  assign switch_slave = switch_channel[0] && pair[switch_channel][ctrl.switch_event.generation[0]];

  // Tell a retask that stopped a running channel from a commit by the task number, which only such
  // a stop moves without a start. The number moves by one there, so its low bit is enough.
  assign switch_stopped = active[switch_channel] && !ctrl.switch_event.started
                          && ctrl.switch_event.task_num[0] != task_low[switch_channel];

  // Wait for a job of the new generation only on a channel that will run one
  assign switch_waits = ctrl.switch_event.started
                        || (active[switch_channel] && !switch_slave && !switch_stopped);

  // Start a seed job for every switch that started a task
  assign seed_valid = ctrl.switch_valid && ctrl.switch_event.started;
  assign seed_channel = switch_channel;
  assign seed_generation = ctrl.switch_event.generation;
  assign seed_task = ctrl.switch_event.task_num;

  // Report at once for channels without loop work
  always_comb begin
    done_immediate = '0;
    if (ctrl.switch_valid && !switch_waits) begin
      done_immediate[switch_channel] = 1'b1;
    end
  end

  // Take the low bit of the awaited generation from switch_slot, which the same switch wrote
  always_comb begin
    done_matched = '0;
    if (finish_valid && done_pending[finish_channel]
        && {done_generation[finish_channel], switch_slot[finish_channel]} == finish_generation) begin
      done_matched[finish_channel] = 1'b1;
    end
  end

  // Pick the lowest channel with a report due, through a tree of pairwise choices
  always_comb begin
    logic [TreeWidth-1:0] found;
    logic [TreeWidth-1:0][IndexWidth-1:0] index;
    found = TreeWidth'(done_request);
    index = '0;
    for (int unsigned level = 0; level < IndexWidth; level++) begin
      for (int unsigned node = 0; node < (TreeWidth >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1] | IndexWidth'(1 << level);
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    next_done = index[0];
    next_done_found = found[0];
  end

  always_comb begin
    done_sent = '0;
    if (next_done_found) begin
      done_sent[next_done] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      active <= '0;
      done_pending <= '0;
      done_request <= '0;
      ctrl.done_valid <= 1'b0;
      ctrl.abort_ack_valid <= 1'b0;
      switch_slot <= '0;
    end else begin
      done_request <= (done_request & ~done_sent) | done_immediate | done_matched;
      done_pending <= done_pending & ~done_matched;
      if (ctrl.switch_valid && switch_waits) begin
        done_pending[switch_channel] <= 1'b1;
      end
      if (ctrl.switch_valid && switch_stopped) begin
        active[switch_channel] <= 1'b0;
      end
      if (seed_valid) begin
        active[switch_channel] <= 1'b1;
      end
      if (ctrl.switch_valid) begin
        switch_slot[switch_channel] <= ctrl.switch_event.generation[0];
      end
      if (ctrl.abort_valid) begin
        active[ctrl.abort_channel] <= 1'b0;
        done_pending[ctrl.abort_channel] <= 1'b0;
        done_request[ctrl.abort_channel] <= 1'b0;
      end
      ctrl.done_valid <= next_done_found;
      ctrl.abort_ack_valid <= ctrl.abort_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl.switch_valid) begin
      done_generation[switch_channel] <= ctrl.switch_event.generation[GenerationWidth-1:1];
      task_low[switch_channel] <= ctrl.switch_event.task_num[0];
    end
    ctrl.done_channel <= channel_t'(next_done);
    ctrl.abort_ack_channel <= ctrl.abort_channel;
  end

endmodule
