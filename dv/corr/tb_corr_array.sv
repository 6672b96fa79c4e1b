// Correlator array testbench

module tb_corr_array;
  import chp_pkg::*;
  import chp_regs_pkg::*;

  parameter int unsigned NumAntennas = 1;
  localparam int unsigned NumSlices = 12;
  localparam int unsigned NumChannels = SlotsPerSlice * NumSlices;
  localparam int unsigned Terms = 14;
  localparam longint AccMax = (64'sd1 <<< (AccWidth - 1)) - 1;
  localparam longint AccMin = -(64'sd1 <<< (AccWidth - 1));
  localparam string CaseFile = "dv/tests/cases/l5_code_phase_assignments.txt";

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  // Let the RAM checkers forget every written word in reset
  always_comb chp_ram_check_pkg::hardware_reset = rst;

  chp_sample_if #(.NumAntennas(NumAntennas)) samples ();
  chp_time_if time_bus ();
  chp_cfg_if cfg ();
  chp_commit_if commit ();
  chp_rate_if rates ();
  chp_stream_if #(.payload_t(dump_t)) dumps ();
  chp_stream_if #(.payload_t(latch_t)) latches ();
  chp_csr_if csr ();

  chp_corr #(
    .NumAntennas(NumAntennas),
    .NumSlices(NumSlices),
    .CodeLength(CodeLength)
  ) dut (
    .clk(clk),
    .rst(rst),
    .samples(samples),
    .time_bus(time_bus),
    .cfg(cfg),
    .commit(commit),
    .rates(rates),
    .dumps(dumps),
    .latches(latches),
    .csr(csr)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model of one channel, written from the correlator document

  int cos_table[16];
  int sin_table[16];

  typedef struct {
    longint unsigned cycle;
    dump_t value;
  } expected_dump_t;

  class channel_model;
    int channel;
    bit [31:0] page[2][PageWords];
    bit [7:0] generation;
    bit [7:0] task_num;
    bit running;
    bit start_pending;
    bit start_increments;
    bit armed;
    bit arm_retask;
    bit arm_nh20;
    bit abort_pending;
    bit [31:0] epoch;
    int nh20;
    bit [31:0] next_freq;
    bit [31:0] next_rate;
    bit [63:0] carrier;
    bit [31:0] freq;
    bit [31:0] fraction;
    bit [31:0] rate;
    int chip_index;
    bit [12:0] xa;
    bit [12:0] xbi;
    bit [12:0] xbq;
    bit [15:0] history_i;
    bit history_q;
    longint acc[Terms];
    bit slave_fresh = 1;
    int stale_count;
    int missed_count;

    // What the channel did with the sample it processed last, for its slave
    bit last_processed;
    bit last_pair;
    bit last_antenna;
    int last_j;
    int last_weights[7];
    bit last_dump;
    dump_t last_meta;
    latch_t last_latch;

    function new(int channel);
      this.channel = channel;
    endfunction

    function bit [31:0] word(int slot, int index);
      return page[slot][index];
    endfunction

    function int code_length(int slot);
      return page[slot][PageCodeLengths][13:0];
    endfunction

    function int xa_short(int slot);
      return page[slot][PageCodeLengths][28:16];
    endfunction

    function int spacing(int slot);
      int value = page[slot][PageCorrCtrl][4:0];
      return value < 2 ? 2 : (value > 16 ? 16 : value);
    endfunction

    function int noise_delay(int slot);
      int value = page[slot][PageCorrCtrl][15:12];
      return value < 2 ? 2 : value;
    endfunction

    function bit [63:0] start_sample(int slot);
      return {page[slot][PageStartHi], page[slot][PageStartLo]};
    endfunction

    // One chip advance of a generator copy, following the numbered rules
    function automatic void advance_code(int slot, int reload_slot, ref bit [12:0] a, ref bit [12:0] bi,
                                         ref bit [12:0] bq, ref int index, output bit epoch_flag);
      int next = (index + 1) % 16384;
      epoch_flag = 0;
      if (next == code_length(slot)) begin
        index = 0;
        a = page[reload_slot][PageXaInit][12:0];
        bi = page[reload_slot][PageXbiInit][12:0];
        bq = page[reload_slot][PageXbqInit][12:0];
        epoch_flag = 1;
      end else begin
        index = next;
        bi = {bi[11:0], ^(bi & page[slot][PageXbiTaps][12:0])};
        bq = {bq[11:0], ^(bq & page[slot][PageXbqTaps][12:0])};
        if (next == xa_short(slot)) a = page[slot][PageXaInit][12:0];
        else a = {a[11:0], ^(a & page[slot][PageXaTaps][12:0])};
      end
    endfunction

    // Replica weight by summing chip values over the half-chip window in 1/64 chip steps
    function automatic int weight(int position, bit chip_prev, bit chip_cur, bit chip_next);
      int total = 0;
      for (int u = position - 16; u < position + 16; u++) begin
        bit chip_bit = u < 0 ? chip_prev : (u >= 64 ? chip_next : chip_cur);
        total += chip_bit ? -1 : 1;
      end
      return total;
    endfunction

    function automatic corr_sums_t pack_sums();
      corr_sums_t packed_sums;
      logic [Terms*AccWidth-1:0] bits;
      for (int t = 0; t < Terms; t++) bits[(Terms-1-t)*AccWidth+:AccWidth] = acc[t][AccWidth-1:0];
      packed_sums = bits;
      return packed_sums;
    endfunction

    function automatic longint saturate(longint value);
      return value > AccMax ? AccMax : (value < AccMin ? AccMin : value);
    endfunction

    // Process one sample. Returns the dump, switch, abort-done and latch of this slot.
    function automatic void process(bit [63:0] n, int sample_i[2], int sample_q[2], bit epoch_flag,
                                    channel_model master,
                                    output bit dump_out, output dump_t dump_value,
                                    output bit switch_out, output switch_t switch_value,
                                    output bit abort_out, output switch_t abort_value,
                                    output latch_t latch_value);
      int slot;
      int use_slot;
      bit do_start;
      bit do_run;
      int terms[Terms];
      bit boundary;
      bit commit_switch;
      bit retask_stop;
      bit [31:0] epoch_current;
      int nh20_current;
      int sample_re;
      int sample_im;
      int antenna;
      int mixed_re;
      int mixed_im;
      int j;
      int v;
      int s;
      int d;
      int weights[7];
      bit chips_i[3];
      bit chips_q[3];
      bit chips_n[3];
      bit [12:0] la;
      bit [12:0] lbi;
      bit [12:0] lbq;
      int lindex;
      bit flag;
      bit carry;
      bit [32:0] fraction_sum;
      bit slave_mode;
      bit fresh;
      dump_t dump_meta;

      dump_out = 0;
      switch_out = 0;
      abort_out = 0;
      dump_value = '0;
      switch_value = '0;
      abort_value = '0;
      latch_value = '0;
      latch_value.channel = channel_t'(channel);

      slot = generation[0];
      last_processed = 0;
      slave_mode = master != null && master.last_processed && master.last_pair && !abort_pending;
      fresh = slave_fresh;
      slave_fresh = !slave_mode;
      if (abort_pending) begin
        abort_pending = 0;
        running = 0;
        start_pending = 0;
        armed = 0;
        generation++;
        task_num++;
        abort_out = 1;
        abort_value = '{channel_t'(channel), generation, task_num, 1'b0};
        latch_value.generation = generation;
        latch_value.task_num = task_num;

        // A paired slave still latches its master's record on the sample of its own abort
        if (master != null && master.last_processed && master.last_pair) begin
          latch_value = master.last_latch;
          latch_value.channel = channel_t'(channel);
          latch_value.slave = 1;
        end
        return;
      end

      // A slave uses the master's replica with the other antenna's sample
      if (slave_mode) begin
        antenna = !master.last_antenna;
        j = master.last_j;
        mixed_re = sample_i[antenna] * cos_table[j] + sample_q[antenna] * sin_table[j];
        mixed_im = sample_q[antenna] * cos_table[j] - sample_i[antenna] * sin_table[j];
        for (int tap = 0; tap < 3; tap++) begin
          terms[2*tap] = mixed_re * master.last_weights[tap];
          terms[2*tap+1] = mixed_im * master.last_weights[tap];
          terms[2*tap+6] = mixed_im * master.last_weights[tap+3];
          terms[2*tap+7] = -mixed_re * master.last_weights[tap+3];
        end
        terms[12] = mixed_re * master.last_weights[6];
        terms[13] = mixed_im * master.last_weights[6];
        for (int t = 0; t < Terms; t++) acc[t] = saturate((fresh ? 0 : acc[t]) + terms[t]);
        if (master.last_dump) begin
          dump_out = 1;
          dump_value = master.last_meta;
          dump_value.channel = channel_t'(channel);
          dump_value.slave = 1;
          dump_value.sums = pack_sums();
          for (int t = 0; t < Terms; t++) acc[t] = 0;
        end
        latch_value = master.last_latch;
        latch_value.channel = channel_t'(channel);
        latch_value.slave = 1;
        return;
      end

      do_start = start_pending && n == start_sample(start_increments ? !slot : slot);
      do_run = !do_start && running;
      if (!do_start && !do_run) begin
        if (armed) begin
          armed = 0;
          generation++;
          switch_out = 1;
          switch_value = '{channel_t'(channel), generation, task_num, 1'b0};
        end
        latch_value.generation = generation;
        latch_value.task_num = task_num;
        return;
      end

      if (do_start) begin
        if (start_increments) generation++;
        use_slot = generation[0];
        start_pending = 0;
        running = 1;
        armed = 0;
        carrier = {32'd0, page[use_slot][PageCarrierPhase]};
        freq = page[use_slot][PageCarrierFreq];
        next_freq = freq;
        fraction = page[use_slot][PageCodeFraction];
        rate = page[use_slot][PageCodeRate];
        next_rate = rate;
        chip_index = 0;
        xa = page[use_slot][PageXaInit][12:0];
        xbi = page[use_slot][PageXbiInit][12:0];
        xbq = page[use_slot][PageXbqInit][12:0];
        history_i = 0;
        history_q = 0;
        epoch = page[use_slot][PageEpochInit];
        nh20 = 0;
        for (int t = 0; t < Terms; t++) acc[t] = 0;
        switch_out = 1;
        switch_value = '{channel_t'(channel), generation, task_num, 1'b1};
      end
      use_slot = generation[0];

      // Carrier and mixing
      j = carrier[31:28];
      antenna = NumAntennas > 1 ? page[use_slot][PageCorrCtrl][AntennaBit] : 0;
      sample_re = sample_i[antenna];
      sample_im = sample_q[antenna];
      mixed_re = sample_re * cos_table[j] + sample_im * sin_table[j];
      mixed_im = sample_im * cos_table[j] - sample_re * sin_table[j];

      // Chip window, with the next chip taken from a generator copy
      la = xa;
      lbi = xbi;
      lbq = xbq;
      lindex = chip_index;
      advance_code(use_slot, use_slot, la, lbi, lbq, lindex, flag);
      chips_i = '{history_i[0], xa[12] ^ xbi[12], la[12] ^ lbi[12]};
      chips_q = '{history_q, xa[12] ^ xbq[12], la[12] ^ lbq[12]};
      d = noise_delay(use_slot);
      chips_n = '{history_i[d], history_i[d-1], history_i[d-2]};

      v = fraction[31:26];
      s = spacing(use_slot);
      weights[0] = weight(v + 2 * s, chips_i[0], chips_i[1], chips_i[2]);
      weights[1] = weight(v, chips_i[0], chips_i[1], chips_i[2]);
      weights[2] = weight(v - 2 * s, chips_i[0], chips_i[1], chips_i[2]);
      weights[3] = weight(v + 2 * s, chips_q[0], chips_q[1], chips_q[2]);
      weights[4] = weight(v, chips_q[0], chips_q[1], chips_q[2]);
      weights[5] = weight(v - 2 * s, chips_q[0], chips_q[1], chips_q[2]);
      weights[6] = weight(v, chips_n[0], chips_n[1], chips_n[2]);
      for (int tap = 0; tap < 3; tap++) begin
        terms[2*tap] = mixed_re * weights[tap];
        terms[2*tap+1] = mixed_im * weights[tap];
        terms[2*tap+6] = mixed_im * weights[tap+3];
        terms[2*tap+7] = -mixed_re * weights[tap+3];
      end
      terms[12] = mixed_re * weights[6];
      terms[13] = mixed_im * weights[6];
      for (int t = 0; t < Terms; t++) acc[t] = saturate(acc[t] + terms[t]);

      // Advance the NCOs
      carrier = carrier + {{32{freq[31]}}, freq};
      fraction_sum = {1'b0, fraction} + {1'b0, rate};
      fraction = fraction_sum[31:0];
      carry = fraction_sum[32];
      boundary = carry && ((chip_index + 1) % 16384 == code_length(use_slot));
      epoch_current = epoch;
      nh20_current = nh20;
      commit_switch = do_run && boundary && armed && !arm_retask && (!arm_nh20 || nh20_current == 19);
      retask_stop = do_run && boundary && armed && arm_retask;
      if (carry) begin
        bit old_i = xa[12] ^ xbi[12];
        bit old_q = xa[12] ^ xbq[12];
        advance_code(use_slot, (commit_switch || retask_stop) ? !use_slot : use_slot, xa, xbi, xbq,
                     chip_index, flag);
        history_i = {history_i[14:0], old_i};
        history_q = old_q;
      end

      dump_meta = '0;
      dump_meta.channel = channel_t'(channel);
      dump_meta.generation = generation;
      dump_meta.task_num = task_num;
      dump_meta.epoch = epoch_current;
      dump_meta.sample_time = n + 1;
      dump_meta.last = retask_stop;
      if (boundary) begin
        dump_out = 1;
        dump_value = dump_meta;
        dump_value.sums = pack_sums();
        for (int t = 0; t < Terms; t++) acc[t] = 0;
        epoch++;
        nh20 = nh20 == 19 ? 0 : nh20 + 1;
        freq = next_freq;
        rate = next_rate;
      end

      if (commit_switch) begin
        armed = 0;
        generation++;
        switch_out = 1;
        switch_value = '{channel_t'(channel), generation, task_num, 1'b0};
      end
      if (retask_stop) begin
        armed = 0;
        running = 0;
        generation++;
        task_num++;
        start_increments = 0;
        if (start_sample(generation[0]) > n) begin
          start_pending = 1;
        end else begin
          switch_out = 1;
          switch_value = '{channel_t'(channel), generation, task_num, 1'b0};
        end
      end

      last_processed = 1;
      last_pair = page[use_slot][PageCorrCtrl][PairBit];
      last_antenna = page[use_slot][PageCorrCtrl][AntennaBit];
      last_j = j;
      last_weights = weights;
      last_dump = boundary;
      last_meta = dump_meta;

      latch_value.generation = generation;
      latch_value.task_num = task_num;
      if (running) begin
        latch_value.active = 1;
        latch_value.epoch = epoch;
        latch_value.chip_index = ChipIndexWidth'(chip_index);
        latch_value.code_fraction = fraction;
        latch_value.carrier_cycles = carrier[63:32];
        latch_value.carrier_fraction = carrier[31:0];
        latch_value.carrier_freq = freq;
        latch_value.code_rate = rate;
      end
      last_latch = latch_value;
    endfunction
  endclass

  channel_model model[NumChannels];

  // ---------------------------------------------------------------------------------------------
  // Stimulus state

  int errors = 0;
  int dumps_checked = 0;
  int latches_checked = 0;
  int events_checked = 0;
  expected_dump_t expected[NumChannels][$];
  dump_t optional_dumps[NumChannels][$];
  switch_t expected_switch[NumChannels][$];
  switch_t expected_abort[NumChannels][$];
  channel_t expected_refuse[$];
  latch_t latched[NumChannels];
  int latch_next_channel = 0;
  bit latch_round_open = 0;
  int overrun_seen = 0;
  bit overruns_allowed = 0;
  int model_drops[NumChannels];

  // Signal source
  string test_name;
  int tick_gap_extra = 0;
  int dump_ready_period = 1;
  int dump_ready_gap = 0;
  int dump_accept_age = 1000;
  int dump_ready_percent = 100;
  int latch_ready_percent = 100;
  bit synthetic_signal = 0;
  real signal_phase_offset = 0.0;
  real signal_amplitude = 6.0;
  bit [12:0] signal_init_i;
  bit [12:0] signal_init_q;
  bit signal_code_i[$];
  bit signal_code_q[$];
  int epoch_every = 0;
  longint unsigned sample_counter = 0;
  bit [63:0] epoch_samples[$];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("  ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Build one period of a code with the L5 reset taps
  function automatic void build_code(bit [12:0] init, ref bit code[$]);
    bit [12:0] a = LfsrAllOnes;
    bit [12:0] b = init;
    code.delete();
    for (int k = 0; k < CodeLength; k++) begin
      code.push_back(a[12] ^ b[12]);
      b = {b[11:0], ^(b & XbTapsL5)};
      if (k + 1 == XaShortCycle) a = LfsrAllOnes;
      else a = {a[11:0], ^(a & XaTapsL5)};
    end
  endfunction

  // Average of a code over the half-chip window around a phase, in 1/64 chip steps
  function automatic real code_average(ref bit code[$], real phase);
    longint start = longint'($floor((phase - 0.25) * 64.0));
    int total = 0;
    for (longint u = start; u < start + 32; u++) begin
      longint chip = (u >= 0 ? u / 64 : (u - 63) / 64) % CodeLength;
      if (chip < 0) chip += CodeLength;
      total += code[chip] ? -1 : 1;
    end
    return real'(total) / 32.0;
  endfunction

  function automatic int quantize(real value);
    int result = int'($floor(value + 0.5));
    return result > 7 ? 7 : (result < -8 ? -8 : result);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers. Requests change at the falling edge and hold for one cycle, so the design and the model
  // both sample them at the next rising edge.

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic cfg_write(int channel, int slot, int index, bit [31:0] data);
    cfg.valid = 1'b1;
    cfg.access = '{CfgWrite, channel_t'(channel), 1'(slot), page_word_t'(index), data};
    @(negedge clk);
    while (!cfg.ready) @(negedge clk);
    cfg.valid = 1'b0;
  endtask

  task automatic cfg_copy(int channel, int slot);
    cfg.valid = 1'b1;
    cfg.access = '{CfgCopy, channel_t'(channel), 1'(slot), page_word_t'(0), 32'd0};
    @(negedge clk);
    while (!cfg.ready) @(negedge clk);
    cfg.valid = 1'b0;
  endtask

  task automatic arm_channel(int channel, arm_kind_e kind, bit nh20_hold);
    commit.arm_valid = 1'b1;
    commit.arm = '{channel_t'(channel), kind, nh20_hold, 1'b0};
    @(negedge clk);
    commit.arm_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic abort_channel(int channel);
    commit.abort_valid = 1'b1;
    commit.abort_channel = channel_t'(channel);
    @(negedge clk);
    commit.abort_valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic rate_write(int channel, bit [31:0] freq, bit [31:0] code_rate, int task_num,
                            bit [31:0] epoch);
    rates.valid = 1'b1;
    rates.write = '{channel_t'(channel), generation_t'(0), task_num_t'(task_num), epoch, freq,
                     code_rate};
    @(negedge clk);
    rates.valid = 1'b0;
  endtask

  task automatic csr_access(bit write, int byte_offset, bit [31:0] data, output bit [31:0] read_data,
                            output bit error);
    csr.request = 1'b1;
    csr.write = write;
    csr.address = 8'(byte_offset >> 2);
    csr.write_data = data;
    csr.write_strobe = 4'hF;
    @(negedge clk);
    csr.request = 1'b0;
    while (!csr.response) @(negedge clk);
    read_data = csr.read_data;
    error = csr.error;
  endtask

  // Write a whole correlator page into the pending slot, the way a start commit does
  task automatic program_page(int channel, bit [31:0] words[PageWords]);
    int pending = !model[channel].generation[0];
    cfg_copy(channel, pending);
    for (int word_index = 0; word_index <= int'(GroupCorrLast); word_index++) begin
      cfg_write(channel, pending, word_index, words[word_index]);
    end
  endtask

  function automatic void default_page(output bit [31:0] words[PageWords]);
    for (int index = 0; index < PageWords; index++) words[index] = page_reset_value(page_word_t'(index));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sample source: a tick every four cycles, or four or five when jitter is on

  int tick_countdown = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      samples.tick <= 1'b0;
      tick_countdown <= 3;
    end else if (tick_countdown == 0) begin
      int gap;
      bit [63:0] index;
      index = sample_counter;
      samples.tick <= 1'b1;
      time_bus.sample_index <= index;
      time_bus.epoch <= (epoch_every > 0 && index % epoch_every == 0)
          || (epoch_samples.size() > 0 && epoch_samples[0] == index);
      if (epoch_samples.size() > 0 && epoch_samples[0] <= index) void'(epoch_samples.pop_front());
      for (int antenna = 0; antenna < NumAntennas; antenna++) begin
        if (synthetic_signal) begin
          real phase;
          phase = signal_phase_offset + 0.5 * real'(index) + (antenna == 1 ? 0.125 : 0.0);
          samples.i[antenna] <= sample_t'(quantize(signal_amplitude * code_average(signal_code_i, phase)));
          samples.q[antenna] <= sample_t'(quantize(signal_amplitude * code_average(signal_code_q, phase)));
        end else begin
          samples.i[antenna] <= sample_t'($urandom_range(15, 0));
          samples.q[antenna] <= sample_t'($urandom_range(15, 0));
        end
      end
      sample_counter <= sample_counter + 1;
      if (index % 5000 == 0 && index > 0) $display("  sample %0d, cycle %0d, %0d dumps checked", index, cycle,
                                                   dumps_checked);
      gap = 3 + (tick_gap_extra > 0 && $urandom_range(99, 0) < tick_gap_extra ? 1 : 0);
      tick_countdown <= gap;
    end else begin
      samples.tick <= 1'b0;
      time_bus.epoch <= 1'b0;
      tick_countdown <= tick_countdown - 1;
    end
  end

  // Ready patterns of the two output streams
  always @(posedge clk) begin
    int age;
    age = dumps.valid && dumps.ready ? 1 : dump_accept_age + 1;
    dump_accept_age <= age;
    // Take a dump at most every dump_ready_gap cycles, at once when one is offered, as the
    // integration unit does
    if (dump_ready_gap > 0) dumps.ready <= age >= dump_ready_gap;
    else if (dump_ready_period > 1) dumps.ready <= cycle % dump_ready_period == 0;
    else dumps.ready <= $urandom_range(99, 0) < dump_ready_percent;
    latches.ready <= $urandom_range(99, 0) < latch_ready_percent;
  end

  // ---------------------------------------------------------------------------------------------
  // Model stepping and checking, on the same edges as the design

  bit model_proc_valid = 0;
  // Arms and aborts pass a register in each slice, so the model takes them one cycle late
  bit model_arm_valid = 0;
  arm_t model_arm;
  bit model_abort_valid = 0;
  channel_t model_abort_channel;
  int model_proc_slot = 0;
  bit [63:0] model_index;
  bit model_epoch;
  int model_i[2];
  int model_q[2];
  bit [3:0] model_latch_pending = 0;

  always @(posedge clk) begin
    int channel;
    channel_model m;
    bit [63:0] now;
    bit starts;
    bit dump_out, switch_out, abort_out;
    dump_t dump_value;
    switch_t switch_value, abort_value;
    latch_t latch_value;
    if (rst) begin
      model_proc_valid = 0;
      model_arm_valid = 0;
      model_abort_valid = 0;
    end else begin
      // Process the slot of this cycle
      if (model_proc_valid) begin
        for (int slice = 0; slice < NumSlices; slice++) begin
          channel = slice * SlotsPerSlice + model_proc_slot;
          model[channel].process(model_index, model_i, model_q, model_epoch,
                                 NumAntennas > 1 && model_proc_slot % 2 == 1 ? model[channel-1] : null,
                                 dump_out, dump_value,
                                 switch_out, switch_value, abort_out, abort_value, latch_value);
          if (dump_out) expected[channel].push_back('{cycle, dump_value});
          if (switch_out) expected_switch[channel].push_back(switch_value);
          if (abort_out) begin
            expected_abort[channel].push_back(abort_value);
            while (expected[channel].size() > 0) optional_dumps[channel].push_back(expected[channel].pop_front().value);
          end
          if (model_epoch) latched[channel] = latch_value;
        end
      end

      // Follow the processing cycles
      if (samples.tick) begin
        model_proc_valid = 1;
        model_proc_slot = 0;
        model_index = time_bus.sample_index;
        model_epoch = time_bus.epoch;
        for (int antenna = 0; antenna < NumAntennas; antenna++) begin
          model_i[antenna] = int'(samples.i[antenna]);
          model_q[antenna] = int'(samples.q[antenna]);
        end
      end else if (model_proc_valid) begin
        if (model_proc_slot == 3) model_proc_valid = 0;
        model_proc_slot++;
      end

      // Apply the requests of this cycle
      if (model_arm_valid) begin
        m = model[model_arm.channel];
        now = samples.tick ? time_bus.sample_index : model_index;
        starts = model_arm.kind == ArmStart || model_arm.kind == ArmRetask;
        if (starts && !(m.start_sample(!m.generation[0]) > now)) begin
          expected_refuse.push_back(model_arm.channel);
        end else if (starts && !m.running) begin
          m.start_pending = 1;
          m.start_increments = 1;
          m.armed = 0;
        end else begin
          m.armed = 1;
          m.arm_retask = starts;
          m.arm_nh20 = model_arm.nh20_hold && !starts;
        end
      end
      if (cfg.valid && cfg.ready) begin
        channel = cfg.access.channel;
        if (cfg.access.op == CfgCopy) begin
          model[channel].page[cfg.access.slot] = model[channel].page[!cfg.access.slot];
        end else begin
          model[channel].page[cfg.access.slot][cfg.access.word] = cfg.access.data;
        end
      end
      if (model_abort_valid) model[model_abort_channel].abort_pending = 1;
      model_arm_valid = commit.arm_valid;
      model_arm = commit.arm;
      model_abort_valid = commit.abort_valid;
      model_abort_channel = commit.abort_channel;
      if (rates.valid) begin
        m = model[rates.write.channel];
        if (!(rates.write.task_num != m.task_num || !m.running || is_slave(rates.write.channel))) begin
          if (rates.write.epoch + 32'd1 != m.epoch) m.missed_count++;
          m.next_freq = rates.write.carrier_freq;
          m.next_rate = rates.write.code_rate;
        end else begin
          m.stale_count++;
        end
      end

      // Check the outputs of this cycle
      if (dumps.valid && dumps.ready) check_dump(dumps.payload);
      if (commit.switch_valid) check_event(0, commit.switch_event);
      if (commit.abort_done_valid) check_event(1, commit.abort_done);
      if (commit.refuse_valid) begin
        if (expected_refuse.size() == 0) fail($sformatf("unexpected refusal of channel %0d",
                                                        commit.refuse_channel));
        else if (expected_refuse.pop_front() != commit.refuse_channel) fail("refusal of the wrong channel");
      end
      if (latches.valid && latches.ready) check_latch(latches.payload);
    end
  end

  function automatic bit is_slave(int channel);
    channel_model master;
    if (NumAntennas < 2 || channel % 2 == 0) return 0;
    master = model[channel-1];
    return master.running && master.page[master.generation[0]][PageCorrCtrl][PairBit];
  endfunction

  int slave_dumps_checked = 0;

  function automatic void check_dump(dump_t seen);
    int channel = seen.channel;
    if (seen.slave) slave_dumps_checked++;
    if (optional_dumps[channel].size() > 0 && optional_dumps[channel][0] == seen) begin
      void'(optional_dumps[channel].pop_front());
      dumps_checked++;
      return;
    end
    optional_dumps[channel].delete();
    // Where overruns are allowed, the dumps the model has ahead of the one seen were dropped
    if (overruns_allowed) begin
      while (expected[channel].size() > 1 && expected[channel][0].value.epoch != seen.epoch) begin
        void'(expected[channel].pop_front());
        model_drops[channel]++;
      end
    end
    if (expected[channel].size() == 0) begin
      fail($sformatf("unexpected dump of channel %0d epoch %0d", channel, seen.epoch));
      return;
    end
    if (expected[channel][0].value != seen) begin
      dump_t want = expected[channel][0].value;
      fail($sformatf("dump of channel %0d differs: gen %0d/%0d task %0d/%0d epoch %0d/%0d time %0d/%0d last %0d/%0d prompt %0d,%0d / %0d,%0d",
                     channel, seen.generation, want.generation, seen.task_num, want.task_num,
                     seen.epoch, want.epoch, seen.sample_time, want.sample_time, seen.last, want.last,
                     $signed(seen.sums.data_prompt.re), $signed(seen.sums.data_prompt.im),
                     $signed(want.sums.data_prompt.re), $signed(want.sums.data_prompt.im)));
    end
    void'(expected[channel].pop_front());
    dumps_checked++;
  endfunction

  function automatic void check_event(bit abort_kind, switch_t seen);
    string kind = abort_kind ? "abort done" : "switch";
    switch_t want;
    if (abort_kind ? expected_abort[seen.channel].size() == 0 : expected_switch[seen.channel].size() == 0) begin
      fail($sformatf("unexpected %s event of channel %0d", kind, seen.channel));
      return;
    end
    want = abort_kind ? expected_abort[seen.channel].pop_front() : expected_switch[seen.channel].pop_front();
    if (want != seen) begin
      fail($sformatf("%s of channel %0d: seen gen %0d task %0d started %0d, expected gen %0d task %0d started %0d",
                     kind, seen.channel, seen.generation, seen.task_num, seen.started,
                     want.generation, want.task_num, want.started));
    end
    events_checked++;
  endfunction

  function automatic void check_latch(latch_t seen);
    int channel = seen.channel;
    if (channel != latch_next_channel) fail($sformatf("latch of channel %0d out of order", channel));
    latch_next_channel = (latch_next_channel + 1) % NumChannels;
    if (seen != latched[channel]) begin
      fail($sformatf("latch of channel %0d differs: chip %0d/%0d fraction %h/%h cycles %0d/%0d",
                     channel, seen.chip_index, latched[channel].chip_index, seen.code_fraction,
                     latched[channel].code_fraction, seen.carrier_cycles,
                     latched[channel].carrier_cycles));
    end
    latches_checked++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenarios

  bit [12:0] prn_init_i[$];
  bit [12:0] prn_init_q[$];

  task automatic read_cases();
    int file = $fopen(CaseFile, "r");
    string line;
    int prn, advance_i, advance_q;
    string text_i, text_q;
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", CaseFile);
      $fatal(1);
    end
    while (!$feof(file)) begin
      void'($fgets(line, file));
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d %s %s", prn, advance_i, advance_q, text_i, text_q) != 5) begin
        $display("TEST FAILED: unparsed line: %s", line);
        $fatal(1);
      end
      begin
        bit [12:0] state_i, state_q;
        for (int stage = 1; stage <= 13; stage++) begin
          state_i[stage-1] = text_i[stage-1] == "1";
          state_q[stage-1] = text_q[stage-1] == "1";
        end
        prn_init_i.push_back(state_i);
        prn_init_q.push_back(state_q);
      end
    end
    $fclose(file);
  endtask

  // Start a channel at a sample with a page built from the arguments
  task automatic start_channel(int channel, int prn, bit [63:0] start, bit [31:0] fraction, bit [31:0] code_rate,
                               bit [31:0] freq, bit [31:0] phase, int spacing, int noise_delay, int length,
                               bit [31:0] epoch_init);
    bit [31:0] words[PageWords];
    default_page(words);
    words[PageXbiInit] = 32'(prn_init_i[prn % prn_init_i.size()]);
    words[PageXbqInit] = 32'(prn_init_q[prn % prn_init_q.size()]);
    words[PageCodeLengths] = (32'(XaShortCycle) << XaShortLsb) | 32'(length);
    words[PageCorrCtrl] = (32'(noise_delay) << NoiseDelayLsb) | 32'(spacing);
    words[PageStartLo] = start[31:0];
    words[PageStartHi] = start[63:32];
    words[PageCarrierPhase] = phase;
    words[PageCarrierFreq] = freq;
    words[PageCodeFraction] = fraction;
    words[PageCodeRate] = code_rate;
    words[PageEpochInit] = epoch_init;
    program_page(channel, words);
    arm_channel(channel, ArmStart, 1'b1);
  endtask

  task automatic wait_samples(longint count);
    longint target = sample_counter + count;
    while (sample_counter < target) @(negedge clk);
  endtask

  task automatic drain();
    int quiet = 0;
    int waited = 0;
    wait_cycles(200);
    while (quiet < 4000 && waited < 200_000) begin
      bit busy = 0;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (expected[channel].size() > 0 || expected_switch[channel].size() > 0
            || expected_abort[channel].size() > 0) busy = 1;
      end
      quiet = busy ? 0 : quiet + 1;
      waited++;
      @(negedge clk);
    end
  endtask

  task automatic check_counters();
    bit [31:0] value;
    bit error;
    for (int channel = 0; channel < NumChannels; channel++) begin
      csr_access(0, CorrChannelCountersBase + 4 * channel, 0, value, error);
      if (error) fail("counter read answered an error");
      overrun_seen += value[CorrCountOverrunLsb+:8];
      if (value[CorrCountOverrunLsb+:8] != 8'(model_drops[channel] > 255 ? 255 : model_drops[channel]))
        fail($sformatf("channel %0d overrun count %0d, expected %0d", channel,
                       value[CorrCountOverrunLsb+:8], model_drops[channel]));
      if (value[CorrCountMissedLsb+:8] != 8'(model[channel].missed_count))
        fail($sformatf("channel %0d missed count %0d, expected %0d", channel,
                       value[CorrCountMissedLsb+:8], model[channel].missed_count));
      if (value[CorrCountStaleLsb+:8] != 8'(model[channel].stale_count))
        fail($sformatf("channel %0d stale count %0d, expected %0d", channel,
                       value[CorrCountStaleLsb+:8], model[channel].stale_count));
      csr_access(0, CorrChannelStateBase + 4 * channel, 0, value, error);
      if (value[CorrStateRunningBit] != model[channel].running
          || value[CorrStateGenerationLsb+:8] != model[channel].generation
          || value[CorrStateTaskLsb+:8] != model[channel].task_num)
        fail($sformatf("channel %0d state word %h disagrees with the model", channel, value));
    end
  endtask

  // Forty-eight channels on random noise with random settings, rate writes and commits
  task automatic scenario_random();
    bit [63:0] start = 64;
    $display("random: starting %0d channels with random settings", NumChannels);
    dump_ready_percent = 60;
    latch_ready_percent = 70;
    tick_gap_extra = 30;
    epoch_every = 997;
    for (int channel = 0; channel < NumChannels; channel++) begin
      start_channel(channel, $urandom_range(9, 0), start + $urandom_range(40, 0), $urandom(),
                    32'h8000_0000 + $urandom_range(4000, 0) - 2000, $urandom(), $urandom(),
                    $urandom_range(18, 0), $urandom_range(15, 0), 200 + $urandom_range(300, 0),
                    $urandom());
    end
    wait_samples(3000);
    $display("random: rate writes, commits and aborts in mid traffic");
    for (int round = 0; round < 60; round++) begin
      int channel = $urandom_range(NumChannels - 1, 0);
      case ($urandom_range(5, 0))
        0, 1: rate_write(channel, $urandom(), 32'h8000_0000 + $urandom_range(4000, 0) - 2000,
                         model[channel].task_num - ($urandom_range(3, 0) == 0),
                         model[channel].epoch - 1 - ($urandom_range(3, 0) == 0));
        2: begin
          bit [31:0] words[PageWords];
          int pending = !model[channel].generation[0];
          if (model[channel].running && !model[channel].armed) begin
            cfg_copy(channel, pending);
            cfg_write(channel, pending, PageCorrCtrl, $urandom_range(20, 0) | ($urandom_range(15, 0) << 12));
            arm_channel(channel, ArmCommit, $urandom_range(1, 0));
          end
        end
        3: if (!model[channel].armed && !model[channel].start_pending) abort_channel(channel);
        4: if (!model[channel].running && !model[channel].start_pending && !model[channel].abort_pending)
          start_channel(channel, $urandom_range(9, 0), sample_counter + $urandom_range(200, 0), $urandom(),
                        32'h8000_0000, $urandom(), $urandom(), 8, 2, 300, 0);
        default: wait_samples($urandom_range(300, 0));
      endcase
      wait_cycles($urandom_range(30, 1));
    end
    wait_samples(2000);
  endtask

  longint last_early[NumChannels][2];
  longint last_late[NumChannels][2];

  // Zero Doppler with the fraction alternating by half a chip: early and late must differ
  task automatic scenario_dll();
    int delays = 9;
    real previous = 1.0e30;
    $display("dll: zero Doppler, spacing 1/4 chip, code delay swept over 0.125 to 0.375 chip");
    synthetic_signal = 1;
    signal_phase_offset = 0.25 - 0.5 * 64.0;
    signal_init_i = prn_init_i[0];
    signal_init_q = prn_init_q[0];
    build_code(signal_init_i, signal_code_i);
    build_code(signal_init_q, signal_code_q);
    for (int step = 0; step < delays; step++) begin
      bit [31:0] fraction = 32'(longint'((0.125 + 0.25 * real'(step) / real'(delays - 1)) * 4294967296.0));
      start_channel(step, 0, 64, fraction, 32'h8000_0000, 0, 0, 4, 2, CodeLength, 0);
    end
    wait_samples(64 + SamplesPerMs + 100);
    drain();
    for (int step = 0; step < delays; step++) begin
      real fraction = 0.125 + 0.25 * real'(step) / real'(delays - 1);
      real early = $sqrt(real'(last_early[step][0]) ** 2 + real'(last_early[step][1]) ** 2);
      real late = $sqrt(real'(last_late[step][0]) ** 2 + real'(last_late[step][1]) ** 2);
      real discriminator = (early - late) / (early + late);
      $display("dll: replica fraction %.4f chip (replica %.4f chip from the signal): early %0.0f late %0.0f, (E-L)/(E+L) %.4f",
               fraction, fraction - 0.25, early, late, discriminator);
      if (early == late) fail($sformatf("early equals late at fraction %.4f", fraction));
      if (!(discriminator < previous)) fail("discriminator does not fall monotonically with the delay");
      previous = discriminator;
    end
  endtask

  always @(negedge clk) begin
    if (!rst && dumps.valid && dumps.ready) begin
      last_early[dumps.payload.channel][0] = longint'($signed(dumps.payload.sums.data_early.re));
      last_early[dumps.payload.channel][1] = longint'($signed(dumps.payload.sums.data_early.im));
      last_late[dumps.payload.channel][0] = longint'($signed(dumps.payload.sums.data_late.re));
      last_late[dumps.payload.channel][1] = longint'($signed(dumps.payload.sums.data_late.im));
    end
  end

  // Every channel dumps on the same sample, and the sink takes one dump every 32 cycles
  task automatic scenario_bunched();
    $display("bunched: %0d channels with equal code periods, sink ready once every 32 cycles", NumChannels);
    dump_ready_period = 32;
    for (int channel = 0; channel < NumChannels; channel++) begin
      start_channel(channel, channel, 2000, 0, 32'h8000_0000, $urandom(), 0, 8, 2, CodeLength, 0);
    end
    wait_samples(2000 + 2 * SamplesPerMs + 50);
  endtask

  // Start every channel on one sample with a code of the given length
  task automatic start_all(int length);
    bit [63:0] start = sample_counter + 1000;
    for (int channel = 0; channel < NumChannels; channel++) begin
      start_channel(channel, channel, start, 0, 32'h8000_0000, $urandom(), 0, 8, 2, length, 0);
    end
  endtask

  // Abort every channel, one at a time
  task automatic abort_all();
    for (int channel = 0; channel < NumChannels; channel++) begin
      abort_channel(channel);
      while (model[channel].abort_pending) @(negedge clk);
    end
  endtask

  function automatic int total_drops();
    int total = 0;
    for (int channel = 0; channel < NumChannels; channel++) total += model_drops[channel];
    return total;
  endfunction

  // Forty-eight channels on a 64-chip code, a dump every 128 samples, which a sink taking one dump
  // every 32 cycles cannot drain. Every dump that arrives must equal the model's, and every one the
  // model has that does not arrive must be counted.
  task automatic scenario_overrun();
    bit [31:0] value;
    bit error;
    $display("overrun: %0d channels on a 64-chip code, sink taking a dump at most every 32 cycles",
             NumChannels);
    overruns_allowed = 1;
    dump_ready_gap = 32;
    start_all(64);
    wait_samples(7000);
    $display("overrun: sink at full rate, so that the last drops are followed by a dump");
    dump_ready_gap = 0;
    dump_ready_percent = 100;
    wait_samples(1000);
    $display("overrun: %0d dumps dropped in the model's count", total_drops());
    if (total_drops() == 0) fail("no dump was dropped");
    csr_access(0, CorrStatus, 0, value, error);
    if (error || !value[CorrStatusDumpOverrun]) fail($sformatf("status %h shows no dump overrun", value));
    abort_all();
  endtask

  // At the shortest code period of the correlator document no dump is dropped, and one chip less
  // drops dumps
  task automatic scenario_bound();
    int periods = 40;
    $display("bound: %0d channels on a 192-chip code on one sample, sink taking a dump at most every 32 cycles",
             NumChannels);
    dump_ready_gap = 32;
    start_all(192);
    wait_samples(1000 + 384 * periods);
    abort_all();
    drain();
    if (total_drops() != 0) fail($sformatf("%0d dumps dropped at 192 chips", total_drops()));
    $display("bound: the same on a 191-chip code");
    overruns_allowed = 1;
    start_all(191);
    wait_samples(1000 + 382 * periods);
    dump_ready_gap = 0;
    dump_ready_percent = 100;
    wait_samples(1000);
    $display("bound: %0d dumps dropped at 191 chips", total_drops());
    if (total_drops() == 0) fail("no dump was dropped at 191 chips");
    abort_all();
  endtask

  // A channel whose task number comes back after 256 aborts dumps as a new task
  task automatic scenario_task_wrap();
    $display("task_wrap: channel 0 runs task 0, then 256 aborts and a restart under task 0");
    start_channel(0, 0, sample_counter + 100, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    wait_samples(1000);
    for (int count = 0; count < 256; count++) begin
      abort_channel(0);
      while (model[0].abort_pending) @(negedge clk);
    end
    wait_samples(10);
    if (model[0].task_num != 0) fail($sformatf("task number %0d after 256 aborts", model[0].task_num));
    start_channel(0, 0, sample_counter + 100, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    wait_samples(1000);
    abort_channel(0);
  endtask

  // Retask, refused start, abort with a queued dump, commits held for an NH20 boundary
  task automatic scenario_control();
    bit [31:0] words[PageWords];
    $display("control: starting 8 channels with 100-chip codes");
    dump_ready_percent = 50;
    for (int channel = 0; channel < 8; channel++) begin
      start_channel(channel, channel, 100, $urandom(), 32'h8000_0000, $urandom(), 0, 8, 2, 100, 1000 * channel);
    end
    wait_samples(1000);

    $display("control: start in the past is refused");
    start_channel(9, 0, sample_counter - 1, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    wait_samples(50);

    $display("control: retask of channel 1, and a retask whose start falls before the stop");
    start_channel(1, 5, sample_counter + 600, 0, 32'h8000_0000, 0, 0, 4, 3, 120, 0);
    start_channel(2, 6, sample_counter + 2, 0, 32'h8000_0000, 0, 0, 4, 3, 120, 0);
    wait_samples(1000);

    $display("control: retask of channel 6 that writes only the start sample over a copied slot");
    begin
      int pending = !model[6].generation[0];
      bit [63:0] start = sample_counter + 600;
      cfg_copy(6, pending);
      cfg_write(6, pending, PageStartLo, start[31:0]);
      cfg_write(6, pending, PageStartHi, start[63:32]);
      arm_channel(6, ArmStart, 1'b0);
    end
    wait_samples(1000);

    $display("control: commits with and without the NH20 hold");
    for (int channel = 3; channel < 5; channel++) begin
      int pending = !model[channel].generation[0];
      cfg_copy(channel, pending);
      cfg_write(channel, pending, PageCorrCtrl, 32'h0000_3004);
      arm_channel(channel, ArmCommit, channel == 4);
    end
    wait_samples(5000);

    $display("control: abort of channel 5 right after its dump, with the sink stalled");
    dump_ready_percent = 0;
    while (expected[5].size() == 0) @(negedge clk);
    abort_channel(5);
    wait_samples(20);
    dump_ready_percent = 50;
    $display("control: abort of an idle channel and of one waiting for its start");
    abort_channel(20);
    start_channel(21, 0, sample_counter + 5000, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    wait_samples(10);
    abort_channel(21);
    wait_samples(500);

    $display("control: start of channel 22 whose start words are rewritten after its arm");
    start_channel(22, 3, sample_counter + 400, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    begin
      int pending = !model[22].generation[0];
      bit [63:0] start = sample_counter + 200;
      cfg_write(22, pending, PageStartLo, start[31:0]);
      cfg_write(22, pending, PageStartHi, start[63:32]);
      cfg_write(22, pending, PageCarrierPhase, 32'h4000_0000);
      cfg_write(22, pending, PageCodeFraction, 32'h6000_0000);
    end
    wait_samples(500);

    $display("control: start of channel 23 armed right after a write to the slot of channel 24");
    begin
      bit [63:0] start = sample_counter + 300;
      default_page(words);
      words[PageXbiInit] = 32'(prn_init_i[4 % prn_init_i.size()]);
      words[PageXbqInit] = 32'(prn_init_q[4 % prn_init_q.size()]);
      words[PageCodeLengths] = (32'(XaShortCycle) << XaShortLsb) | 32'd100;
      words[PageCorrCtrl] = (32'd2 << NoiseDelayLsb) | 32'd8;
      words[PageStartLo] = start[31:0];
      words[PageStartHi] = start[63:32];
      words[PageCodeRate] = 32'h8000_0000;
      program_page(23, words);
      cfg_write(24, !model[24].generation[0], PageCorrCtrl, 32'h0000_2004);
      arm_channel(23, ArmStart, 1'b0);
    end
    wait_samples(400);

    $display("control: rate writes, stale and missed");
    rate_write(3, 32'h0010_0000, 32'h8000_1000, model[3].task_num, model[3].epoch - 1);
    rate_write(3, 32'h0010_0000, 32'h8000_1000, model[3].task_num, model[3].epoch - 3);
    rate_write(3, 32'h0010_0000, 32'h8000_1000, model[3].task_num + 1, model[3].epoch - 1);
    rate_write(20, 32'h0010_0000, 32'h8000_1000, model[20].task_num, 0);
    wait_samples(1500);
    check_registers();
  endtask

  // Measurement epochs on a chip rollover and on a code epoch
  task automatic scenario_latch();
    bit [63:0] start = 400;
    int length = 60;
    $display("latch: epochs on a chip rollover, on a code epoch and on a start sample");
    latch_ready_percent = 40;
    // Channel 0 advances a chip on even samples from its start, channel 1 on odd ones, and
    // channel 6 on nearly every sample after its start, with the carrier wrapping on the epochs
    start_channel(0, 0, start, 32'h8000_0000, 32'h8000_0000, 32'h7000_0000, 32'hF800_0000, 8, 2, length, 5);
    start_channel(1, 1, start + 1, 32'h0000_0000, 32'h8000_0000, 32'h9000_0000, 32'h0000_0000, 8, 2, length, 0);
    start_channel(6, 2, start + 2 * length - 2, 32'hFFFF_FFFF, 32'h8000_0001, 32'h8000_0000, 32'h0, 8, 2,
                  length, 0);
    // Keep epochs far enough apart for the 48 records of one epoch to leave first
    epoch_samples.push_back(start);
    epoch_samples.push_back(start + 2 * 40);
    epoch_samples.push_back(start + 2 * length - 2);
    epoch_samples.push_back(start + 4 * length - 2 + 1);
    epoch_samples.push_back(start + 6 * length + 2);
    epoch_samples.push_back(start + 8 * length + 3);
    while (sample_counter < start + 8 * length + 200) @(negedge clk);
    if (latches_checked < 6 * NumChannels) fail($sformatf("only %0d latch records", latches_checked));
  endtask

  // Register window: identification, sticky status, interrupt, counters and unmapped words
  task automatic check_registers();
    bit [31:0] value;
    bit error;
    bit irq_seen = 0;
    $display("registers: info, sticky status, interrupt enable, clear on write, unmapped offsets");
    csr_access(0, CorrInfo, 0, value, error);
    if (error || value[CorrInfoChannelsLsb+:8] != NumChannels || value[CorrInfoAntennasLsb+:4] != NumAntennas)
      fail($sformatf("info word %h", value));
    csr_access(0, CorrStatus, 0, value, error);
    if (!value[CorrStatusStaleWrite] || !value[CorrStatusMissedUpdate])
      fail($sformatf("status %h should show stale and missed writes", value));
    csr_access(1, CorrStatus, 32'(1 << CorrStatusStaleWrite), value, error);
    csr_access(0, CorrStatus, 0, value, error);
    if (value[CorrStatusStaleWrite] || !value[CorrStatusMissedUpdate])
      fail($sformatf("status %h after clearing the stale bit", value));
    csr_access(1, CorrIrqEnable, 32'(1 << CorrStatusStaleWrite), value, error);
    fork
      begin
        rate_write(20, 32'h0, 32'h8000_0000, model[20].task_num + 1, 0);
        wait_cycles(4);
      end
      begin
        repeat (6) begin
          @(negedge clk);
          if (csr.interrupt) irq_seen = 1;
        end
      end
    join
    if (!irq_seen) fail("no interrupt for an enabled stale write");
    csr_access(1, CorrChannelCountersBase + 4 * 20, 0, value, error);
    model[20].stale_count = 0;
    model[20].missed_count = 0;
    csr_access(0, CorrChannelCountersBase + 4 * 20, 0, value, error);
    if (value != 0) fail($sformatf("counters of channel 20 not cleared: %h", value));
    csr_access(0, CorrChannelStateBase + 4 * NumChannels, 0, value, error);
    if (!error) fail("channel state beyond the build answered without error");
    csr_access(1, 10'h00C, 32'hFFFF_FFFF, value, error);
    if (!error) fail("unmapped offset answered without error");
    csr_access(1, CorrIrqEnable, 0, value, error);
  endtask

  // Write one correlator control word to a master and its slave, in the master's pending slot
  task automatic commit_pair(int master, bit [31:0] control);
    int pending = !model[master].generation[0];
    cfg_copy(master, pending);
    cfg_write(master, pending, PageCorrCtrl, control);
    cfg_copy(master + 1, pending);
    cfg_write(master + 1, pending, PageCorrCtrl, control);
    arm_channel(master, ArmCommit, 1'b0);
  endtask

  // Pairs in the dual build, with the slave's generation parity unlike the master's
  task automatic scenario_dual();
    bit [31:0] pair_control = (32'd2 << NoiseDelayLsb) | (32'd1 << PairBit) | 32'd8;
    bit [31:0] words[PageWords];
    $display("dual: master 0 and channel 1 start as independent channels");
    dump_ready_percent = 70;
    epoch_every = 1499;
    start_channel(0, 0, 200, $urandom(), 32'h8000_0000 + 32'd700, $urandom(), $urandom(), 6, 2, 150, 100);
    start_channel(1, 1, 210, $urandom(), 32'h8000_0000, $urandom(), $urandom(), 8, 3, 130, 0);
    wait_samples(600);
    $display("dual: one commit on each channel, so the slave's abort leaves the parities unlike");
    for (int channel = 0; channel < 2; channel++) begin
      int pending = !model[channel].generation[0];
      cfg_copy(channel, pending);
      cfg_write(channel, pending, PageCorrCtrl, 32'h0000_2004 | (32'(channel) << AntennaBit));
      arm_channel(channel, ArmCommit, 1'b0);
    end
    wait_samples(600);

    $display("dual: pairing aborts the slave, then commits the master with PAIR set");
    abort_channel(1);
    while (model[1].abort_pending || expected_abort[1].size() > 0) @(negedge clk);
    if (model[0].generation[0] == model[1].generation[0]) fail("test setup: parities should differ");
    $display("dual: master generation %0d, slave generation %0d", model[0].generation, model[1].generation);
    commit_pair(0, pair_control);
    wait_samples(1500);
    $display("dual: a stale rate write to the slave, and an antenna swap of the pair");
    rate_write(1, 32'h1234, 32'h8000_0000, model[1].task_num, model[1].epoch - 1);
    commit_pair(0, pair_control | (32'd1 << AntennaBit));
    wait_samples(1500);

    // Send the abort in the tick cycle of the latched sample, which the slave processes two cycles later
    $display("dual: the slave aborted alone while its master runs, with a latch on the sample of its abort");
    begin
      bit [63:0] target = sample_counter + 50;
      epoch_samples.push_back(target);
      while (!(samples.tick && time_bus.sample_index == target)) @(negedge clk);
      abort_channel(1);
    end
    while (model[1].abort_pending || expected_abort[1].size() > 0) @(negedge clk);
    if (!model[0].running || !model[0].last_pair) fail("master 0 stopped with its slave's abort");
    wait_samples(1500);

    $display("dual: pair 2/3 paired from its start on antenna 1");
    default_page(words);
    start_channel(2, 3, sample_counter + 300, $urandom(), 32'h8000_0000 - 32'd300, $urandom(), $urandom(), 16,
                  15, 90, 7);
    begin
      int pending = !model[2].generation[0];
      cfg_write(2, pending, PageCorrCtrl, pair_control | (32'd1 << AntennaBit));
    end
    wait_samples(2000);

    $display("dual: unpairing pair 0/1 and aborting master 2");
    commit_pair(0, 32'h0000_2008);
    abort_channel(2);
    wait_samples(1500);
  endtask

  // Reset in mid traffic, then requests in the first cycle after reset
  task automatic scenario_reset();
    bit [31:0] value;
    bit error;
    scenario_control();
    $display("reset: reset in mid traffic");
    @(negedge clk);
    rst = 1'b1;
    wait_cycles(5);
    rst = 1'b0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      model[channel] = new(channel);
      expected[channel].delete();
      optional_dumps[channel].delete();
      expected_switch[channel].delete();
      expected_abort[channel].delete();
    end
    expected_refuse.delete();
    latch_next_channel = 0;
    @(negedge clk);
    if (!cfg.ready) fail("configuration bus not ready in the first cycle after reset");
    csr_access(0, CorrChannelStateBase, 0, value, error);
    if (error || value != 0) fail($sformatf("channel state after reset is %h", value));
    $display("reset: restart after reset");
    for (int channel = 0; channel < 4; channel++) begin
      start_channel(channel, channel, sample_counter + 100, 0, 32'h8000_0000, 0, 0, 8, 2, 100, 0);
    end

    // Slots not written since reset read as zero, so taps and initial states left out stay zero
    $display("reset: start of channel 5 from a copied unwritten slot, without taps or initial states");
    begin
      int pending = !model[5].generation[0];
      bit [63:0] start = sample_counter + 150;
      cfg_copy(5, pending);
      cfg_write(5, pending, PageCodeLengths, (32'(XaShortCycle) << XaShortLsb) | 32'd120);
      cfg_write(5, pending, PageCorrCtrl, (32'd3 << NoiseDelayLsb) | 32'd4);
      cfg_write(5, pending, PageStartLo, start[31:0]);
      cfg_write(5, pending, PageStartHi, start[63:32]);
      cfg_write(5, pending, PageCodeRate, 32'h8000_0000);
      arm_channel(5, ArmStart, 1'b0);
    end
    wait_samples(1500);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    for (int j = 0; j < 16; j++) begin
      cos_table[j] = int'($floor(15.0 * $cos(2.0 * 3.14159265358979 * (real'(j) + 0.5) / 16.0) + 0.5));
      sin_table[j] = int'($floor(15.0 * $sin(2.0 * 3.14159265358979 * (real'(j) + 0.5) / 16.0) + 0.5));
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      model[channel] = new(channel);
      model_drops[channel] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    read_cases();

    samples.tick = 1'b0;
    samples.decimated_valid = 1'b0;
    samples.decimated_i = '0;
    samples.decimated_q = '0;
    time_bus.epoch = 1'b0;
    time_bus.ms_tick = 1'b0;
    time_bus.sample_index = '0;
    cfg.valid = 1'b0;
    commit.arm_valid = 1'b0;
    commit.abort_valid = 1'b0;
    rates.valid = 1'b0;
    csr.request = 1'b0;
    csr.soft_reset = 1'b0;
    dumps.ready = 1'b1;
    latches.ready = 1'b1;

    $display("tb_corr_array: test %s, %0d antennas", test_name, NumAntennas);
    wait_cycles(4);
    rst = 1'b0;
    wait_cycles(8);

    case (test_name)
      "random": scenario_random();
      "dll": scenario_dll();
      "bunched": scenario_bunched();
      "control": scenario_control();
      "reset": scenario_reset();
      "dual": scenario_dual();
      "latch": scenario_latch();
      "overrun": scenario_overrun();
      "bound": scenario_bound();
      "task_wrap": scenario_task_wrap();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    $display("draining");
    drain();
    check_counters();
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (expected[channel].size() != 0 && cycle - expected[channel][0].cycle > 4000) begin
        fail($sformatf("channel %0d: %0d dumps never arrived", channel, expected[channel].size()));
      end
      if (expected_switch[channel].size() != 0) fail($sformatf("channel %0d: switch events missing", channel));
      if (expected_abort[channel].size() != 0) fail($sformatf("channel %0d: abort done missing", channel));
    end
    if (expected_refuse.size() != 0) fail("refusals missing");
    $display("checked %0d dumps (%0d of slaves), %0d events, %0d latch records in %0d cycles", dumps_checked,
             slave_dumps_checked, events_checked, latches_checked, cycle);
    if (test_name == "dual" && slave_dumps_checked == 0) fail("no slave dump was checked");
    if (dumps_checked == 0) fail("no dump was checked");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #2_000_000_000;
    $display("TEST FAILED: cycle watchdog");
    $fatal(1);
  end

endmodule
