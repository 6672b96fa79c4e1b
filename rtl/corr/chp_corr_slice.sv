// Correlator slice of four channel slots

module chp_corr_slice
  import chp_pkg::*;
  import chp_corr_pkg::*;
#(
    parameter int unsigned NumAntennas  = 1,
    parameter int unsigned HistoryWidth = 16
) (
    input logic clk,
    input logic rst,
    // Position among the slices, a port so that every slice shares one module in synthesis
    input logic [ChannelWidth-3:0] slice_index,

    // Processing cycle of one slot, and the sample captured at the tick
    input logic                       proc_valid,
    input logic     [            1:0] proc_slot,
    input sample_t  [NumAntennas-1:0] sample_i,
    input sample_t  [NumAntennas-1:0] sample_q,
    input rx_time_t                   sample_index,
    input logic                       sample_epoch,
    input logic                       tick,
    input rx_time_t                   tick_index,
    input rx_time_t                   now,

    // Slot writes, commit and rate requests, broadcast to every slice
    input logic        update_valid,
    input channel_t    update_channel,
    input logic        update_slot,
    input slot_cfg_t   update_record,
    input logic        arm_valid,
    input arm_t        arm,
    input slot_cfg_t   arm_record,
    input logic        abort_valid,
    input channel_t    abort_channel,
    input logic        rate_valid,
    input rate_write_t rate_write,

    // Commit events
    output logic    refuse_valid,
    output logic    switch_valid,
    output switch_t switch_event,
    output logic    abort_done_valid,
    output switch_t abort_done,

    // Dumps to the collector, and the register flush of an aborted channel
    output logic        dump_valid,
    output logic  [1:0] dump_slot,
    output dump_t       dump,
    output logic        flush_valid,
    output logic  [1:0] flush_slot,

    // Latched state of one slot
    output logic         latch_valid,
    output logic   [1:0] latch_slot,
    output latch_t       latch,

    // Rate write outcome
    output logic       rate_stale,
    output logic       rate_missed,
    output logic [1:0] rate_slot,

    // Slot state for the registers and checkers
    output logic        [SlotsPerSlice-1:0] slot_running,
    output logic        [SlotsPerSlice-1:0] slot_armed,
    output logic        [SlotsPerSlice-1:0] slot_start_pending,
    output logic        [SlotsPerSlice-1:0] slot_slave,
    output generation_t [SlotsPerSlice-1:0] slot_generation,
    output task_num_t   [SlotsPerSlice-1:0] slot_task
);

  localparam int unsigned SpacingMin = 2;
  localparam int unsigned SpacingMax = 16;

  // Slot control
  logic [SlotsPerSlice-1:0] running;
  logic [SlotsPerSlice-1:0] armed;
  logic [SlotsPerSlice-1:0] start_pending;
  logic [SlotsPerSlice-1:0] start_increments;
  logic [SlotsPerSlice-1:0] arm_retask;
  logic [SlotsPerSlice-1:0] abort_pending;
  logic [SlotsPerSlice-1:0] slave_fresh;
  generation_t generation[SlotsPerSlice];
  task_num_t task_num[SlotsPerSlice];
  logic [SlotsPerSlice-1:0] generation_parity;

  // Requests addressed to this slice
  logic arm_hit;
  logic abort_hit;
  logic rate_hit;
  logic update_hit;
  logic arm_starts;
  logic arm_refused;

  // Decisions of the processing cycle
  logic [1:0] slot;
  logic [1:0] next_slot;
  logic start_hit;
  logic slave_mode;
  logic do_slave;
  logic do_start;
  logic processing;
  logic use_parity;
  logic reload_pending;
  logic retask_stop;
  epoch_t epoch_current;
  epoch_t epoch_after;
  generation_t generation_after;
  task_num_t task_after;
  logic signed [PhaseWidth-1:0] next_freq_current;
  logic [PhaseWidth-1:0] next_rate_current;

  // Working copies of the slot RAM
  run_cfg_t use_cfg;
  start_cfg_t start_cfg;
  logic [LfsrWidth-1:0] pending_xa_init;
  logic [LfsrWidth-1:0] pending_xbi_init;
  logic [LfsrWidth-1:0] pending_xbq_init;
  rx_time_t next_start;
  epoch_t next_epoch_init;
  logic [SlotsPerSlice/2-1:0] master_pair;
  logic [SlotsPerSlice-1:0] start_parity;

  // Channel ring
  logic chip_carry;
  logic wrap;
  logic boundary;
  logic [CarrierIndexWidth-1:0] carrier_index;
  logic [PositionWidth-1:0] position;
  logic [2:0] chips_i;
  logic [2:0] chips_q;
  logic [2:0] chips_noise;
  nco_t nco_after;

  // Datapath stage and latch
  stage1_t stage1;
  stage1_t stage1_next;
  logic antenna;
  logic stage1_valid;
  logic stage1_valid_next;
  latch_t latch_next;
  logic signed [1:0] latch_step_next;
  logic latch_held_valid;
  logic [1:0] latch_held_slot;
  latch_t latch_held;
  logic signed [1:0] latch_held_step;

  function automatic channel_t channel_of(logic [1:0] slot_index);
    return {slice_index, slot_index};
  endfunction

  function automatic logic [SpacingWidth-1:0] clamp_spacing(logic [SpacingWidth-1:0] spacing);
    if (spacing < SpacingWidth'(SpacingMin)) return SpacingWidth'(SpacingMin);
    if (spacing > SpacingWidth'(SpacingMax)) return SpacingWidth'(SpacingMax);
    return spacing;
  endfunction

  // Match requests to this slice
  assign arm_hit = arm_valid && arm.channel[ChannelWidth-1:2] == slice_index;
  assign abort_hit = abort_valid && abort_channel[ChannelWidth-1:2] == slice_index;
  assign rate_hit = rate_valid && rate_write.channel[ChannelWidth-1:2] == slice_index;
  assign update_hit = update_valid && update_channel[ChannelWidth-1:2] == slice_index;
  assign arm_starts = arm.kind == ArmStart || arm.kind == ArmRetask;
  assign arm_refused = arm_starts && !(arm_record.start.start > now);

  // Follow the master of a pair
  assign slot = proc_slot;
  assign slave_mode = NumAntennas > 1 && slot[0] && stage1_valid && stage1.pair
      && !stage1.meta.slave;
  assign do_slave = proc_valid && !abort_pending[slot] && slave_mode;

  always_comb begin
    for (int index = 0; index < SlotsPerSlice; index++) begin
      generation_parity[index] = generation[index][0];
    end
  end

  chp_corr_control #(
      .NumAntennas(NumAntennas)
  ) control (
      .clk(clk),
      .rst(rst),
      .slice_index(slice_index),
      .proc_valid(proc_valid),
      .proc_slot(proc_slot),
      .sample_index(sample_index),
      .tick(tick),
      .tick_index(tick_index),
      .do_slave(do_slave),
      .boundary(boundary),
      .start_cfg(start_cfg),
      .next_slot(next_slot),
      .next_start(next_start),
      .next_epoch_init(next_epoch_init),
      .arm_hit(arm_hit),
      .arm(arm),
      .arm_starts(arm_starts),
      .arm_refused(arm_refused),
      .abort_hit(abort_hit),
      .abort_slot(abort_channel[1:0]),
      .rate_hit(rate_hit),
      .rate_write(rate_write),
      .slave(slot_slave),
      .start_hit(start_hit),
      .do_start(do_start),
      .processing(processing),
      .use_parity(use_parity),
      .reload_pending(reload_pending),
      .retask_stop(retask_stop),
      .epoch_current(epoch_current),
      .epoch_after(epoch_after),
      .generation_after(generation_after),
      .task_after(task_after),
      .next_freq_current(next_freq_current),
      .next_rate_current(next_rate_current),
      .refuse_valid(refuse_valid),
      .switch_valid(switch_valid),
      .switch_event(switch_event),
      .abort_done_valid(abort_done_valid),
      .abort_done(abort_done),
      .flush_valid(flush_valid),
      .flush_slot(flush_slot),
      .rate_stale(rate_stale),
      .rate_missed(rate_missed),
      .rate_slot(rate_slot),
      .running(running),
      .armed(armed),
      .start_pending(start_pending),
      .start_increments(start_increments),
      .arm_retask(arm_retask),
      .abort_pending(abort_pending),
      .slave_fresh(slave_fresh),
      .generation(generation),
      .task_num(task_num)
  );

  chp_corr_slot_copies #(
      .NumAntennas(NumAntennas)
  ) copies (
      .clk(clk),
      .write_valid(update_hit),
      .write_slot(update_channel[1:0]),
      .write_parity(update_slot),
      .write_record(update_record),
      .arm_valid(arm_hit && arm_starts),
      .arm_slot(arm.channel[1:0]),
      .arm_parity(!generation_parity[arm.channel[1:0]]),
      .arm_start(arm_record.start),
      .slot(slot),
      .use_parity(use_parity),
      .pending_parity(!generation_parity[slot]),
      .use_cfg(use_cfg),
      .pending_xa_init(pending_xa_init),
      .pending_xbi_init(pending_xbi_init),
      .pending_xbq_init(pending_xbq_init),
      .start_cfg(start_cfg),
      .next_slot(next_slot),
      .next_start(next_start),
      .next_epoch_init(next_epoch_init),
      .active_parity(generation_parity),
      .master_pair(master_pair),
      .start_parity(start_parity)
  );

  chp_corr_ring #(
      .HistoryWidth(HistoryWidth)
  ) channel_ring (
      .clk(clk),
      .proc_valid(proc_valid),
      .do_start(do_start),
      .processing(processing),
      .start_cfg(start_cfg),
      .use_cfg(use_cfg),
      .reload_pending(reload_pending),
      .pending_xa_init(pending_xa_init),
      .pending_xbi_init(pending_xbi_init),
      .pending_xbq_init(pending_xbq_init),
      .next_freq(next_freq_current),
      .next_rate(next_rate_current),
      .chip_carry(chip_carry),
      .wrap(wrap),
      .boundary(boundary),
      .carrier_index(carrier_index),
      .position(position),
      .chips_i(chips_i),
      .chips_q(chips_q),
      .chips_noise(chips_noise),
      .nco_after(nco_after)
  );

  // Prepare the datapath stage
  always_comb begin
    antenna = do_slave ? !stage1.antenna : use_cfg.antenna;

    stage1_next = '0;
    stage1_valid_next = processing || do_slave;
    stage1_next.slot = slot;
    stage1_next.i = sample_i[NumAntennas>1?int'(antenna) : 0];
    stage1_next.q = sample_q[NumAntennas>1?int'(antenna) : 0];
    if (do_slave) begin
      stage1_next.first = slave_fresh[slot];
      stage1_next.dump = stage1.dump;
      stage1_next.meta = stage1.meta;
      stage1_next.meta.slave = 1'b1;
    end else begin
      stage1_next.first = do_start;
      stage1_next.dump = boundary;
      stage1_next.meta.generation = do_start ? generation_after : generation[slot];
      stage1_next.meta.task_num = task_num[slot];
      stage1_next.meta.epoch = epoch_current;
      stage1_next.meta.sample_time = sample_index + 1'b1;
      stage1_next.meta.last = retask_stop;
      stage1_next.meta.slave = 1'b0;
    end
    stage1_next.carrier_index = carrier_index;
    stage1_next.position = position;
    stage1_next.spacing = clamp_spacing(use_cfg.spacing);
    stage1_next.chips_i = chips_i;
    stage1_next.chips_q = chips_q;
    stage1_next.chips_noise = chips_noise;
    stage1_next.pair = use_cfg.pair;
    stage1_next.antenna = use_cfg.antenna;
  end

  // Latch the state after this sample
  always_comb begin
    latch_next = '0;
    latch_next.channel = channel_of(slot);
    latch_next.generation = generation_after;
    latch_next.task_num = task_after;
    latch_step_next = '0;
    if (proc_valid && slave_mode) begin
      latch_step_next = latch_held_step;
      latch_next = latch_held;
      latch_next.channel = channel_of(slot);
      latch_next.slave = 1'b1;
    end else if (processing && !retask_stop) begin
      latch_next.active = 1'b1;
      latch_next.epoch = epoch_after;
      latch_next.chip_index = nco_after.chip_index;
      latch_next.code_fraction = nco_after.code_fraction;
      latch_next.carrier_cycles = nco_after.carrier_cycles;
      latch_step_next = nco_after.carrier_step;
      latch_next.carrier_fraction = nco_after.carrier_fraction;
      latch_next.carrier_freq = nco_after.carrier_freq;
      latch_next.code_rate = nco_after.code_rate;
    end
  end

  // Hold the latched state for one cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      latch_held_valid <= 1'b0;
    end else begin
      latch_held_valid <= proc_valid && sample_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (proc_valid) begin
      latch_held_slot <= slot;
      latch_held <= latch_next;
      latch_held_step <= latch_step_next;
    end
  end

  // Add the step that the latched cycle count lags by
  always_ff @(posedge clk) begin
    if (rst) begin
      latch_valid <= 1'b0;
    end else begin
      latch_valid <= latch_held_valid;
    end
  end

  always_ff @(posedge clk) begin
    latch_slot <= latch_held_slot;
    latch <= latch_held;
    latch.carrier_cycles <= latch_held.carrier_cycles
        + {{(PhaseWidth - 2){latch_held_step[1]}}, latch_held_step};
  end

  // Register the first datapath stage
  always_ff @(posedge clk) begin
    if (rst) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= stage1_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    stage1 <= stage1_next;
  end

  chp_corr_datapath datapath (
      .clk(clk),
      .rst(rst),
      .slice_index(slice_index),
      .stage1_valid(stage1_valid),
      .stage1(stage1),
      .dump_valid(dump_valid),
      .dump_slot(dump_slot),
      .dump(dump)
  );

  // Report slot state
  always_comb begin
    for (int index = 0; index < SlotsPerSlice; index++) begin
      slot_running[index] = running[index];
      slot_armed[index] = armed[index];
      slot_start_pending[index] = start_pending[index];
      slot_generation[index] = generation[index];
      slot_task[index] = task_num[index];
      slot_slave[index] = 1'b0;
    end
    if (NumAntennas > 1) begin
      for (int index = 1; index < SlotsPerSlice; index += 2) begin
        slot_slave[index] = running[index-1] && master_pair[index/2];
      end
    end
  end

  // An arm reads only the start settings of its slot. The ring's carry and wrap, and the slot
  // control that only the checkers read, are kept under these names for them.
  logic unused;
  assign unused = ^{
    arm_record.run, chip_carry, wrap, start_hit, start_increments, arm_retask, start_parity
  };

endmodule
