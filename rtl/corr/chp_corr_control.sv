// Commit and start control of a slice

module chp_corr_control
  import chp_pkg::*;
  import chp_corr_pkg::*;
#(
    parameter int unsigned NumAntennas = 1
) (
    input logic clk,
    input logic rst,
    input logic [ChannelWidth-3:0] slice_index,

    // Processing cycle of one slot
    input logic             proc_valid,
    input logic       [1:0] proc_slot,
    input rx_time_t         sample_index,
    input logic             tick,
    input rx_time_t         tick_index,
    input logic             do_slave,
    input logic             boundary,
    input start_cfg_t       start_cfg,

    // Start settings of the slot processed next
    output logic     [1:0] next_slot,
    input  rx_time_t       next_start,
    input  epoch_t         next_epoch_init,

    // Arms, aborts and rate writes addressed to this slice
    input logic                            arm_hit,
    input arm_t                            arm,
    input logic                            arm_starts,
    input logic                            arm_refused,
    input logic                            abort_hit,
    input logic        [              1:0] abort_slot,
    input logic                            rate_hit,
    input rate_write_t                     rate_write,
    input logic        [SlotsPerSlice-1:0] slave,

    // Decisions of the processing cycle
    output logic                         start_hit,
    output logic                         do_start,
    output logic                         processing,
    output logic                         use_parity,
    output logic                         reload_pending,
    output logic                         retask_stop,
    output epoch_t                       epoch_current,
    output epoch_t                       epoch_after,
    output generation_t                  generation_after,
    output task_num_t                    task_after,
    output logic signed [PhaseWidth-1:0] next_freq_current,
    output logic        [PhaseWidth-1:0] next_rate_current,

    // Commit events
    output logic          refuse_valid,
    output logic          switch_valid,
    output switch_t       switch_event,
    output logic          abort_done_valid,
    output switch_t       abort_done,
    output logic          flush_valid,
    output logic    [1:0] flush_slot,

    // Rate write outcome
    output logic       rate_stale,
    output logic       rate_missed,
    output logic [1:0] rate_slot,

    // Slot state
    output logic        [SlotsPerSlice-1:0] running,
    output logic        [SlotsPerSlice-1:0] armed,
    output logic        [SlotsPerSlice-1:0] start_pending,
    output logic        [SlotsPerSlice-1:0] start_increments,
    output logic        [SlotsPerSlice-1:0] arm_retask,
    output logic        [SlotsPerSlice-1:0] abort_pending,
    output logic        [SlotsPerSlice-1:0] slave_fresh,
    output generation_t                     generation      [SlotsPerSlice],
    output task_num_t                       task_num        [SlotsPerSlice]
);

  localparam int unsigned Nh20Last = 19;

  logic [SlotsPerSlice-1:0] arm_nh20;
  epoch_t epoch_count[SlotsPerSlice];
  logic [4:0] nh20_count[SlotsPerSlice];
  logic signed [PhaseWidth-1:0] next_freq[SlotsPerSlice];
  logic [PhaseWidth-1:0] next_rate[SlotsPerSlice];

  rx_time_t compare_index;
  epoch_t epoch_plus_one;
  epoch_t init_plus_one;
  generation_t generation_plus_one;
  task_num_t task_plus_one;

  logic slave_cycle;
  logic [SlotsPerSlice-1:0] slave_slots;
  logic [1:0] slot;
  logic do_abort;
  logic do_run;
  logic do_idle_switch;
  logic [4:0] nh20_current;
  logic [4:0] nh20_after;
  logic nh20_end;
  logic commit_switch;
  logic retask_later;
  logic generation_step;
  logic task_step;

  logic [1:0] arm_slot;
  logic [1:0] write_slot;
  logic rate_is_stale;
  logic rate_boundary_now;
  epoch_t rate_target;
  logic rate_on_time;

  function automatic channel_t event_channel(logic [1:0] slot_index);
    return {slice_index, slot_index};
  endfunction

  // Hold the pair inputs at zero in the single build. Synthesis keeps this module's boundary, so it
  // would not see that the slice drives them with constants.
  assign slave_cycle = NumAntennas > 1 && do_slave;
  assign slave_slots = NumAntennas > 1 ? slave : '0;

  // Decode the processing cycle
  always_comb begin
    slot = proc_slot;
    do_abort = proc_valid && abort_pending[slot];
    do_start = proc_valid && !do_abort && !slave_cycle && start_hit;
    do_run = proc_valid && !do_abort && !slave_cycle && !start_hit && running[slot];
    do_idle_switch = proc_valid && !do_abort && !slave_cycle && !start_hit && !running[slot]
        && armed[slot];
    processing = do_start || do_run;
    use_parity = generation[slot][0] ^ (do_start && start_increments[slot]);
  end

  // Compare the start sample of the next slot one cycle ahead of its processing cycle, with one
  // comparator for the slice. A start for the sample being processed cannot be armed meanwhile,
  // because it would be refused.
  assign compare_index = tick ? tick_index : sample_index;
  assign next_slot = tick ? 2'd0 : proc_slot + 1'b1;

  always_ff @(posedge clk) begin
    start_hit <= start_pending[next_slot] && next_start == compare_index;
  end

  // Increment the counters of the next slot one cycle ahead, so that a code epoch only selects them
  always_ff @(posedge clk) begin
    epoch_plus_one <= epoch_count[next_slot] + 1'b1;
    init_plus_one <= next_epoch_init + 1'b1;
    generation_plus_one <= generation[next_slot] + 1'b1;
    task_plus_one <= task_num[next_slot] + 1'b1;
  end

  // Decide the switch at a code epoch
  always_comb begin
    epoch_current = do_start ? start_cfg.epoch_init : epoch_count[slot];
    nh20_current = do_start ? '0 : nh20_count[slot];
    nh20_end = nh20_current == 5'(Nh20Last);
    epoch_after = !boundary ? epoch_current : (do_start ? init_plus_one : epoch_plus_one);
    nh20_after = !boundary ? nh20_current : (nh20_end ? '0 : nh20_current + 1'b1);
    commit_switch = do_run && boundary && armed[slot] && !arm_retask[slot]
        && (!arm_nh20[slot] || nh20_end);
    retask_stop = do_run && boundary && armed[slot] && arm_retask[slot];
    retask_later = start_cfg.start > sample_index;
    reload_pending = commit_switch || retask_stop;
    generation_step = (do_start && start_increments[slot]) || commit_switch || retask_stop
        || do_abort || do_idle_switch;
    task_step = retask_stop || do_abort;
    generation_after = generation_step ? generation_plus_one : generation[slot];
    task_after = task_step ? task_plus_one : task_num[slot];
    next_freq_current = do_start ? start_cfg.carrier_freq : next_freq[slot];
    next_rate_current = do_start ? start_cfg.code_rate : next_rate[slot];
  end

  // Check rate writes
  assign arm_slot = arm.channel[1:0];
  assign write_slot = rate_write.channel[1:0];
  assign rate_is_stale = rate_write.task_num != task_num[write_slot] || !running[write_slot]
      || slave_slots[write_slot];
  assign rate_boundary_now = boundary && slot == write_slot;
  assign rate_target = rate_write.epoch + 1'b1;

  // Compare the stored epoch with both targets and select late, to keep adders off the epoch path
  assign rate_on_time = rate_boundary_now ? epoch_count[write_slot] == rate_write.epoch
      : epoch_count[write_slot] == rate_target;

  // Update the slot control
  always_ff @(posedge clk) begin
    if (rst) begin
      running <= '0;
      start_pending <= '0;
      start_increments <= '0;
      armed <= '0;
      arm_retask <= '0;
      arm_nh20 <= '0;
      abort_pending <= '0;
      slave_fresh <= '1;
      for (int index = 0; index < SlotsPerSlice; index++) begin
        generation[index] <= '0;
        task_num[index]   <= '0;
      end
      refuse_valid <= 1'b0;
      switch_valid <= 1'b0;
      abort_done_valid <= 1'b0;
      flush_valid <= 1'b0;
      rate_stale <= 1'b0;
      rate_missed <= 1'b0;
    end else begin
      refuse_valid <= 1'b0;
      switch_valid <= 1'b0;
      abort_done_valid <= 1'b0;
      flush_valid <= 1'b0;
      rate_stale <= 1'b0;
      rate_missed <= 1'b0;

      // Apply the processing cycle
      if (proc_valid) slave_fresh[slot] <= !slave_cycle;
      if (do_abort) begin
        abort_pending[slot] <= 1'b0;
        running[slot] <= 1'b0;
        start_pending[slot] <= 1'b0;
        armed[slot] <= 1'b0;
        flush_valid <= 1'b1;
        abort_done_valid <= 1'b1;
      end
      if (do_start) begin
        running[slot] <= 1'b1;
        start_pending[slot] <= 1'b0;
        armed[slot] <= 1'b0;
      end
      if (processing) begin
        epoch_count[slot] <= epoch_after;
        nh20_count[slot]  <= nh20_after;
      end
      if (commit_switch || do_idle_switch) armed[slot] <= 1'b0;
      if (retask_stop) begin
        running[slot] <= 1'b0;
        armed[slot] <= 1'b0;
        start_pending[slot] <= retask_later;
        start_increments[slot] <= 1'b0;
      end
      if (proc_valid) begin
        generation[slot] <= generation_after;
        task_num[slot]   <= task_after;
      end
      if (do_start || commit_switch || do_idle_switch || (retask_stop && !retask_later)) begin
        switch_valid <= 1'b1;
      end

      // Take an arm
      if (arm_hit) begin
        if (arm_refused) begin
          refuse_valid <= 1'b1;
        end else if (arm_starts && !running[arm_slot]) begin
          start_pending[arm_slot] <= 1'b1;
          start_increments[arm_slot] <= 1'b1;
          armed[arm_slot] <= 1'b0;
        end else begin
          armed[arm_slot] <= 1'b1;
          arm_retask[arm_slot] <= arm_starts;
          arm_nh20[arm_slot] <= arm.nh20_hold && !arm_starts;
        end
      end

      // Take an abort
      if (abort_hit) abort_pending[abort_slot] <= 1'b1;

      // Take a rate write
      if (rate_hit) begin
        rate_stale  <= rate_is_stale;
        rate_missed <= !rate_is_stale && !rate_on_time;
      end
    end
  end

  // Hold event payloads and rate writes, which need no reset
  always_ff @(posedge clk) begin
    switch_event.channel <= event_channel(slot);
    switch_event.generation <= generation_after;
    switch_event.task_num <= task_after;
    switch_event.started <= do_start;
    abort_done.channel <= event_channel(slot);
    abort_done.generation <= generation_after;
    abort_done.task_num <= task_after;
    abort_done.started <= 1'b0;
    flush_slot <= slot;
    rate_slot <= write_slot;
    if (do_start) begin
      next_freq[slot] <= next_freq_current;
      next_rate[slot] <= next_rate_current;
    end
    if (rate_hit && !rate_is_stale) begin
      next_freq[write_slot] <= rate_write.carrier_freq;
      next_rate[write_slot] <= rate_write.code_rate;
    end
  end

  // The pair bit of an arm and the generation of a rate write are not needed here
  logic unused;
  assign unused = ^{arm.pair, arm.kind, arm.channel[ChannelWidth-1:2], rate_write.generation,
      rate_write.channel[ChannelWidth-1:2], start_cfg.carrier_phase, start_cfg.code_fraction};

endmodule
