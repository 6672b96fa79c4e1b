// Integration and discriminator unit

module chp_idu
  import chp_pkg::*;
  import chp_idu_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter int unsigned NumChannels = 48,
    parameter int unsigned NumAntennas = 1
) (
    input logic                        clk,
    input logic                        rst,
          chp_stream_if.sink           dumps,
          chp_stream_if.source         packets,
          chp_cfg_if.sink              cfg,
          chp_unit_ctrl_if.unit        ctrl,
          chp_status_if.server         status,
          chp_record_if.source         dump_records,
          chp_stream_if.source         events,
          chp_stream_if.source         symbols,
    input logic                 [ 9:0] nh10,
    input logic                 [19:0] nh20,
          chp_csr_if.unit              csr
);

  localparam int unsigned AddressWidth = $clog2(NumChannels);
  localparam int unsigned WindowCycles = 32;
  localparam int unsigned WindowWidth = $clog2(WindowCycles);

  // Cycles of the integration window after a dump is taken
  localparam int unsigned AtState = 1;
  localparam int unsigned AtPosition = 2;
  localparam int unsigned AtDecide = 3;
  localparam int unsigned AtWipe = 4;
  localparam int unsigned AtSum = 5;
  // A pair record leaves 36 cycles after its dump was taken and a dump record 5 cycles after. Dumps
  // are taken at least 32 cycles apart, so the two never meet on the record port.
  localparam int unsigned AtDumpRecord = 5;
  localparam int unsigned AtSymbol = 6;
  localparam int unsigned AtPower = 8;
  localparam int unsigned AtPrefetch = 8;
  localparam int unsigned AtWrite = 9;

  typedef logic [NumChannels-1:0] channel_mask_t;

  // Integration window
  logic [WindowWidth-1:0] window;
  logic accept;
  logic front_busy;
  dump_t dump_q;
  logic known_q;
  channel_mask_t known;
  slot_t slot_q;
  accum_t state_read;
  accum_t state_q;
  accum_t state_next;
  logic [1:0] busy;
  logic [$clog2(PacketDepth+2)-1:0] packet_count;
  logic [2:0] outstanding;
  logic abort_turn;
  channel_mask_t stale;
  task_num_t stale_task[NumChannels];
  task_num_t seen_task[NumChannels];
  logic stale_dump;
  channel_t abort_turn_channel;
  job_t job;
  logic packet_push;
  packet_t packet_result;
  logic event_push;
  event_t event_result;
  logic pair_valid;
  logic pair_lost;
  record_t pair_record;
  logic status_write;
  channel_t status_write_channel;
  lock_flags_t status_write_locks;
  logic [Cn0Width-1:0] status_write_cn0;

  assign front_busy = window != '0;
  assign outstanding = 3'(busy[0]) + 3'(busy[1]) + 3'(packet_push);
  assign dumps.ready = !rst && !front_busy && !abort_turn
      && (32'(packet_count) + 32'(outstanding) < PacketDepth);
  // A slave dump carries its master's task number, which can equal the aborted one, so it is
  // never taken for a late dump of the aborted task.
  assign stale_dump = stale[dumps.payload.channel] && !dumps.payload.slave
      && dumps.payload.task_num == stale_task[dumps.payload.channel];
  assign accept = dumps.valid && dumps.ready && !stale_dump;

  always_ff @(posedge clk) begin
    if (rst) begin
      window <= '0;
    end else if (accept || front_busy) begin
      window <= window + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      dump_q  <= dumps.payload;
      known_q <= known[dumps.payload.channel];
    end
  end

  // Configuration slots
  chp_idu_config #(
      .NumChannels(NumChannels)
  ) config_slots (
      .clk(clk),
      .rst(rst),
      .cfg(cfg),
      .read_enable(accept),
      .read_channel(dumps.payload.channel),
      .read_slot(dumps.payload.generation[0]),
      .read_data(slot_q)
  );

  // Integration state store
  chp_ram_1p #(
      .Words(NumChannels),
      .Width($bits(accum_t))
  ) state_ram (
      .clk(clk),
      .enable(!rst && ((accept && known[dumps.payload.channel]) || window == WindowWidth'(AtWrite))),
      .write(window == WindowWidth'(AtWrite)),
      .address(window == WindowWidth'(AtWrite) ? AddressWidth'(dump_q.channel)
                                             : AddressWidth'(dumps.payload.channel)),
      .write_data(state_next),
      .read_data(state_read)
  );

  // Position, mode and grid decisions of the dump
  logic [4:0] epoch_mod20_q;
  logic [IntervalMsWidth-1:0] length_q;
  logic [4:0] k_q;
  logic [4:0] j_q;
  logic [1:0] combine;
  logic coarse;
  logic has_data;
  logic has_pilot;
  logic [GridWidth-1:0] grid;
  logic fresh_q;
  logic discard_q;
  logic interval_start_q;
  logic in_interval_q;
  logic interval_end_q;
  logic segment_start_q;
  logic segment_end_q;
  logic block_start_q;
  logic in_block_q;
  logic block_end_q;
  logic fll_valid_q;
  logic [PeriodWidth-1:0] periods_next_q;
  logic decide_q;
  logic symbol_start_q;
  logic symbol_in_q;
  logic symbol_end_q;
  logic symbol_erase_q;
  logic symbol_first_q;
  logic search_in_q;
  logic search_first_q;
  logic search_last_q;
  logic search_final_q;
  logic [Nh20PeriodsWidth-1:0] search_periods_q;
  logic [Nh20EnergyWidth-1:0] search_energy_next;
  logic [Nh20ThresholdWidth-1:0] search_threshold;
  logic [Nh20PeriodsWidth-1:0] search_length;

  chp_idu_grid grid_decide (
      .clk(clk),
      .load(window == WindowWidth'(AtState)),
      .locate(window == WindowWidth'(AtPosition)),
      .decide(window == WindowWidth'(AtDecide)),
      .dump(dump_q),
      .known(known_q),
      .slot(slot_q),
      .state(state_q),
      .search_length(search_length),
      .epoch_mod20_q(epoch_mod20_q),
      .length_q(length_q),
      .k_q(k_q),
      .j_q(j_q),
      .combine(combine),
      .coarse(coarse),
      .has_data(has_data),
      .has_pilot(has_pilot),
      .grid(grid),
      .fresh_q(fresh_q),
      .discard_q(discard_q),
      .interval_start_q(interval_start_q),
      .in_interval_q(in_interval_q),
      .interval_end_q(interval_end_q),
      .segment_start_q(segment_start_q),
      .segment_end_q(segment_end_q),
      .block_start_q(block_start_q),
      .in_block_q(in_block_q),
      .block_end_q(block_end_q),
      .fll_valid_q(fll_valid_q),
      .periods_next_q(periods_next_q),
      .decide_q(decide_q),
      .symbol_start_q(symbol_start_q),
      .symbol_in_q(symbol_in_q),
      .symbol_end_q(symbol_end_q),
      .symbol_erase_q(symbol_erase_q),
      .symbol_first_q(symbol_first_q),
      .search_in_q(search_in_q),
      .search_first_q(search_first_q),
      .search_last_q(search_last_q),
      .search_final_q(search_final_q),
      .search_periods_q(search_periods_q)
  );

  // Wipe off NH10 and NH20
  wiped_sum_t data_early_q;
  wiped_sum_t data_prompt_q;
  wiped_sum_t data_late_q;
  wiped_sum_t pilot_early_q;
  wiped_sum_t pilot_prompt_q;
  wiped_sum_t pilot_late_q;
  wiped_sum_t power_input_q;

  chp_idu_wipe wipe_off (
      .clk(clk),
      .choose(window == WindowWidth'(AtPosition)),
      .apply(window == WindowWidth'(AtWipe)),
      .sums(dump_q.sums[$bits(corr_sums_t)-1:$bits(cacc_t)]),
      .coarse(coarse),
      .data_only(combine == 2'(CombineData)),
      .nh10_chip(nh10[4'(SymbolMs-1)-4'(j_q)]),
      .nh20_chip(nh20[5'(NhPeriod-1)-k_q]),
      .data_early(data_early_q),
      .data_prompt(data_prompt_q),
      .data_late(data_late_q),
      .pilot_early(pilot_early_q),
      .pilot_prompt(pilot_prompt_q),
      .pilot_late(pilot_late_q),
      .power_input(power_input_q)
  );

  // Square the C/N0 input, real part first. The discriminator jobs share the multiplier, because
  // a job uses it only in window cycles 9 to 14 of its own dump and never in cycles 5 and 6.
  logic square_turn;
  wiped_t square_input;
  wiped_t multiply_a;
  wiped_t multiply_b;
  logic job_multiply_busy;
  logic signed [PowerOperandWidth-1:0] job_multiply_a;
  logic signed [PowerOperandWidth-1:0] job_multiply_b;
  logic signed [SquareWidth-1:0] square_product;

  assign square_turn  = window == WindowWidth'(AtWipe + 1) || window == WindowWidth'(AtWipe + 2);
  assign square_input = (window == WindowWidth'(AtWipe + 1)) ? power_input_q.re : power_input_q.im;
  assign multiply_a   = square_turn ? square_input : WipedWidth'(job_multiply_a);
  assign multiply_b   = square_turn ? square_input : WipedWidth'(job_multiply_b);

  chp_idu_multiply #(
      .AWidth(WipedWidth),
      .BWidth(WipedWidth)
  ) shared_multiply (
      .clk(clk),
      .a(multiply_a),
      .b(multiply_b),
      .product(square_product)
  );

  // Add segment, interval and C/N0 block sums
  chp_idu_sums sums (
      .clk(clk),
      .load(window == WindowWidth'(AtState)),
      .sum(window == WindowWidth'(AtSum)),
      .symbol(window == WindowWidth'(AtSymbol)),
      .square_done(window == WindowWidth'(AtWipe + 1 + 2)),
      .power(window == WindowWidth'(AtPower)),
      .state_read(state_read),
      .data_early(data_early_q),
      .data_prompt(data_prompt_q),
      .data_late(data_late_q),
      .pilot_early(pilot_early_q),
      .pilot_prompt(pilot_prompt_q),
      .pilot_late(pilot_late_q),
      .power_input(power_input_q),
      .has_data(has_data),
      .has_pilot(has_pilot),
      .interval_start(interval_start_q),
      .in_interval(in_interval_q),
      .segment_start(segment_start_q),
      .segment_end(segment_end_q),
      .block_start(block_start_q),
      .symbol_start(symbol_start_q),
      .symbol_in(symbol_in_q),
      .decide(decide_q),
      .square_product(square_product),
      .state_q(state_q)
  );

  // Write the new integration state
  always_comb begin
    state_next = state_q;
    state_next.generation = dump_q.generation;
    state_next.task_num = dump_q.task_num;
    state_next.running = in_interval_q && !interval_end_q;
    state_next.after_end = interval_end_q;
    state_next.fll_ready = in_interval_q && fll_valid_q;
    state_next.periods = periods_next_q;
    state_next.block_running = in_block_q && !block_end_q;
    state_next.symbol_running = symbol_in_q && !symbol_end_q;
    state_next.symbol_first = symbol_first_q;
    state_next.grid = grid;
    state_next.search_running = search_in_q && !search_final_q;
    state_next.search_periods = search_periods_q;
    state_next.search_energy = search_energy_next;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      known <= '0;
    end else begin
      if (window == WindowWidth'(AtWrite)) begin
        known[dump_q.channel] <= 1'b1;
      end
      if (abort_turn) begin
        known[abort_turn_channel] <= 1'b0;
      end
    end
  end

  // Swallow dumps of an aborted task that reach the port after the abort
  always_ff @(posedge clk) begin
    if (rst) begin
      stale <= '0;
    end else begin
      if (accept) begin
        stale[dumps.payload.channel] <= 1'b0;
      end
      if (abort_turn) begin
        stale[abort_turn_channel] <= known[abort_turn_channel];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window == WindowWidth'(AtWrite)) begin
      seen_task[dump_q.channel] <= dump_q.task_num;
    end
    if (abort_turn) begin
      stale_task[abort_turn_channel] <= seen_task[abort_turn_channel];
    end
  end

  // Hand the interval to the discriminators

  always_comb begin
    job.channel = dump_q.channel;
    job.generation = dump_q.generation;
    job.task_num = dump_q.task_num;
    job.epoch = dump_q.epoch;
    job.sample_time = dump_q.sample_time;
    job.slave = dump_q.slave;
    job.fresh = fresh_q;
    job.interval_end = interval_end_q;
    job.fll_valid = fll_valid_q;
    job.length_ms = length_q;
    job.block_end = block_end_q;
    job.early = state_q.early;
    job.prompt = state_q.prompt;
    job.late = state_q.late;
    job.block_sum = state_q.block_sum;
    job.block_power = state_q.block_power;
    job.pll_dot = slot_q.pll_dot;
    // Fold the FLL in coarse mode, whose sums change sign with the data chips
    job.fll_two_quadrant = slot_q.fll_two_quadrant || coarse;
    job.coarse = coarse;
    job.phase_lock_shift = interval_shift(slot_q.phase_lock_shift, length_q);
    job.frequency_lock_shift = interval_shift(slot_q.frequency_lock_shift, length_q);
    job.phase_lock_threshold = slot_q.phase_lock_threshold;
    job.frequency_lock_threshold = slot_q.frequency_lock_threshold;
    job.cn0_shift = slot_q.cn0_shift;
    job.code_lock_threshold = slot_q.code_lock_threshold;
  end

  chp_idu_discriminate #(
      .NumChannels(NumChannels),
      .NumAntennas(NumAntennas)
  ) discriminate (
      .clk(clk),
      .rst(rst),
      .prefetch(!rst && window == WindowWidth'(AtPrefetch) && !fresh_q),
      .prefetch_channel(dump_q.channel),
      .kill_valid(abort_turn),
      .kill_channel(abort_turn_channel),
      .start(!rst && window == WindowWidth'(AtWrite)),
      .start_job(job),
      .busy(busy),
      .multiply_busy(job_multiply_busy),
      .multiply_a(job_multiply_a),
      .multiply_b(job_multiply_b),
      // Operands are narrower than the multiplier, so the low bits hold the exact product
      .multiply_result(square_product[2*PowerOperandWidth-1:0]),
      .packet_valid(packet_push),
      .packet(packet_result),
      .event_valid(event_push),
      .lock_event(event_result),
      .pair_valid(pair_valid),
      .pair_lost(pair_lost),
      .pair_record(pair_record),
      .status_valid(status_write),
      .status_channel(status_write_channel),
      .status_locks(status_write_locks),
      .status_cn0(status_write_cn0)
  );

  // Soft symbols and erasures
  logic symbol_push;
  symbol_t symbol_result;
  logic symbol_drop;
  logic symbol_offered;
  channel_t symbol_offered_channel;

  always_ff @(posedge clk) begin
    if (rst) begin
      symbol_push <= 1'b0;
    end else begin
      symbol_push <= window == WindowWidth'(AtSymbol) && (symbol_end_q || symbol_erase_q);
    end
  end

  always_ff @(posedge clk) begin
    if (window == WindowWidth'(AtSymbol)) begin
      symbol_result.channel <= dump_q.channel;
      symbol_result.generation <= dump_q.generation;
      symbol_result.task_num <= dump_q.task_num;
      symbol_result.erasure <= symbol_erase_q;
      symbol_result.nh20_start <= symbol_erase_q ? state_q.symbol_first : symbol_first_q;
      symbol_result.sample_time <= dump_q.sample_time;
      symbol_result.value <= symbol_erase_q ? '0 : soft_value(
          state_q.symbol_sum, slot_q.symbol_shift
      );
    end
  end

  // NH20 search
  logic   search_event_valid;
  event_t search_event;

  chp_idu_nh20 #(
      .NumChannels(NumChannels)
  ) nh20_search (
      .clk(clk),
      .rst(rst),
      .start(!rst && window == WindowWidth'(AtWipe) && search_in_q),
      .channel(dump_q.channel),
      .generation(dump_q.generation),
      .position(epoch_mod20_q),
      .prompt(dump_q.sums.pilot_prompt),
      .first_period(search_first_q),
      .last_dump(search_last_q),
      .final_dump(search_final_q),
      .energy(state_q.search_energy),
      .energy_next(search_energy_next),
      .nh20(nh20),
      .threshold(search_threshold),
      .event_valid(search_event_valid),
      .found_event(search_event)
  );

  // Output queues
  logic packet_push_ready;
  logic packet_offered;
  channel_t packet_offered_channel;
  logic event_offered;
  channel_t event_offered_channel;
  logic event_drop;

  chp_idu_outputs outputs (
      .clk(clk),
      .rst(rst),
      .packets(packets),
      .events(events),
      .symbols(symbols),
      .packet_push(packet_push),
      .packet_push_ready(packet_push_ready),
      .packet_result(packet_result),
      .packet_count(packet_count),
      .lock_event_valid(event_push),
      .lock_event(event_result),
      .search_event_valid(search_event_valid),
      .search_event(search_event),
      .event_drop(event_drop),
      .symbol_push(symbol_push),
      .symbol_result(symbol_result),
      .symbol_drop(symbol_drop),
      .kill_valid(abort_turn),
      .kill_channel(abort_turn_channel),
      .packet_offered(packet_offered),
      .packet_offered_channel(packet_offered_channel),
      .event_offered(event_offered),
      .event_offered_channel(event_offered_channel),
      .symbol_offered(symbol_offered),
      .symbol_offered_channel(symbol_offered_channel)
  );

  // Correlator-dump and pair records
  logic dump_record_due;

  assign dump_record_due = window == WindowWidth'(AtDumpRecord) && slot_q.dump_record;

  chp_idu_records records (
      .clk(clk),
      .rst(rst),
      .dump_record_due(dump_record_due),
      .dump(dump_q),
      .pair_valid(pair_valid),
      .pair_lost(pair_lost),
      .pair_record(pair_record),
      .dump_records(dump_records)
  );

  // Commit completion and abort drain
  chp_idu_abort #(
      .NumChannels(NumChannels)
  ) abort_drain (
      .clk(clk),
      .rst(rst),
      .ctrl(ctrl),
      .front_busy(front_busy),
      .known(known),
      .check_valid(window == WindowWidth'(AtDecide + 1)),
      .check_channel(dump_q.channel),
      .check_generation(dump_q.generation),
      .check_fresh(fresh_q),
      .symbol_offered(symbol_offered),
      .symbol_offered_channel(symbol_offered_channel),
      .packet_offered(packet_offered),
      .packet_offered_channel(packet_offered_channel),
      .event_offered(event_offered),
      .event_offered_channel(event_offered_channel),
      .abort_turn(abort_turn),
      .abort_turn_channel(abort_turn_channel)
  );

  // Registers and status lookups
  chp_idu_registers #(
      .NumChannels(NumChannels)
  ) registers (
      .clk(clk),
      .rst(rst),
      .csr(csr),
      .status(status),
      .discard_event(window == WindowWidth'(AtDecide + 1) && discard_q),
      .record_dropped(dump_records.dropped),
      .event_drop(event_drop),
      .packet_sent(packets.valid && packets.ready),
      .symbol_drop(symbol_drop),
      .status_write(status_write),
      .status_write_channel(status_write_channel),
      .status_write_locks(status_write_locks),
      .status_write_cn0(status_write_cn0),
      .clear_valid(abort_turn),
      .clear_channel(abort_turn_channel),
      .search_threshold(search_threshold),
      .search_length(search_length)
  );

endmodule
