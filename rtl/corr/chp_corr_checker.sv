// Correlator array checker

module chp_corr_checker
  import chp_pkg::*;
#(
    parameter  int unsigned NumSlices   = 12,
    localparam int unsigned NumChannels = SlotsPerSlice * NumSlices
) (
    input logic       clk,
    input logic       rst,
    input logic       tick,
    input logic       proc_valid,
    input logic [1:0] proc_slot,

    // Collector
    input logic  [          NumSlices-1:0]      dump_valid,
    input logic  [          NumSlices-1:0][1:0] dump_slot,
    input logic  [        NumChannels-1:0]      dump_full,
    input logic  [        NumChannels-1:0]      dump_overrun,
    input logic                                 out_valid,
    input logic                                 out_ready,
    input dump_t                                out_payload,
    input logic                                 event_lost,
    input logic    [          NumSlices-1:0]      switch_in_valid,
    input switch_t [          NumSlices-1:0]      switch_in,
    input logic    [          NumSlices-1:0]      abort_in_valid,
    input switch_t [          NumSlices-1:0]      abort_in,
    input logic                                 latch_overrun,

    // Commit requests and channel state
    input logic                       arm_valid,
    input channel_t                   arm_channel,
    input logic     [NumChannels-1:0] armed,
    input logic     [NumChannels-1:0] start_pending,
    input logic                       cfg_valid,
    input channel_t                   cfg_channel,
    input logic                       rate_valid,
    input channel_t                   rate_channel
);

  // Shadow of the last dump delivered per channel, and of the channel's dumps dropped since then
  logic [NumChannels-1:0] delivered;
  task_num_t delivered_task[NumChannels];
  epoch_t delivered_epoch[NumChannels];
  epoch_t drops_pending[NumChannels];
  logic [NumSlices-1:0] dump_overruns;
  logic [NumChannels-1:0] dropped;
  logic [NumChannels-1:0] dropped_q;
  logic [NumChannels-1:0] forget;
  logic in_order;
  epoch_t skipped;

  // Find the dumps that find their register full, which are dropped
  always_comb begin
    dropped = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      channel_t channel;
      channel = channel_t'(slice * SlotsPerSlice + int'(dump_slot[slice]));
      dump_overruns[slice] = dump_valid[slice] && dump_full[channel];
      if (dump_overruns[slice]) dropped[channel] = 1'b1;
    end
  end

  // Forget a channel's last dump at every start and abort, because its task number comes back
  // after 256 aborts
  always_comb begin
    forget = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (switch_in_valid[slice] && switch_in[slice].started
          && int'(switch_in[slice].channel) < NumChannels) begin
        forget[switch_in[slice].channel] = 1'b1;
      end
      if (abort_in_valid[slice] && int'(abort_in[slice].channel) < NumChannels) begin
        forget[abort_in[slice].channel] = 1'b1;
      end
    end
  end

  // Check the epoch step of a delivered dump against the drops of its channel since the last one
  always_comb begin
    skipped = out_payload.epoch - delivered_epoch[out_payload.channel] - 1'b1;
    in_order = skipped <= drops_pending[out_payload.channel];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      delivered <= '0;
      dropped_q <= '0;
      for (int channel = 0; channel < NumChannels; channel++) drops_pending[channel] <= '0;
    end else begin
      dropped_q <= dropped;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (dropped[channel]) drops_pending[channel] <= drops_pending[channel] + 1'b1;
      end
      if (out_valid && out_ready && !out_payload.slave) begin
        delivered[out_payload.channel] <= 1'b1;
        delivered_task[out_payload.channel] <= out_payload.task_num;
        delivered_epoch[out_payload.channel] <= out_payload.epoch;
        if (delivered[out_payload.channel]
            && delivered_task[out_payload.channel] == out_payload.task_num) begin
          drops_pending[out_payload.channel] <= drops_pending[out_payload.channel] - skipped
              + epoch_t'(dropped[out_payload.channel]);
        end
      end
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (forget[channel]) begin
          delivered[channel] <= 1'b0;
          drops_pending[channel] <= '0;
        end
      end
    end
  end

  // Each slice reports switches and aborts of its own channels only, which the event store relies on
  logic events_in_slice;

  always_comb begin
    events_in_slice = 1'b1;
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (switch_in_valid[slice] && int'(switch_in[slice].channel) / SlotsPerSlice != slice) begin
        events_in_slice = 1'b0;
      end
      if (abort_in_valid[slice] && int'(abort_in[slice].channel) / SlotsPerSlice != slice) begin
        events_in_slice = 1'b0;
      end
    end
  end

  // Ticks come at most once every four cycles
  tick_spacing :
  assert property (@(posedge clk) disable iff (rst) tick |=> !tick ##1 !tick ##1 !tick);

  // Every tick is followed by exactly one processing cycle of each slot, in slot order
  tick_reaches_slots :
  assert property (@(posedge clk) disable iff (rst)
    tick |=> proc_valid && proc_slot == 2'd0 ##1 proc_valid && proc_slot == 2'd1
        ##1 proc_valid && proc_slot == 2'd2 ##1 proc_valid && proc_slot == 2'd3);

  processing_needs_tick :
  assert property (@(posedge clk) disable iff (rst) proc_valid && proc_slot != 2'd0 |-> $past(
      proc_valid
  ) && $past(
      proc_slot
  ) == proc_slot - 2'd1);

  // Every dropped dump reaches the overrun counters. Where the correlator document promises no
  // overrun, the dump invariant checker forbids it.
  dump_overrun_counted :
  assert property (@(posedge clk) disable iff (rst) dump_overrun == dropped_q);

  // The output holds its dump until it is taken
  dump_output_stable :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ));

  // Dumps of one channel and task leave in period order, and each epoch they skip was dropped
  dump_order :
  assert property (@(posedge clk) disable iff (rst)
    out_valid && out_ready && !out_payload.slave && delivered[out_payload.channel]
        && delivered_task[out_payload.channel] == out_payload.task_num
    |-> in_order);

  // No switch or abort report is lost, and the latch stream ends before the next epoch
  no_event_lost :
  assert property (@(posedge clk) disable iff (rst) !event_lost);
  no_latch_overrun :
  assert property (@(posedge clk) disable iff (rst) !latch_overrun);
  event_channel_in_slice :
  assert property (@(posedge clk) disable iff (rst) events_in_slice);

  // The register file arms a channel only once its previous switch has been reported
  single_arm :
  assert property (@(posedge clk) disable iff (rst)
    arm_valid |-> !armed[arm_channel] && !start_pending[arm_channel]);

  // The register file sends no configuration access in the cycle of an arm, which reads the slot RAM
  no_cfg_with_arm :
  assert property (@(posedge clk) disable iff (rst) arm_valid |-> !cfg_valid);

  // Requests name channels of the build
  cfg_channel_range :
  assert property (@(posedge clk) disable iff (rst) cfg_valid |-> int'(cfg_channel) < NumChannels);
  rate_channel_range :
  assert property (@(posedge clk) disable iff (rst)
    rate_valid |-> int'(rate_channel) < NumChannels);
  arm_channel_range :
  assert property (@(posedge clk) disable iff (rst) arm_valid |-> int'(arm_channel) < NumChannels);

endmodule

bind chp_corr chp_corr_checker #(
    .NumSlices(NumSlices)
) checker_unit (
    .clk(clk),
    .rst(rst),
    .tick(samples.tick),
    .proc_valid(proc_valid),
    .proc_slot(proc_slot),
    .dump_valid(dump_valid),
    .dump_slot(dump_slot),
    .dump_full(dump_full),
    .dump_overrun(dump_overrun),
    .out_valid(dumps.valid),
    .out_ready(dumps.ready),
    .out_payload(dumps.payload),
    .event_lost(event_lost),
    .switch_in_valid(switch_valid),
    .switch_in(switch_event),
    .abort_in_valid(abort_done_valid),
    .abort_in(abort_done),
    .latch_overrun(latch_overrun),
    .arm_valid(commit.arm_valid),
    .arm_channel(commit.arm.channel),
    .armed(armed),
    .start_pending(start_pending),
    .cfg_valid(cfg.valid),
    .cfg_channel(cfg.access.channel),
    .rate_valid(rates.valid),
    .rate_channel(rates.write.channel)
);
