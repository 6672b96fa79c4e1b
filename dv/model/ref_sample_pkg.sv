// Reference model of the correlator array

package ref_sample_pkg;
  import chp_pkg::*;
  import chp_env_pkg::*;

  localparam int NumSums = 7;
  localparam longint AccMax = (longint'(1) <<< (AccWidth - 1)) - 1;
  localparam longint AccMin = -(longint'(1) <<< (AccWidth - 1));

  // Carrier table, 15 cos and 15 sin of 2 pi (j + 0.5) / 16
  localparam int CosTable[16] = '{15, 12, 8, 3, -3, -8, -12, -15, -15, -12, -8, -3, 3, 8, 12, 15};
  localparam int SinTable[16] = '{3, 8, 12, 15, 15, 12, 8, 3, -3, -8, -12, -15, -15, -12, -8, -3};

  typedef enum int {
    EventArm,
    EventAbort,
    EventRate
  } corr_event_kind_e;

  class corr_event;
    corr_event_kind_e kind;
    longint cycle;
    arm_t arm;
    rate_write_t rate;
    // Index of the latest tick at or before the arm cycle, -1 before the first
    longint tick_index;
  endclass

  typedef struct {
    rx_time_t index;
    bit epoch;
    longint cycle;
    int i[2];
    int q[2];
  } corr_sample_t;

  class expected_dump;
    dump_t dump;
    // Completed before an abort of its channel, so the abort may drop it
    bit droppable;
  endclass

  class corr_channel;
    int number;
    logic [31:0] slots[2][GroupCorrLast+1];
    bit slot_written[2][GroupCorrLast+1];

    bit running;
    bit start_pending;
    rx_time_t start_sample;
    generation_t generation;
    task_num_t task_num;
    bit armed;
    arm_t arm;

    logic [63:0] carrier;
    logic signed [31:0] freq;
    logic signed [31:0] freq_next;
    logic [ChipIndexWidth-1:0] chip;
    logic [31:0] fraction;
    logic [31:0] rate;
    logic [31:0] rate_next;
    logic [LfsrWidth-1:0] xa;
    logic [LfsrWidth-1:0] xbi;
    logic [LfsrWidth-1:0] xbq;
    // Bit m - 1 holds the I5 chip k - m
    logic [15:0] history_i;
    bit history_q;
    longint sums[NumSums][2];
    int dump_number;
    epoch_t epoch;

    // Pair state of a slave
    bit paired;
    int slave_antenna;

    // Replica of the last processed sample and the dump due at its epoch, for the slave
    int last_table;
    int last_weights[NumSums];
    bit slave_dump_due;
    dump_t slave_dump;
    // A start from idle increments the generation at the start sample, a retask already did at its stop
    bit start_increments;

    corr_event events[$];
    expected_dump dumps[$];
    switch_t switches[$];
    switch_t aborts[$];

    function logic [31:0] word(int index);
      return slots[generation[0]][index];
    endfunction

    function logic [31:0] pending_word(int index);
      return slots[~generation[0]][index];
    endfunction

    function void clear_sums();
      for (int t = 0; t < NumSums; t++) begin
        sums[t][0] = 0;
        sums[t][1] = 0;
      end
    endfunction
  endclass

  class ref_corr_model extends chp_subscriber;
    int num_channels;
    int num_antennas;
    corr_channel channels[];
    corr_sample_t samples[$];
    // Slaves that follow their master on the sample being processed
    bit slave_active[];
    switch_t observed_switches[$];
    longint observed_switch_cycles[$];
    bit observed_is_abort[$];
    latch_t latches[$];
    record_t measurements[$];
    int epoch_count;
    int measurement_sequence;
    int measurements_checked;
    bit check_measurements = 1;
    longint last_tick_index = -1;
    longint cycle;

    int dumps_checked;
    int latches_checked;
    int switches_checked;
    int dumps_dropped_by_abort;
    int refusals_expected;
    int refusals_seen;
    bit check_dumps = 1;
    bit check_latches = 1;

    function new(int num_channels, int num_antennas);
      this.num_channels = num_channels;
      this.num_antennas = num_antennas;
      channels = new[num_channels];
      slave_active = new[num_channels];
      foreach (channels[c]) begin
        channels[c] = new();
        channels[c].number = c;
      end
      reset();
    endfunction

    function void reset();
      foreach (channels[c]) begin
        corr_channel ch = channels[c];
        ch.running = 0;
        ch.start_pending = 0;
        ch.armed = 0;
        ch.generation = '0;
        ch.task_num = '0;
        ch.paired = 0;
        ch.events.delete();
        ch.dumps.delete();
        ch.switches.delete();
        ch.aborts.delete();
      end
      samples.delete();
      observed_switches.delete();
      observed_switch_cycles.delete();
      observed_is_abort.delete();
      latches.delete();
      measurements.delete();
      epoch_count = 0;
      measurement_sequence = 0;
      last_tick_index = -1;
    endfunction

    virtual function void hardware_reset();
      reset();
    endfunction

    // Decode slot fields
    static function int spacing(logic [31:0] control);
      int value = int'(control[SpacingLsb+:SpacingWidth]);
      return value < 2 ? 2 : (value > 16 ? 16 : value);
    endfunction

    static function int noise_delay(logic [31:0] control);
      int value = int'(control[NoiseDelayLsb+:NoiseDelayWidth]);
      return value < 2 ? 2 : value;
    endfunction

    static function int chip_value(bit chip);
      return chip ? -1 : 1;
    endfunction

    static function longint saturate(longint value);
      return value > AccMax ? AccMax : (value < AccMin ? AccMin : value);
    endfunction

    // Half-chip replica weight at position p, in 1/64 chip from the start of chip k
    static function int weight(int position, int previous, int current, int next);
      int a = 16 - position;
      int b = position - 48;
      a = a < 0 ? 0 : (a > 32 ? 32 : a);
      b = b < 0 ? 0 : (b > 32 ? 32 : b);
      return a * previous + (32 - a - b) * current + b * next;
    endfunction

    static function logic [LfsrWidth-1:0] step(logic [LfsrWidth-1:0] state, logic [LfsrWidth-1:0] taps);
      return {state[LfsrWidth-2:0], ^(state & taps)};
    endfunction

    function bit is_paired_slave(int c);
      corr_channel master;
      if (num_antennas < 2 || c % 2 == 0) return 0;
      master = channels[c-1];
      return master.running && master.word(PageCorrCtrl)[PairBit];
    endfunction

    // Take in the observed configuration bus and commit interface
    virtual function void cfg(cfg_access_t access);
      corr_channel ch;
      if (int'(access.channel) >= num_channels) begin
        chp_report::error("corr model", $sformatf("configuration access to channel %0d", access.channel));
        return;
      end
      ch = channels[access.channel];
      if (access.op == CfgCopy) begin
        for (int w = 0; w <= int'(GroupCorrLast); w++) begin
          ch.slots[access.slot][w] = ch.slots[~access.slot][w];
          ch.slot_written[access.slot][w] = ch.slot_written[~access.slot][w];
        end
      end else if (access.word <= GroupCorrLast) begin
        ch.slots[access.slot][access.word] = access.data;
        ch.slot_written[access.slot][access.word] = 1;
      end
    endfunction

    // Place the arm one cycle late, so that it acts from processing cycle t + 2 as the commit timing rule says
    virtual function void arm(arm_t item);
      corr_event event_item = new();
      event_item.kind = EventArm;
      event_item.cycle = cycle + ref_config_pkg::ArmSettleCycles - 1;
      event_item.arm = item;
      event_item.tick_index = last_tick_index;
      queue_event(item.channel, event_item);
    endfunction

    // Place the abort one cycle late as well, because it passes the same slice register as an arm
    virtual function void abort(channel_t channel);
      corr_event event_item = new();
      event_item.kind = EventAbort;
      event_item.cycle = cycle + ref_config_pkg::ArmSettleCycles - 1;
      queue_event(channel, event_item);
    endfunction

    virtual function void rate(rate_write_t item);
      corr_event event_item = new();
      event_item.kind = EventRate;
      event_item.cycle = cycle;
      event_item.rate = item;
      queue_event(item.channel, event_item);
    endfunction

    function void queue_event(channel_t channel, corr_event event_item);
      if (int'(channel) >= num_channels) begin
        chp_report::error("corr model", $sformatf("event for channel %0d", channel));
        return;
      end
      channels[channel].events.push_back(event_item);
    endfunction

    virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
      corr_sample_t item;
      item.index = index;
      item.epoch = epoch;
      item.cycle = cycle;
      item.i[0] = int'(i0);
      item.q[0] = int'(q0);
      item.i[1] = int'(i1);
      item.q[1] = int'(q1);
      if (last_tick_index >= 0 && longint'(index) != last_tick_index + 1) begin
        chp_report::error("corr model", $sformatf("sample index %0d follows %0d", index, last_tick_index));
      end
      last_tick_index = longint'(index);
      samples.push_back(item);
    endfunction

    // A sample is modelled once every channel has processed it, four cycles after its tick
    virtual function void end_of_cycle(longint cycle);
      this.cycle = cycle + 1;
      advance(cycle);
      check_observed_switches(cycle);
    endfunction

    function void advance(longint up_to_cycle);
      while (samples.size() > 0 && samples[0].cycle + SlotsPerSlice <= up_to_cycle) begin
        process_sample(samples.pop_front());
      end
    endfunction

    // Process every queued event that happened before the channel's processing cycle
    function void apply_events(corr_channel ch, longint processing_cycle);
      while (ch.events.size() > 0 && ch.events[0].cycle < processing_cycle) begin
        apply_event(ch, ch.events.pop_front());
      end
    endfunction

    // Events left when the samples stop, such as an arm or an abort after the last tick
    function void flush_events();
      foreach (channels[c]) apply_events(channels[c], longint'(1) << 62);
    endfunction

    function void report_switch(corr_channel ch, bit started);
      switch_t item;
      item.channel = channel_t'(ch.number);
      item.generation = ch.generation;
      item.task_num = ch.task_num;
      item.started = started;
      ch.switches.push_back(item);
    endfunction

    function void apply_event(corr_channel ch, corr_event event_item);
      case (event_item.kind)
        EventArm: apply_arm(ch, event_item);
        EventAbort: apply_abort(ch);
        default: apply_rate(ch, event_item.rate);
      endcase
    endfunction

    function void apply_arm(corr_channel ch, corr_event event_item);
      arm_t item = event_item.arm;
      rx_time_t start = {ch.pending_word(PageStartHi), ch.pending_word(PageStartLo)};
      bit starting = item.kind == ArmStart || item.kind == ArmRetask;

      if (starting && longint'(start) <= event_item.tick_index) begin
        refusals_expected++;
        return;
      end
      if (item.kind == ArmCommit && !ch.running && !ch.start_pending) begin
        ch.generation++;
        report_switch(ch, 0);
        return;
      end
      if (starting && !ch.running) begin
        ch.start_pending = 1;
        ch.start_sample = start;
        ch.start_increments = 1;
        ch.armed = 0;
        return;
      end
      ch.armed = 1;
      ch.arm = item;
      if (starting) ch.arm.kind = ArmRetask;
    endfunction

    function void apply_abort(corr_channel ch);
      switch_t item;
      ch.running = 0;
      ch.start_pending = 0;
      ch.armed = 0;
      ch.clear_sums();
      foreach (ch.dumps[d]) ch.dumps[d].droppable = 1;
      ch.generation++;
      ch.task_num++;
      item.channel = channel_t'(ch.number);
      item.generation = ch.generation;
      item.task_num = ch.task_num;
      item.started = 0;
      ch.aborts.push_back(item);
    endfunction

    function void apply_rate(corr_channel ch, rate_write_t item);
      if (!ch.running || item.task_num != ch.task_num || is_paired_slave(ch.number)) return;
      ch.freq_next = item.carrier_freq;
      ch.rate_next = item.code_rate;
    endfunction

    function void start_task(corr_channel ch);
      ch.running = 1;
      ch.start_pending = 0;
      ch.carrier = {32'd0, ch.word(PageCarrierPhase)};
      ch.freq = ch.word(PageCarrierFreq);
      ch.freq_next = ch.freq;
      ch.chip = '0;
      ch.fraction = ch.word(PageCodeFraction);
      ch.rate = ch.word(PageCodeRate);
      ch.rate_next = ch.rate;
      ch.xa = ch.word(PageXaInit)[LfsrWidth-1:0];
      ch.xbi = ch.word(PageXbiInit)[LfsrWidth-1:0];
      ch.xbq = ch.word(PageXbqInit)[LfsrWidth-1:0];
      ch.history_i = '0;
      ch.history_q = 0;
      ch.dump_number = 0;
      ch.epoch = ch.word(PageEpochInit);
      ch.clear_sums();
      for (int w = 0; w <= int'(PageEpochInit); w++) begin
        if (!ch.slot_written[ch.generation[0]][w] && w != 13) begin
          chp_report::error("corr model", $sformatf("channel %0d starts with page word %0d never written",
                                                    ch.number, w));
        end
      end
    endfunction

    function void accumulate(corr_channel ch, int table_index, int weights[NumSums], int i, int q);
      int mixed_re = i * CosTable[table_index] + q * SinTable[table_index];
      int mixed_im = q * CosTable[table_index] - i * SinTable[table_index];
      for (int t = 0; t < 3; t++) begin
        ch.sums[t][0] = saturate(ch.sums[t][0] + longint'(mixed_re * weights[t]));
        ch.sums[t][1] = saturate(ch.sums[t][1] + longint'(mixed_im * weights[t]));
        ch.sums[t+3][0] = saturate(ch.sums[t+3][0] + longint'(mixed_im * weights[t+3]));
        ch.sums[t+3][1] = saturate(ch.sums[t+3][1] - longint'(mixed_re * weights[t+3]));
      end
      ch.sums[6][0] = saturate(ch.sums[6][0] + longint'(mixed_re * weights[6]));
      ch.sums[6][1] = saturate(ch.sums[6][1] + longint'(mixed_im * weights[6]));
    endfunction

    function dump_t make_dump(corr_channel ch, corr_channel source, rx_time_t sample_time, bit last, bit slave);
      dump_t item;
      item.channel = channel_t'(ch.number);
      item.generation = source.generation;
      item.task_num = source.task_num;
      item.epoch = source.epoch;
      item.sample_time = sample_time;
      item.slave = slave;
      item.last = last;
      item.sums.data_early = {acc_t'(ch.sums[0][0]), acc_t'(ch.sums[0][1])};
      item.sums.data_prompt = {acc_t'(ch.sums[1][0]), acc_t'(ch.sums[1][1])};
      item.sums.data_late = {acc_t'(ch.sums[2][0]), acc_t'(ch.sums[2][1])};
      item.sums.pilot_early = {acc_t'(ch.sums[3][0]), acc_t'(ch.sums[3][1])};
      item.sums.pilot_prompt = {acc_t'(ch.sums[4][0]), acc_t'(ch.sums[4][1])};
      item.sums.pilot_late = {acc_t'(ch.sums[5][0]), acc_t'(ch.sums[5][1])};
      item.sums.noise = {acc_t'(ch.sums[6][0]), acc_t'(ch.sums[6][1])};
      return item;
    endfunction

    virtual function void push_dump(corr_channel ch, dump_t item);
      expected_dump entry = new();
      entry.dump = item;
      ch.dumps.push_back(entry);
    endfunction

    // One sample of a running master or single channel
    function void process_running(corr_channel ch, corr_sample_t item);
      logic [31:0] control = ch.word(PageCorrCtrl);
      logic [31:0] lengths = ch.word(PageCodeLengths);
      logic [ChipIndexWidth-1:0] code_length = lengths[CodeLengthLsb+:ChipIndexWidth];
      logic [LfsrWidth-1:0] xa_short = lengths[XaShortLsb+:LfsrWidth];
      logic [LfsrWidth-1:0] xa_init = ch.word(PageXaInit)[LfsrWidth-1:0];
      logic [LfsrWidth-1:0] xbi_init = ch.word(PageXbiInit)[LfsrWidth-1:0];
      logic [LfsrWidth-1:0] xbq_init = ch.word(PageXbqInit)[LfsrWidth-1:0];
      logic [ChipIndexWidth-1:0] next_chip = ch.chip + 1'b1;
      int antenna = num_antennas > 1 ? int'(control[AntennaBit]) : 0;
      int table_index = int'(ch.carrier[31:28]);
      int position = int'(ch.fraction[31:26]);
      int offset = 2 * spacing(control);
      int delay = noise_delay(control);
      bit current_i;
      bit current_q;
      bit following_i;
      bit following_q;
      int weights[NumSums];
      logic [32:0] code_sum;
      bit code_epoch;

      ch.slave_dump_due = 0;

      // Form the chip window
      current_i = ch.xa[12] ^ ch.xbi[12];
      current_q = ch.xa[12] ^ ch.xbq[12];
      if (next_chip == code_length) begin
        following_i = xa_init[12] ^ xbi_init[12];
        following_q = xa_init[12] ^ xbq_init[12];
      end else if (13'(next_chip) == xa_short) begin
        following_i = xa_init[12] ^ ch.xbi[11];
        following_q = xa_init[12] ^ ch.xbq[11];
      end else begin
        following_i = ch.xa[11] ^ ch.xbi[11];
        following_q = ch.xa[11] ^ ch.xbq[11];
      end

      // Weigh the early, prompt and late taps of I5 and Q5, then the noise tap
      weights[0] = weight(position + offset, chip_value(ch.history_i[0]), chip_value(current_i),
                          chip_value(following_i));
      weights[1] = weight(position, chip_value(ch.history_i[0]), chip_value(current_i), chip_value(following_i));
      weights[2] = weight(position - offset, chip_value(ch.history_i[0]), chip_value(current_i),
                          chip_value(following_i));
      weights[3] = weight(position + offset, chip_value(ch.history_q), chip_value(current_q),
                          chip_value(following_q));
      weights[4] = weight(position, chip_value(ch.history_q), chip_value(current_q), chip_value(following_q));
      weights[5] = weight(position - offset, chip_value(ch.history_q), chip_value(current_q),
                          chip_value(following_q));
      weights[6] = weight(position, chip_value(ch.history_i[delay]), chip_value(ch.history_i[delay-1]),
                          chip_value(ch.history_i[delay-2]));

      accumulate(ch, table_index, weights, item.i[antenna], item.q[antenna]);
      ch.last_table = table_index;
      ch.last_weights = weights;

      // Advance the NCOs
      ch.carrier = ch.carrier + {{32{ch.freq[31]}}, ch.freq};
      code_sum = {1'b0, ch.fraction} + {1'b0, ch.rate};
      ch.fraction = code_sum[31:0];
      code_epoch = 0;
      if (code_sum[32]) begin
        ch.history_i = {ch.history_i[14:0], current_i};
        ch.history_q = current_q;
        if (next_chip == code_length) begin
          code_epoch = 1;
        end else begin
          ch.chip = next_chip;
          ch.xbi = step(ch.xbi, ch.word(PageXbiTaps)[LfsrWidth-1:0]);
          ch.xbq = step(ch.xbq, ch.word(PageXbqTaps)[LfsrWidth-1:0]);
          ch.xa = 13'(next_chip) == xa_short ? xa_init : step(ch.xa, ch.word(PageXaTaps)[LfsrWidth-1:0]);
        end
      end
      if (code_epoch) finish_period(ch, item.index);
    endfunction

    // Dump, then switch rates, generation and generators at a code epoch
    function void finish_period(corr_channel ch, rx_time_t index);
      bit retask = ch.armed && ch.arm.kind == ArmRetask;
      bit nh20_boundary = ch.dump_number % 20 == 19;
      bit switching = ch.armed && ch.arm.kind == ArmCommit && (!ch.arm.nh20_hold || nh20_boundary);
      rx_time_t start = {ch.pending_word(PageStartHi), ch.pending_word(PageStartLo)};

      push_dump(ch, make_dump(ch, ch, index + 1, retask, 0));
      ch.slave_dump = make_dump(ch, ch, index + 1, retask, 1);
      ch.slave_dump_due = 1;
      ch.clear_sums();
      ch.dump_number++;
      ch.epoch++;
      ch.freq = ch.freq_next;
      ch.rate = ch.rate_next;

      if (switching) begin
        ch.generation++;
        ch.armed = 0;
        report_switch(ch, 0);
      end
      if (retask) begin
        ch.armed = 0;
        ch.running = 0;
        ch.task_num++;
        ch.generation++;
        if (start <= index) begin
          report_switch(ch, 0);
        end else begin
          ch.start_pending = 1;
          ch.start_sample = start;
          ch.start_increments = 0;
        end
        return;
      end

      ch.chip = '0;
      ch.xa = ch.word(PageXaInit)[LfsrWidth-1:0];
      ch.xbi = ch.word(PageXbiInit)[LfsrWidth-1:0];
      ch.xbq = ch.word(PageXbqInit)[LfsrWidth-1:0];
    endfunction

    function void process_slave(corr_channel ch, corr_channel master, corr_sample_t item);
      int antenna = ch.slave_antenna;
      if (!ch.paired) begin
        ch.paired = 1;
        ch.clear_sums();
      end
      accumulate(ch, master.last_table, master.last_weights, item.i[antenna], item.q[antenna]);
      if (master.slave_dump_due) begin
        master.slave_dump.channel = channel_t'(ch.number);
        master.slave_dump.sums = make_dump(ch, master, master.slave_dump.sample_time, 0, 1).sums;
        push_dump(ch, master.slave_dump);
        master.slave_dump_due = 0;
        ch.clear_sums();
      end
    endfunction

    function void process_sample(corr_sample_t item);
      foreach (slave_active[c]) slave_active[c] = 0;
      foreach (channels[c]) begin
        corr_channel ch = channels[c];
        longint processing_cycle = item.cycle + 1 + longint'(c % SlotsPerSlice);
        int aborts_before = ch.aborts.size();
        bit aborted;

        apply_events(ch, processing_cycle);
        aborted = ch.aborts.size() != aborts_before;
        if (c % 2 == 1 && !slave_active[c]) ch.paired = 0;

        if (ch.start_pending && item.index == ch.start_sample) begin
          if (ch.start_increments) ch.generation++;
          start_task(ch);
          report_switch(ch, 1);
        end

        // A master's slave follows the master's slot as it stands for this sample, before any switch at its
        // epoch, so the slave's antenna is taken here too
        if (c % 2 == 0 && c + 1 < num_channels) begin
          slave_active[c+1] = is_paired_slave(c + 1);
          channels[c+1].slave_antenna = 1 - int'(ch.word(PageCorrCtrl)[AntennaBit]);
        end

        // A slave aborted alone skips the sample of its abort and follows its master from the next one
        if (c % 2 == 1 && slave_active[c]) begin
          if (!aborted) process_slave(ch, channels[c-1], item);
        end else if (ch.running) begin
          process_running(ch, item);
        end
      end
      if (item.epoch) begin
        epoch_count++;
        latch_all(item.index);
      end
    endfunction

    // State after the epoch sample, which the next sample will use
    function void latch_all(rx_time_t index);
      foreach (channels[c]) begin
        corr_channel ch = channels[c];
        corr_channel source = ch;
        latch_t item;
        bit slave = c % 2 == 1 && is_paired_slave(c);

        if (slave) source = channels[c-1];
        item = '0;
        item.channel = channel_t'(c);
        item.generation = source.generation;
        item.task_num = source.task_num;
        item.active = source.running;
        item.slave = slave;
        if (source.running) begin
          item.epoch = source.epoch;
          item.chip_index = source.chip;
          item.code_fraction = source.fraction;
          item.carrier_cycles = source.carrier[63:32];
          item.carrier_fraction = source.carrier[31:0];
          item.carrier_freq = source.freq;
          item.code_rate = source.rate;
        end
        latches.push_back(item);
        if (item.active) measurements.push_back(measurement_record(item, index));
      end
    endfunction

    // Build the measurement record of an active latch, whose C/N0 and lock flags come from the tracking unit
    function record_t measurement_record(latch_t item, rx_time_t index);
      record_t record;
      record = '0;
      record.header.record_type = RecordMeasurement;
      record.header.channel = 8'(item.channel);
      record.header.generation = item.generation;
      record.header.task_num = item.task_num;
      record.header.sequence_num = 16'(measurement_sequence);
      record.header.flags = 16'(item.slave);
      record.time_stamp = index;
      record.payload[0] = {item.code_fraction, 18'd0, item.chip_index};
      record.payload[1] = {item.carrier_fraction, item.carrier_cycles};
      record.payload[2] = {item.code_rate, item.carrier_freq};
      record.payload[3] = {32'(epoch_count), item.epoch};
      measurement_sequence++;
      return record;
    endfunction

    virtual function void record(int source, record_t item);
      record_t expected;
      record_t mask;
      if (source != 0 || !check_measurements) return;
      advance(cycle - 1);
      if (measurements.size() == 0) begin
        chp_report::error("corr model", $sformatf("unexpected measurement record for channel %0d",
                                                  item.header.channel));
        return;
      end
      expected = measurements.pop_front();
      mask = '1;
      mask.header.flags[1] = 0;
      mask.payload[4][18:0] = '0;
      measurements_checked++;
      if ((item & mask) != (expected & mask)) begin
        chp_report::error("corr model", $sformatf("measurement record mismatch\n  got      %h\n  expected %h",
                                                  item, expected));
      end
    endfunction

    // Compare with what the design produced
    virtual function void dump(dump_t item);
      corr_channel ch;
      expected_dump entry;

      if (!check_dumps) return;
      advance(cycle - 1);
      if (int'(item.channel) >= num_channels) begin
        chp_report::error("corr model", $sformatf("dump of channel %0d", item.channel));
        return;
      end
      ch = channels[item.channel];
      while (ch.dumps.size() > 0 && ch.dumps[0].droppable && ch.dumps[0].dump != item) begin
        void'(ch.dumps.pop_front());
        dumps_dropped_by_abort++;
      end
      if (ch.dumps.size() == 0) begin
        chp_report::error("corr model", {"unexpected dump ", format_dump(item)});
        return;
      end
      entry = ch.dumps.pop_front();
      dumps_checked++;
      if (entry.dump != item) begin
        chp_report::error("corr model", {"dump mismatch\n  got      ", format_dump(item),
                                         "\n  expected ", format_dump(entry.dump)});
      end
    endfunction

    virtual function void latch(latch_t item);
      latch_t expected;
      if (!check_latches) return;
      advance(cycle - 1);
      if (latches.size() == 0) begin
        chp_report::error("corr model", {"unexpected latch ", format_latch(item)});
        return;
      end
      expected = latches.pop_front();
      latches_checked++;
      if (expected != item) begin
        chp_report::error("corr model", {"latch mismatch\n  got      ", format_latch(item),
                                         "\n  expected ", format_latch(expected)});
      end
    endfunction

    function void check_switch(ref switch_t expected_queue[$], input switch_t item, input string what);
      switch_t expected;
      if (expected_queue.size() == 0) begin
        chp_report::error("corr model", $sformatf("unexpected %s: channel %0d generation %0d task %0d started %0d",
                                                  what, item.channel, item.generation, item.task_num,
                                                  item.started));
        return;
      end
      expected = expected_queue.pop_front();
      switches_checked++;
      if (expected != item) begin
        chp_report::error("corr model", $sformatf(
                          "%s of channel %0d: got generation %0d task %0d started %0d, expected %0d %0d %0d",
                          what, item.channel, item.generation, item.task_num, item.started,
                          expected.generation, expected.task_num, expected.started));
      end
    endfunction

    // Switches and abort completions are checked once the model has processed every sample ticked
    // up to the cycle they were reported in
    virtual function void switch_event(switch_t item);
      observed_switches.push_back(item);
      observed_switch_cycles.push_back(cycle);
      observed_is_abort.push_back(0);
    endfunction

    virtual function void abort_done(switch_t item);
      observed_switches.push_back(item);
      observed_switch_cycles.push_back(cycle);
      observed_is_abort.push_back(1);
    endfunction

    function void check_observed_switches(longint up_to_cycle);
      while (observed_switches.size() > 0 && observed_switch_cycles[0] + SlotsPerSlice <= up_to_cycle) begin
        switch_t item = observed_switches.pop_front();
        longint reported = observed_switch_cycles.pop_front();
        bit is_abort = observed_is_abort.pop_front();
        if (int'(item.channel) >= num_channels) begin
          chp_report::error("corr model", $sformatf("switch of channel %0d", item.channel));
          continue;
        end
        apply_events(channels[item.channel], reported + 1);
        if (is_abort) check_switch(channels[item.channel].aborts, item, "abort done");
        else check_switch(channels[item.channel].switches, item, "switch");
      end
    endfunction

    virtual function void refuse(channel_t channel);
      refusals_seen++;
    endfunction

    // After an abort has completed, dumps still waiting as droppable were dropped by it
    function void settle_drops(int channel);
      while (channels[channel].dumps.size() > 0 && channels[channel].dumps[0].droppable) begin
        void'(channels[channel].dumps.pop_front());
        dumps_dropped_by_abort++;
      end
    endfunction

    // Everything the model still expects, after the design has had time to deliver it
    function void final_check();
      int missing = 0;
      advance(longint'(1) << 62);
      check_observed_switches(longint'(1) << 62);
      flush_events();
      foreach (channels[c]) begin
        foreach (channels[c].dumps[d]) if (!channels[c].dumps[d].droppable) missing++;
        if (channels[c].switches.size() > 0) begin
          chp_report::error("corr model", $sformatf("channel %0d: %0d switches never reported", c,
                                                    channels[c].switches.size()));
        end
        if (channels[c].aborts.size() > 0) begin
          chp_report::error("corr model", $sformatf("channel %0d: %0d aborts never completed", c,
                                                    channels[c].aborts.size()));
        end
      end
      if (missing > 0) chp_report::error("corr model", $sformatf("%0d expected dumps never arrived", missing));
      if (check_latches && latches.size() > 0) begin
        chp_report::error("corr model", $sformatf("%0d expected latch records never arrived", latches.size()));
      end
      if (check_measurements && measurements.size() > 0) begin
        chp_report::error("corr model", $sformatf("%0d expected measurement records never arrived",
                                                  measurements.size()));
      end
      if (refusals_seen != refusals_expected) begin
        chp_report::error("corr model", $sformatf("%0d start refusals, expected %0d", refusals_seen,
                                                  refusals_expected));
      end
      chp_report::info("corr model", $sformatf("%0d dumps, %0d latch records, %0d measurement records, %0d switches checked",
                                               dumps_checked, latches_checked, measurements_checked,
                                               switches_checked));
    endfunction

    static function string format_sums(corr_sums_t sums);
      cacc_t values[NumSums] = '{sums.data_early, sums.data_prompt, sums.data_late, sums.pilot_early,
                                 sums.pilot_prompt, sums.pilot_late, sums.noise};
      string names[NumSums] = '{"DE", "DP", "DL", "PE", "PP", "PL", "N"};
      string text = "";
      foreach (values[t]) begin
        int re = int'(signed'(values[t].re));
        int im = int'(signed'(values[t].im));
        text = {text, $sformatf(" %s %0d,%0d", names[t], re, im)};
      end
      return text;
    endfunction

    static function string format_dump(dump_t item);
      return {$sformatf("ch %0d gen %0d task %0d epoch %0d time %0d slave %0d last %0d", item.channel,
                        item.generation, item.task_num, item.epoch, item.sample_time, item.slave, item.last),
              format_sums(item.sums)};
    endfunction

    static function string format_latch(latch_t item);
      return $sformatf({"ch %0d gen %0d task %0d active %0d slave %0d epoch %0d chip %0d frac 0x%08h ",
                        "cycles %0d phase 0x%08h freq %0d rate 0x%08h"},
                       item.channel, item.generation, item.task_num, item.active, item.slave, item.epoch,
                       item.chip_index, item.code_fraction, item.carrier_cycles, item.carrier_fraction,
                       item.carrier_freq, item.code_rate);
    endfunction
  endclass
endpackage
