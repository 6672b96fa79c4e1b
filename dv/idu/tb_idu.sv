// IDU unit test

module tb_idu #(
  parameter int NumAntennas = 2
);
  import chp_pkg::*;
  import idu_ref_pkg::*;

  localparam int NumChannels = 48;
  localparam int ChannelSpacing = 80;
  localparam real Pi = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst;
  logic [9:0] nh10;
  logic [19:0] nh20;

  always #5 clk = ~clk;

  chp_stream_if #(.payload_t(dump_t)) dumps ();
  chp_stream_if #(.payload_t(packet_t)) packets ();
  chp_stream_if #(.payload_t(event_t)) events ();
  chp_stream_if #(.payload_t(symbol_t)) symbols ();
  chp_cfg_if cfg ();
  chp_unit_ctrl_if ctrl ();
  chp_status_if status ();
  chp_record_if dump_records ();
  chp_csr_if csr ();

  chp_idu #(
    .NumChannels(NumChannels),
    .NumAntennas(NumAntennas)
  ) dut (
    .clk(clk),
    .rst(rst),
    .dumps(dumps),
    .packets(packets),
    .cfg(cfg),
    .ctrl(ctrl),
    .status(status),
    .dump_records(dump_records),
    .events(events),
    .symbols(symbols),
    .nh10(nh10),
    .nh20(nh20),
    .csr(csr)
  );

  // Emulated correlator channel
  typedef struct {
    bit active;
    int generation;
    int task_num;
    longint epoch;
    bit slave;
    real amplitude;
    real phase;
    real frequency;
    real delay;
    int data_bit;
    int nh_phase;
    bit switch_pending;
    bit switch_nh20;
    bit switch_started;
    bit commit_open;
    longint last_cycle;
  } emulated_channel_t;

  idu_model model;
  emulated_channel_t channels[NumChannels];
  longint cycle;
  int errors;
  int dumps_sent;
  int packets_checked;
  int records_checked;
  int events_checked;
  int dones_seen;
  int aborts_acked;
  int record_drops;
  int pair_records;
  int interrupts;
  int stall;
  int longest_stall;
  bit done_expected[NumChannels];
  bit abort_expected[NumChannels];
  int aborted_task[NumChannels];
  bit aborted_valid[NumChannels];
  int packet_ready_percent;
  int symbol_ready_percent;
  int symbols_checked;
  int erasures_checked;
  int symbols_skipped;
  int nh20_events;
  bit [31:0] nh20_last[NumChannels];
  int nh20_seen[NumChannels];
  packet_t last_packet[NumChannels];
  int erasures_of[NumChannels];
  real noise_sigma;

  // Stages of the lock statistics, with the sequencer's reset stage words and dwells
  localparam int RunStages = 4;
  localparam int RunPullIn = 0;
  localparam int RunNh20 = 1;
  localparam int RunTrack0 = 2;
  localparam int RunTrack1 = 3;
  localparam string RunNames[RunStages] = '{"pull-in", "NH20 search", "tracking step 0",
                                            "tracking step 1"};
  localparam bit [31:0] RunWords[RunStages] = '{32'h8301_0102, 32'h8101_0103, 32'h9101_0124,
                                                32'h9114_1424};
  localparam int ResetDwells[RunStages] = '{1000, 200, 200, 200};
  localparam int WeakDwells[RunStages] = '{3000, 200, 600, 600};
  localparam int RunDumps = 100_000;
  localparam real PromptNoise = 250_000.0;

  // Lock settings of the statistics runs, the reset values or the weak-signal setting
  bit weak_signal;
  string setting_name;
  int run_dwells[RunStages];
  bit [31:0] lock_words[3];

  int run_stage[NumChannels];
  bit run_met[NumChannels];
  lock_flags_t run_locks[NumChannels];
  bit [31:0] run_search[NumChannels];
  bit run_searched[NumChannels];
  longint run_decisions[RunStages];
  longint run_code[RunStages];
  longint run_frequency[RunStages];
  longint run_phase[RunStages];
  longint run_all[RunStages];
  longint run_decided[RunStages];
  longint run_searches[RunStages];
  longint run_dumps[RunStages];
  longint run_size_sum[RunStages];
  longint run_size_count[RunStages];
  int run_count[RunStages];
  int run_false[RunStages];

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Gaussian noise
  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1_000_000, 1)) / 1_000_001.0);
    u2 = (real'($urandom_range(1_000_000, 0)) / 1_000_001.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic acc_t level(real value);
    real limited;
    limited = value;
    if (limited > 134_000_000.0) limited = 134_000_000.0;
    if (limited < -134_000_000.0) limited = -134_000_000.0;
    return acc_t'($rtoi(limited));
  endfunction

  function automatic cacc_t sample(real amplitude, real phase);
    cacc_t value;
    value.re = level(amplitude * $cos(phase) + noise_sigma * gaussian());
    value.im = level(amplitude * $sin(phase) + noise_sigma * gaussian());
    return value;
  endfunction

  // Build the next dump of a channel from its signal
  function automatic dump_t make_dump(int c);
    dump_t d;
    int k;
    int j;
    real data_sign;
    real pilot_sign;
    real early_gain;
    real late_gain;
    k = int'((channels[c].epoch + longint'(channels[c].nh_phase)) % 20);
    j = k % 10;
    if (j == 0 && $urandom_range(1, 0) == 1) channels[c].data_bit = -channels[c].data_bit;
    data_sign = real'(channels[c].data_bit) * (nh10[9-j] ? -1.0 : 1.0);
    pilot_sign = nh20[19-k] ? -1.0 : 1.0;
    early_gain = 1.0 - 0.5 + channels[c].delay;
    late_gain = 1.0 - 0.5 - channels[c].delay;
    d = '0;
    d.channel = 6'(c);
    d.generation = 8'(channels[c].generation);
    d.task_num = 8'(channels[c].task_num);
    d.epoch = 32'(channels[c].epoch);
    d.sample_time = 64'(channels[c].epoch * 20460 + longint'(c));
    d.slave = channels[c].slave;
    d.sums.data_prompt = sample(data_sign * channels[c].amplitude, channels[c].phase);
    d.sums.data_early = sample(data_sign * channels[c].amplitude * early_gain, channels[c].phase);
    d.sums.data_late = sample(data_sign * channels[c].amplitude * late_gain, channels[c].phase);
    d.sums.pilot_prompt = sample(pilot_sign * channels[c].amplitude, channels[c].phase);
    d.sums.pilot_early = sample(pilot_sign * channels[c].amplitude * early_gain, channels[c].phase);
    d.sums.pilot_late = sample(pilot_sign * channels[c].amplitude * late_gain, channels[c].phase);
    d.sums.noise.re = acc_t'($urandom);
    d.sums.noise.im = acc_t'($urandom);
    channels[c].phase = channels[c].phase + 2.0 * Pi * channels[c].frequency * 0.001;
    channels[c].epoch++;
    return d;
  endfunction

  // Configuration bus accesses, mirrored into the model
  task automatic cfg_copy(int c, bit slot);
    @(negedge clk);
    cfg.valid = 1'b1;
    cfg.access = '{op: CfgCopy, channel: 6'(c), slot: slot, word: '0, data: $urandom};
    model.copy(c, slot);
    do @(posedge clk); while (!cfg.ready);
    @(negedge clk);
    cfg.valid = 1'b0;
  endtask

  task automatic cfg_write(int c, bit slot, int word, bit [31:0] data);
    @(negedge clk);
    cfg.valid = 1'b1;
    cfg.access = '{op: CfgWrite, channel: 6'(c), slot: slot, word: 6'(word), data: data};
    model.write(c, slot, word, data);
    do @(posedge clk); while (!cfg.ready);
    @(negedge clk);
    cfg.valid = 1'b0;
  endtask

  function automatic bit [31:0] random_integ_word();
    int data_ms[5] = '{1, 2, 5, 10, 20};
    int pilot_ms[10] = '{1, 2, 4, 5, 10, 20, 40, 60, 80, 100};
    bit [31:0] word;
    word = '0;
    word[4:0] = ($urandom_range(7, 0) == 0) ? 5'($urandom) : 5'(data_ms[$urandom_range(4, 0)]);
    word[14:8] = ($urandom_range(7, 0) == 0) ? 7'($urandom) : 7'(pilot_ms[$urandom_range(9, 0)]);
    word[17:16] = 2'($urandom_range(3, 0));
    word[19:18] = 2'($urandom_range(2, 0));
    word[21:20] = 2'($urandom_range(1, 0));
    word[23:22] = 2'($urandom_range(1, 0));
    word[24] = $urandom_range(3, 0) == 0;
    word[29:25] = 5'($urandom_range(14, 5));
    return word;
  endfunction

  // Host commit of the integration group, or a start with every group
  task automatic commit(int c, int kind);
    bit pending;
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    case (kind)
      0: begin
        cfg_write(c, pending, 24, random_integ_word());
        cfg_write(c, pending, 25, {24'd0, 4'($urandom_range(5, 0)), 4'($urandom_range(5, 0))});
        cfg_write(c, pending, 26, {16'($urandom_range(8192, 0)), 16'(int'($urandom_range(40000, 0)) - 10000)});
        cfg_write(c, pending, 27, {16'($urandom_range(12000, 4000)), 16'($urandom_range(5, 0))});
        channels[c].switch_nh20 = 1'b1;
      end
      1: begin
        cfg_write(c, pending, 7, $urandom);
        channels[c].switch_nh20 = 1'b0;
      end
      2: begin
        cfg_write(c, pending, 40 + $urandom_range(15, 0), $urandom);
        channels[c].switch_nh20 = 1'b0;
      end
      default: begin
        channels[c].nh_phase = $urandom_range(19, 0);
        cfg_write(c, pending, 56, $urandom);
        cfg_write(c, pending, 57, 32'(channels[c].nh_phase));
        channels[c].switch_nh20 = 1'b0;
      end
    endcase
    channels[c].switch_pending = 1'b1;
    channels[c].switch_started = 1'b0;
    channels[c].commit_open = 1'b1;
  endtask

  task automatic start_channel(int c, bit full_scale = 1'b0, bit [31:0] integ_word = '0);
    bit pending;
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    cfg_write(c, pending, 7, $urandom);
    // A full-scale channel integrates the pilot for 100 ms, past the range of 32-bit sums
    if (integ_word != '0) cfg_write(c, pending, 24, integ_word);
    else cfg_write(c, pending, 24, full_scale ? 32'h0001_6400 : random_integ_word());
    cfg_write(c, pending, 25, 32'h0000_0033);
    cfg_write(c, pending, 26, 32'h1000_6666);
    cfg_write(c, pending, 27, 32'h1A00_0003);
    channels[c].nh_phase = $urandom_range(19, 0);
    cfg_write(c, pending, 56, 32'd4);
    cfg_write(c, pending, 57, 32'(channels[c].nh_phase));
    channels[c].active = 1'b1;
    channels[c].slave = (NumAntennas > 1) && c[0] && $urandom_range(1, 0) == 1;
    channels[c].generation = (channels[c].generation + 1) % 256;
    channels[c].task_num = (channels[c].task_num + 1) % 256;
    channels[c].epoch = $urandom_range(100000, 0);
    channels[c].amplitude = real'($urandom_range(20000, 500));
    // Drive some channels near full scale so that long sums grow past 32 bits
    if ($urandom_range(7, 0) == 0) channels[c].amplitude = real'($urandom_range(100_000_000, 10_000_000));
    channels[c].phase = 2.0 * Pi * real'($urandom_range(999, 0)) / 1000.0;
    channels[c].frequency = real'($urandom_range(30, 0)) - 15.0;
    channels[c].delay = real'($urandom_range(200, 0)) / 1000.0 - 0.1;
    channels[c].data_bit = 1;
    if (full_scale) begin
      channels[c].amplitude = 120_000_000.0;
      channels[c].frequency = 0.0;
      channels[c].phase = -Pi / 4.0;
    end
    channels[c].switch_pending = 1'b0;
    channels[c].commit_open = 1'b0;
    // A slave follows its master's epoch so that pair intervals line up
    if (channels[c].slave && channels[c-1].active && !channels[c-1].slave) begin
      channels[c].epoch = channels[c-1].epoch;
      channels[c].nh_phase = channels[c-1].nh_phase;
      cfg_write(c, pending, 57, 32'(channels[c].nh_phase));
    end
    send_switch(c, 1'b1);
  endtask

  task automatic send_switch(int c, bit started);
    @(negedge clk);
    ctrl.switch_valid = 1'b1;
    ctrl.switch_event = '{channel: 6'(c), generation: 8'(channels[c].generation),
                          task_num: 8'(channels[c].task_num), started: started};
    done_expected[c] = 1'b1;
    @(negedge clk);
    ctrl.switch_valid = 1'b0;
  endtask

  task automatic abort_channel(int c);
    @(negedge clk);
    ctrl.abort_valid = 1'b1;
    ctrl.abort_channel = 6'(c);
    abort_expected[c] = 1'b1;
    @(negedge clk);
    ctrl.abort_valid = 1'b0;
    wait (!abort_expected[c]);
    aborted_task[c] = channels[c].task_num;
    aborted_valid[c] = 1'b1;
    channels[c].active = 1'b0;
    channels[c].generation = (channels[c].generation + 1) % 256;
    channels[c].task_num = (channels[c].task_num + 1) % 256;
  endtask

  // Offer one dump and wait until it is taken
  task automatic send_dump(int c, bit at_once = 1'b0);
    dump_t d;
    if (channels[c].switch_pending) begin
      if (!channels[c].switch_nh20 || (channels[c].epoch % 20) == 0) begin
        channels[c].generation = (channels[c].generation + 1) % 256;
        channels[c].switch_pending = 1'b0;
        send_switch(c, 1'b0);
      end
    end
    while (cycle - channels[c].last_cycle < ChannelSpacing) @(negedge clk);
    d = make_dump(c);
    if (!at_once) repeat ($urandom_range(3, 0)) @(negedge clk);
    dumps.valid = 1'b1;
    dumps.payload = d;
    do @(posedge clk); while (!(dumps.valid && dumps.ready));
    @(negedge clk);
    dumps.valid = 1'b0;
    dumps.payload = dump_t'({$urandom, $urandom, $urandom, $urandom});
    channels[c].last_cycle = cycle;
    dumps_sent++;
  endtask

  // Offer a dump whose wiped pilot prompt is the given value and every other sum zero
  task automatic send_prompt(int c, longint re, longint im);
    dump_t d;
    int k;
    longint sign;
    k = int'((channels[c].epoch + longint'(channels[c].nh_phase)) % 20);
    sign = nh20[19-k] ? -1 : 1;
    while (cycle - channels[c].last_cycle < ChannelSpacing) @(negedge clk);
    d = make_dump(c);
    d.sums = '0;
    d.sums.pilot_prompt.re = acc_t'(sign * re);
    d.sums.pilot_prompt.im = acc_t'(sign * im);
    dumps.valid = 1'b1;
    dumps.payload = d;
    do @(posedge clk); while (!(dumps.valid && dumps.ready));
    @(negedge clk);
    dumps.valid = 1'b0;
    channels[c].last_cycle = cycle;
    dumps_sent++;
  endtask

  // Drive two prompts whose angles differ by exactly a quarter cycle, both ways, through the
  // two-quadrant frequency discriminator
  task automatic fold_boundary();
    longint first_y;
    longint second_x;
    bit found;
    found = 1'b0;
    for (longint y = -64; y <= 64 && !found; y++) begin
      for (longint x = -64; x <= 64 && !found; x++) begin
        int first_angle;
        int second_angle;
        longint magnitude;
        circular(longint'(1) << 19, y, first_angle, magnitude);
        circular(x, longint'(1) << 19, second_angle, magnitude);
        if (wrap16(longint'(second_angle) - longint'(first_angle)) == 16384) begin
          first_y = y;
          second_x = x;
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      fail("no prompt pair a quarter cycle apart");
      return;
    end
    $display("idu: quarter-cycle steps through the two-quadrant FLL, prompts (2^19, %0d) and (%0d, 2^19)",
             first_y, second_x);
    abort_channel(0);
    start_channel(0, 1'b0, 32'h0011_0101);
    for (int n = 0; n < 6; n++) begin
      send_prompt(0, longint'(1) << 19, first_y);
      send_prompt(0, second_x, longint'(1) << 19);
    end
    check_end();
  endtask

  // Start a master channel with a clean signal, a given integration word, stage word and NH phase
  task automatic start_plain(int c, bit [31:0] integ_word, bit [31:0] stage_word, int phase,
                             real amplitude);
    bit pending;
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    cfg_write(c, pending, 7, 32'h0000_2008);
    cfg_write(c, pending, 24, integ_word);
    // Leave the lock words of the reset settings to the copy, as before the weak-signal setting
    if (weak_signal) begin
      for (int word = 0; word < 3; word++) cfg_write(c, pending, 25 + word, lock_words[word]);
    end
    cfg_write(c, pending, 56, stage_word);
    cfg_write(c, pending, 57, 32'(phase));
    channels[c].nh_phase = phase;
    channels[c].active = 1'b1;
    channels[c].slave = 1'b0;
    channels[c].generation = (channels[c].generation + 1) % 256;
    channels[c].task_num = (channels[c].task_num + 1) % 256;
    channels[c].epoch = $urandom_range(100000, 0);
    channels[c].amplitude = amplitude;
    channels[c].phase = 2.0 * Pi * real'($urandom_range(999, 0)) / 1000.0;
    channels[c].frequency = 0.0;
    channels[c].delay = 0.0;
    channels[c].data_bit = 1;
    channels[c].switch_pending = 1'b0;
    channels[c].commit_open = 1'b0;
    send_switch(c, 1'b1);
  endtask

  // Sequencer commit of the stage word and NH phase, switched on the channel's next dump
  task automatic seq_commit(int c, bit [31:0] stage_word, int phase);
    bit pending;
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    cfg_write(c, pending, 56, stage_word);
    cfg_write(c, pending, 57, 32'(phase));
    channels[c].nh_phase = phase;
    channels[c].switch_pending = 1'b1;
    channels[c].switch_nh20 = 1'b0;
    channels[c].switch_started = 1'b0;
    channels[c].commit_open = 1'b1;
  endtask

  // Send dumps on a set of channels, one round after another
  task automatic run_rounds(int first, int count, int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int c = first; c < first + count; c++) send_dump(c);
    end
  endtask

  task automatic set_nh20_control(int threshold, int periods);
    bit [31:0] value;
    bit error;
    csr_access(1'b1, 28, (32'(periods) << 8) | 32'(threshold), value, error);
    model.nh20_threshold = threshold;
    model.nh20_periods = periods;
    csr_access(1'b0, 28, '0, value, error);
    if (error || value[11:0] != 12'((periods << 8) | threshold)) begin
      fail($sformatf("IduNh20Ctrl reads %h", value));
    end
  endtask

  // NH20 search at every phase, on noise alone and with a threshold that lets sidelobes pass
  task automatic nh20_search_test();
    bit [31:0] search_word;
    search_word = 32'(StageNh20Search) | (32'd1 << StagePilotMsLsb);
    // Use dump levels of a real correlator, where the search's input shift leaves the noise a
    // few tens of LSB
    $display("idu: NH20 search at all 20 phases and on noise alone");
    noise_sigma = 60000.0;
    for (int c = 0; c < 22; c++) begin
      abort_channel(c);
      start_plain(c, 32'h0001_0101, search_word, c % 20, (c == 20) ? 0.0 : 400000.0);
      nh20_seen[c] = 0;
    end
    set_nh20_control(128, 2);
    run_rounds(0, 22, 65);
    check_end();
    for (int c = 0; c < 22; c++) begin
      if (nh20_seen[c] == 0) begin
        fail($sformatf("no NH20 event on channel %0d", c));
      end else if (c == 20) begin
        if (nh20_last[c][17:16] != 2'b00) fail($sformatf("noise-only search decided %h", nh20_last[c]));
      end else if (nh20_last[c][17:16] != 2'b01 || int'(nh20_last[c][4:0]) != c % 20) begin
        fail($sformatf("channel %0d: NH20 event %h, expected phase %0d decided", c, nh20_last[c],
                       c % 20));
      end
    end

    $display("idu: NH20 search with a threshold below the sidelobes");
    set_nh20_control(32, 1);
    for (int c = 0; c < 22; c++) nh20_seen[c] = 0;
    run_rounds(0, 22, 45);
    check_end();
    for (int c = 0; c < 20; c++) begin
      if (nh20_seen[c] == 0 || nh20_last[c][17:16] != 2'b10 || int'(nh20_last[c][4:0]) != c % 20) begin
        fail($sformatf("channel %0d: NH20 event %h, expected phase %0d ambiguous", c, nh20_last[c],
                       c % 20));
      end
    end
    set_nh20_control(128, 2);
    noise_sigma = 400.0;
    for (int c = 0; c < 22; c++) abort_channel(c);
  endtask

  // Sequencer commit of a stage word that leaves the signal's NH position alone
  task automatic stage_commit(int c, bit [31:0] stage_word, int phase);
    bit pending;
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    cfg_write(c, pending, 56, stage_word);
    cfg_write(c, pending, 57, 32'(phase));
    channels[c].switch_pending = 1'b1;
    channels[c].switch_nh20 = 1'b0;
    channels[c].switch_started = 1'b0;
    channels[c].commit_open = 1'b1;
  endtask

  function automatic real rate(longint count, longint total);
    return (total == 0) ? 0.0 : real'(count) / real'(total);
  endfunction

  // Lock settings of the statistics runs, and each stage's dwell at the sequencer settings that
  // go with them
  task automatic select_lock_setting(bit weak_setting);
    weak_signal = weak_setting;
    if (weak_setting) begin
      setting_name = "the weak-signal lock setting";
      lock_words = '{32'h0000_00A8, 32'h3A00_1000, 32'h1800_0003};
      run_dwells = WeakDwells;
    end else begin
      setting_name = "the reset lock settings";
      lock_words = '{32'h0000_0087, 32'h3600_1800, 32'h1A00_0003};
      run_dwells = ResetDwells;
    end
  endtask

  // Noise alone through every stage's settings. No run may meet its stage's lock requirement
  // within the dwell.
  task automatic noise_lock_test();
    int noise_dumps = RunDumps;

    // Take fewer dumps a stage on request, for a run that checks the path rather than the rate
    void'($value$plusargs("noise_dumps=%d", noise_dumps));
    $display("idu: noise-only runs, %0d dumps for each stage at %s", noise_dumps, setting_name);
    noise_sigma = PromptNoise;
    packet_ready_percent = 90;
    for (int stage = 0; stage < RunStages; stage++) begin
      int runs;
      runs = (noise_dumps + run_dwells[stage] - 1) / run_dwells[stage];
      for (int first = 0; first < runs; first += NumChannels) begin
        int count;
        count = (runs - first < NumChannels) ? runs - first : NumChannels;
        for (int c = 0; c < count; c++) begin
          run_stage[c] = stage;
          run_met[c] = 1'b0;
          start_plain(c, 32'h0001_0101, RunWords[stage], $urandom_range(19, 0), 0.0);
        end
        for (int r = 0; r < run_dwells[stage]; r++) begin
          for (int c = 0; c < count; c++) send_dump(c, 1'b1);
        end
        drain();
        packet_ready_percent = 90;
        for (int c = 0; c < count; c++) begin
          run_count[stage]++;
          run_dumps[stage] += run_dwells[stage];
          if (run_met[c]) run_false[stage]++;
          run_stage[c] = -1;
        end
        $display("idu: %s, %0d of %0d runs done, %0d met the lock requirement", RunNames[stage],
                 first + count, runs, run_false[stage]);
      end
    end
    check_end();

    foreach (RunNames[stage]) begin
      $display("FIGURE false_lock %s: %0d dumps in %0d runs of %0d ms, %0d decisions, code lock %0.2e, frequency lock %0.2e, phase lock %0.2e, all three %0.2e per decision, %0d of %0d NH20 searches decided",
               RunNames[stage], run_dumps[stage], run_count[stage], run_dwells[stage],
               run_decisions[stage], rate(run_code[stage], run_decisions[stage]),
               rate(run_frequency[stage], run_decisions[stage]),
               rate(run_phase[stage], run_decisions[stage]),
               rate(run_all[stage], run_decisions[stage]), run_decided[stage],
               run_searches[stage]);
      $display("FIGURE false_lock %s: %0d of %0d noise-only runs met the stage's lock requirement within %0d ms",
               RunNames[stage], run_false[stage], run_count[stage], run_dwells[stage]);
      if (run_dumps[stage] < noise_dumps) fail($sformatf("%s: only %0d dumps", RunNames[stage], run_dumps[stage]));
      if (run_false[stage] != 0) begin
        fail($sformatf("%s: %0d noise-only runs met the lock requirement", RunNames[stage],
                       run_false[stage]));
      end
    end
    noise_sigma = 400.0;
  endtask

  // A signal of a given total C/N0, split evenly between data and pilot, through pull-in, NH20
  // search and tracking as the sequencer steps it. Tracking runs with the carrier phase held at 0,
  // as a locked loop would keep it.
  task automatic signal_lock_test(real cn0_dbhz);
    int elapsed[NumChannels];
    int pull_in_ms[$];
    int search_ms[$];
    int track_ms[$];
    int total_ms[$];
    int since_start[NumChannels];
    bit tracked[NumChannels];
    int finished;
    real amplitude;
    amplitude = PromptNoise * $sqrt((10.0 ** (cn0_dbhz / 10.0)) * 1.0e-3);
    $display("idu: %0.1f dB-Hz total C/N0 (%0.2f dB-Hz each component) on %0d channels through the stages at %s",
             cn0_dbhz, cn0_dbhz - 10.0 * $log10(2.0), NumChannels, setting_name);
    noise_sigma = PromptNoise;
    packet_ready_percent = 90;
    for (int c = 0; c < NumChannels; c++) begin
      run_stage[c] = RunPullIn;
      run_met[c] = 1'b0;
      run_searched[c] = 1'b0;
      elapsed[c] = 0;
      since_start[c] = 0;
      tracked[c] = 1'b0;
      start_plain(c, 32'h0001_0101, RunWords[RunPullIn], $urandom_range(19, 0), amplitude);
    end
    finished = 0;
    while (finished < NumChannels) begin
      for (int c = 0; c < NumChannels; c++) if (run_stage[c] >= 0) send_dump(c, 1'b1);
      for (int c = 0; c < NumChannels; c++) begin
        int stage;
        stage = run_stage[c];
        if (stage < 0) continue;
        elapsed[c]++;
        since_start[c]++;
        if (stage == RunTrack0 && run_met[c] && !tracked[c]) begin
          track_ms.push_back(elapsed[c]);
          total_ms.push_back(since_start[c]);
          tracked[c] = 1'b1;
        end
        if (stage == RunPullIn && run_met[c]) begin
          pull_in_ms.push_back(elapsed[c]);
          run_stage[c] = RunNh20;
          run_met[c] = 1'b0;
          run_searched[c] = 1'b0;
          elapsed[c] = 0;
          stage_commit(c, RunWords[RunNh20], 0);
        end else if (stage == RunNh20 && run_searched[c] && run_met[c]) begin
          if (int'(run_search[c][4:0]) != channels[c].nh_phase) begin
            fail($sformatf("channel %0d: NH20 search decided phase %0d, the signal has %0d", c,
                           run_search[c][4:0], channels[c].nh_phase));
          end
          search_ms.push_back(elapsed[c]);
          run_stage[c] = RunTrack0;
          run_met[c] = 1'b0;
          elapsed[c] = 0;
          channels[c].phase = 0.0;
          stage_commit(c, RunWords[RunTrack0], channels[c].nh_phase);
        end else if ((stage == RunTrack0 || stage == RunTrack1) && elapsed[c] == run_dwells[stage]) begin
          if (!requirement_met(stage, run_locks[c])) begin
            fail($sformatf("channel %0d: locks %b at the end of the %s dwell", c, run_locks[c],
                           RunNames[stage]));
          end
          elapsed[c] = 0;
          if (stage == RunTrack0) begin
            run_stage[c] = RunTrack1;
            stage_commit(c, RunWords[RunTrack1], channels[c].nh_phase);
          end else begin
            run_stage[c] = -1;
            finished++;
          end
        end else if (elapsed[c] >= run_dwells[stage]) begin
          fail($sformatf("channel %0d: no lock within the %0d ms dwell of %s", c, run_dwells[stage],
                         RunNames[stage]));
          run_stage[c] = -1;
          finished++;
        end
      end
    end
    check_end();
    pull_in_ms.sort();
    search_ms.sort();
    if (pull_in_ms.size() > 0) begin
      $display("FIGURE lock_time %0.1f dB-Hz: frequency lock in pull-in after %0d ms (median), %0d ms (longest), dwell %0d ms, %0d channels",
               cn0_dbhz, pull_in_ms[pull_in_ms.size() / 2], pull_in_ms[$], run_dwells[RunPullIn],
               pull_in_ms.size());
    end
    if (search_ms.size() > 0) begin
      $display("FIGURE lock_time %0.1f dB-Hz: NH20 phase decided after %0d ms (median), %0d ms (longest), dwell %0d ms",
               cn0_dbhz, search_ms[search_ms.size() / 2], search_ms[$], run_dwells[RunNh20]);
    end
    track_ms.sort();
    total_ms.sort();
    if (track_ms.size() > 0) begin
      $display("FIGURE lock_time %0.1f dB-Hz: all three locks in tracking step 0 after %0d ms (median), %0d ms (longest), dwell %0d ms; from the start %0d ms (median), %0d ms (longest)",
               cn0_dbhz, track_ms[track_ms.size() / 2], track_ms[$], run_dwells[RunTrack0],
               total_ms[total_ms.size() / 2], total_ms[$]);
    end
    $display("FIGURE lock_time %0.1f dB-Hz: frequency detector input f averages %0.0f in pull-in and %0.0f in tracking step 0",
             cn0_dbhz, rate(run_size_sum[RunPullIn], run_size_count[RunPullIn]),
             rate(run_size_sum[RunTrack0], run_size_count[RunTrack0]));
    $display("FIGURE lock_time %0.1f dB-Hz: code lock %0.3f, frequency lock %0.3f, phase lock %0.3f of tracking step 0 decisions",
             cn0_dbhz, rate(run_code[RunTrack0], run_decisions[RunTrack0]),
             rate(run_frequency[RunTrack0], run_decisions[RunTrack0]),
             rate(run_phase[RunTrack0], run_decisions[RunTrack0]));
    noise_sigma = 400.0;
  endtask

  // Stage overrides against the table, and which stage changes restart integration
  task automatic override_test();
    int c;
    longint discarded;
    int erasures;
    bit [31:0] track;
    c = 30;
    track = 32'(StageTrack) | (32'd1 << NhKnownBit);
    $display("idu: stage overrides and the restart rule on channel %0d", c);
    abort_channel(c);
    start_plain(c, 32'h0001_0101, track | (32'd20 << StagePilotMsLsb), 7, 3000.0);
    run_rounds(c, 1, 45);
    drain();
    if (last_packet[c].length_ms != 7'd20) fail($sformatf("pilot override: length %0d", last_packet[c].length_ms));
    seq_commit(c, track | (32'd10 << StageDataMsLsb) | (32'd2 << StageCombineLsb), 7);
    run_rounds(c, 1, 45);
    drain();
    if (last_packet[c].length_ms != 7'd10) fail($sformatf("data and combine override: length %0d", last_packet[c].length_ms));
    seq_commit(c, track | (32'd5 << StageDataMsLsb), 7);
    run_rounds(c, 1, 25);
    drain();
    if (last_packet[c].length_ms != 7'd1) fail($sformatf("data override in pilot mode: length %0d", last_packet[c].length_ms));

    // Move to 20 ms pilot, then change only the loop override in mid-interval
    seq_commit(c, track | (32'd20 << StagePilotMsLsb), 7);
    run_rounds(c, 1, 45);
    while ((channels[c].epoch + 7) % 20 != 6) send_dump(c);
    drain();
    discarded = model.discarded;
    erasures = erasures_of[c];
    seq_commit(c, track | (32'd20 << StagePilotMsLsb) | (32'd1 << StageLoopOverrideBit)
               | (32'(LoopPll3) << StageLoopTypeLsb), 7);
    run_rounds(c, 1, 45);
    check_register(8, model.discarded, "IduDiscarded");
    if (model.discarded != discarded || erasures_of[c] != erasures) begin
      fail("a loop override change discarded the interval");
    end

    // A new NH phase moves the grid, so the interval and the symbol in progress are lost
    while ((channels[c].epoch + 7) % 20 != 14) send_dump(c);
    seq_commit(c, track | (32'd20 << StagePilotMsLsb), 3);
    run_rounds(c, 1, 45);
    drain();
    check_register(8, model.discarded, "IduDiscarded");
    if (model.discarded != discarded + 1 || erasures_of[c] != erasures + 1) begin
      fail($sformatf("a phase change discarded %0d intervals and erased %0d symbols, expected 1 and 1",
                     model.discarded - discarded, erasures_of[c] - erasures));
    end
    if (last_packet[c].length_ms != 7'd20 || (longint'(last_packet[c].epoch) + 3) % 20 != 19) begin
      fail($sformatf("packet after the phase change ends at epoch %0d", last_packet[c].epoch));
    end
    abort_channel(c);

    // Pull-in with the phase unknown adds I5 and Q5 on 1 ms sums, so the prompt doubles
    $display("idu: coarse 1 ms sums in pull-in");
    start_plain(c, 32'h0001_0101, 32'(StagePullIn), 0, 3000.0);
    run_rounds(c, 1, 30);
    drain();
    begin
      real size;
      size = $sqrt(real'(last_packet[c].prompt.re) ** 2 + real'(last_packet[c].prompt.im) ** 2);
      if (size < 1.5 * 3000.0) fail($sformatf("coarse prompt size %0.0f, expected about 6000", size));
    end
    abort_channel(c);
  endtask

  // Retask whose start sample had passed when the old task stopped, then a start and a commit
  task automatic stopped_retask_test();
    int c;
    bit pending;
    int old_generation;
    int old_task;
    c = 6;
    $display("idu: retask of channel %0d whose start sample had passed, then a start and a commit", c);
    abort_channel(c);
    start_channel(c);
    run_rounds(c, 1, 30);

    // Copy the retask's page, then report the stop with a new task number and no start
    pending = !channels[c].generation[0];
    cfg_copy(c, pending);
    cfg_write(c, pending, 7, $urandom);
    cfg_write(c, pending, 24, random_integ_word());
    cfg_write(c, pending, 56, 32'd4);
    cfg_write(c, pending, 57, 32'(channels[c].nh_phase));
    old_generation = channels[c].generation;
    old_task = channels[c].task_num;
    channels[c].generation = (channels[c].generation + 1) % 256;
    channels[c].task_num = (channels[c].task_num + 1) % 256;
    send_switch(c, 1'b0);

    // Send the old task's last dump, which reaches the unit after the switch
    channels[c].generation = old_generation;
    channels[c].task_num = old_task;
    send_dump(c);
    channels[c].generation = (old_generation + 1) % 256;
    channels[c].task_num = (old_task + 1) % 256;
    channels[c].active = 1'b0;
    repeat (16) @(negedge clk);
    if (done_expected[c]) fail($sformatf("stopped retask of channel %0d not reported done", c));

    // Start the channel again under the task number of the stop, as the correlator array does
    repeat (200) @(negedge clk);
    channels[c].task_num = old_task;
    start_channel(c);
    run_rounds(c, 1, 30);
    if (done_expected[c]) fail($sformatf("start of channel %0d after the stop not reported done", c));

    // An ordinary commit still waits for a dump of its generation
    commit(c, 1);
    channels[c].generation = (channels[c].generation + 1) % 256;
    channels[c].switch_pending = 1'b0;
    send_switch(c, 1'b0);
    repeat (40) @(negedge clk);
    if (!done_expected[c]) fail($sformatf("commit of channel %0d reported done before its dump", c));
    run_rounds(c, 1, 30);
    check_end();
    abort_channel(c);
  endtask

  // Abort channels whose packets wait in the queue while the next dump waits at the port
  task automatic abort_queued_test();
    int drops;
    $display("idu: aborts with packets queued and a dump waiting");
    for (int c = 0; c < 5; c++) begin
      abort_channel(c);
      start_plain(c, 32'h0001_0101, 32'(StageTrack) | (32'd1 << NhKnownBit), 0, 3000.0);
    end
    run_rounds(0, 5, 3);
    drain();
    packet_ready_percent = 0;
    repeat (2) @(negedge clk);
    run_rounds(0, 4, 1);
    drops = model.abort_drops;
    fork
      send_dump(4);
      begin
        repeat (100) @(negedge clk);
        if (dumps.ready) fail("dump port open with the packet queue full");

        // A queued packet goes at once, and the acknowledge follows without the sink
        abort_channel(2);
        if (model.abort_drops != drops + 1) fail("aborted channel's queued packet not dropped");

        // The offered packet must be taken before the acknowledge
        @(negedge clk);
        ctrl.abort_valid = 1'b1;
        ctrl.abort_channel = 6'd0;
        abort_expected[0] = 1'b1;
        @(negedge clk);
        ctrl.abort_valid = 1'b0;
        repeat (200) @(negedge clk);
        if (!abort_expected[0]) fail("abort acknowledged with the channel's packet still offered");
        packet_ready_percent = 100;
        wait (!abort_expected[0]);
        aborted_task[0] = channels[0].task_num;
        aborted_valid[0] = 1'b1;
        channels[0].active = 1'b0;
        channels[0].generation = (channels[0].generation + 1) % 256;
        channels[0].task_num = (channels[0].task_num + 1) % 256;
      end
    join
    packet_ready_percent = 70;

    // A dump of the aborted task that comes late is swallowed
    begin
      int drops_before;
      drops_before = model.stale_drops;
      channels[2].task_num = (channels[2].task_num + 255) % 256;
      send_dump(2);
      channels[2].task_num = (channels[2].task_num + 1) % 256;
      if (model.stale_drops != drops_before + 1) fail("late dump of the aborted task not dropped");
    end
    check_end();
    for (int c = 1; c < 5; c++) if (c != 2) abort_channel(c);
  endtask

  // Pair channels 2 and 3 after slave 3 was aborted under the task number its master now runs
  task automatic slave_after_abort_test();
    int stale_before;
    int pairs_before;
    bit [31:0] track;
    track = 32'(StageTrack) | (32'd1 << NhKnownBit);
    $display("idu: slave dumps under the aborted task number after a pairing abort");
    abort_channel(2);
    abort_channel(3);
    start_plain(2, 32'h0001_0101, track, 5, 3000.0);

    // Run channel 3 alone under the master's task number, then abort it
    channels[3].task_num = (channels[2].task_num + 255) % 256;
    start_plain(3, 32'h0001_0101, track, 5, 3000.0);
    run_rounds(3, 1, 4);
    drain();
    abort_channel(3);

    // Send a late dump of the aborted task, which must be dropped
    stale_before = model.stale_drops;
    channels[3].task_num = channels[2].task_num;
    channels[3].active = 1'b1;
    send_dump(3);
    if (model.stale_drops != stale_before + 1) fail("late dump of the aborted task not dropped");

    // Start the slave with the master's generation and task number
    channels[3].generation = (channels[2].generation + 255) % 256;
    channels[3].task_num = (channels[2].task_num + 255) % 256;
    start_plain(3, 32'h0001_0101, track, 5, 3000.0);
    channels[3].slave = 1'b1;
    channels[3].epoch = channels[2].epoch;
    channels[3].phase = channels[2].phase + 0.5;
    if (channels[3].task_num != channels[2].task_num) fail("slave and master task numbers differ");

    // Every slave dump is kept and every interval gives a pair record
    pairs_before = pair_records;
    stale_before = model.stale_drops;
    run_rounds(2, 2, 20);
    check_end();
    $display("idu: %0d pair records after the pairing abort", pair_records - pairs_before);
    if (model.stale_drops != stale_before) fail("slave dump dropped as a late dump of the aborted task");
    if (pair_records - pairs_before < 19) begin
      fail($sformatf("%0d pair records after the pairing abort, expected at least 19",
                     pair_records - pairs_before));
    end
    abort_channel(2);
    abort_channel(3);
    channels[3].slave = 1'b0;
  endtask

  // Feed the model in the order the unit takes dumps
  always @(posedge clk) begin
    if (!rst) begin
      if (ctrl.abort_ack_valid) begin
        int c;
        c = int'(ctrl.abort_ack_channel);
        if (!abort_expected[c]) fail($sformatf("abort acknowledged for channel %0d, none sent", c));
        model.abort(c);
        abort_expected[c] = 1'b0;
        aborts_acked++;
      end
      if (dumps.valid && dumps.ready) begin
        model.dump(dumps.payload);
      end
    end
  end

  // Check packets, records, events and commit completion
  always @(posedge clk) begin
    if (!rst) begin
      if (packets.valid && packets.ready) begin
        // A packet of a channel whose abort is not yet acknowledged may have been dropped
        while (model.packets.size() > 1 && packets.payload !== model.packets[0]
               && abort_expected[model.packets[0].channel]) begin
          void'(model.packets.pop_front());
          model.packets_sent--;
          model.abort_drops++;
        end
        if (packets.payload.task_num == 8'(aborted_task[packets.payload.channel])
            && aborted_valid[packets.payload.channel]) begin
          fail($sformatf("packet of channel %0d from the aborted task", packets.payload.channel));
        end
        if (model.packets.size() == 0) begin
          fail($sformatf("unexpected packet of channel %0d", packets.payload.channel));
        end else begin
          packet_t expected;
          expected = model.packets.pop_front();
          if (packets.payload !== expected) begin
            fail($sformatf("packet mismatch, channel %0d epoch %0d", expected.channel, expected.epoch));
            $display("  seen     ch %0d ep %0d len %0d valid %b pll %0d fll %0d dll %0d locks %b cn0 %0d P %0d %0d",
                     packets.payload.channel, packets.payload.epoch, packets.payload.length_ms,
                     packets.payload.disc_valid, packets.payload.pll_error, packets.payload.fll_error,
                     packets.payload.dll_error, packets.payload.locks, packets.payload.cn0,
                     packets.payload.prompt.re, packets.payload.prompt.im);
            $display("  expected ch %0d ep %0d len %0d valid %b pll %0d fll %0d dll %0d locks %b cn0 %0d P %0d %0d",
                     expected.channel, expected.epoch, expected.length_ms, expected.disc_valid,
                     expected.pll_error, expected.fll_error, expected.dll_error, expected.locks,
                     expected.cn0, expected.prompt.re, expected.prompt.im);
          end
          packets_checked++;
          last_packet[packets.payload.channel] = packets.payload;
        end
      end
      if (dump_records.valid) begin
        while (model.records.size() > 1 && dump_records.record !== model.records[0]
               && abort_expected[model.record_channels[0]]) begin
          void'(model.records.pop_front());
          void'(model.record_channels.pop_front());
        end
        if (model.records.size() == 0) begin
          fail("unexpected record");
        end else begin
          record_t expected;
          expected = model.records.pop_front();
          void'(model.record_channels.pop_front());
          if (expected.header.record_type == RecordPair) pair_records++;
          if (dump_records.record !== expected) begin
            fail($sformatf("record mismatch, type %0d channel %0d", expected.header.record_type,
                           expected.header.channel));
            $display("  seen     %h", dump_records.record);
            $display("  expected %h", expected);
          end
          records_checked++;
        end
      end
      // Events of one kind and channel arrive in order, and the two kinds may pass each other
      if (events.valid && events.ready) begin
        int index;
        index = 0;
        while (index < model.events.size() && (model.events[index].kind != events.payload.kind
               || model.events[index].channel != events.payload.channel)) begin
          index++;
        end
        if (index == model.events.size()) begin
          fail($sformatf("unexpected event kind %0d channel %0d data %h", events.payload.kind,
                         events.payload.channel, events.payload.data));
        end else begin
          if (events.payload !== model.events[index]) begin
            fail($sformatf("event mismatch, kind %0d channel %0d data %h, expected %h",
                           events.payload.kind, events.payload.channel, events.payload.data,
                           model.events[index].data));
          end
          if (events.payload.kind == EventNh20Found) begin
            nh20_events++;
            nh20_seen[events.payload.channel]++;
            nh20_last[events.payload.channel] = events.payload.data;
          end
          model.events.delete(index);
          events_checked++;
        end
      end
      // A symbol the queue had to drop is missing from the stream, which the drop counter accounts for
      if (symbols.valid && symbols.ready) begin
        bit found;
        int index;
        found = 1'b0;
        index = 0;
        while (index < model.symbols.size() && !found) begin
          if (model.symbols[index].channel != symbols.payload.channel) begin
            index++;
          end else begin
            if (symbols.payload === model.symbols[index]) found = 1'b1;
            else begin
              symbols_skipped++;
              if (symbols_skipped < 3) begin
                $display("  symbol seen %h expected %h", symbols.payload, model.symbols[index]);
              end
            end
            model.symbols.delete(index);
          end
        end
        if (!found) begin
          fail($sformatf("unexpected symbol of channel %0d erasure %0b value %0d",
                         symbols.payload.channel, symbols.payload.erasure, symbols.payload.value));
        end
        symbols_checked++;
        if (symbols.payload.erasure) begin
          erasures_checked++;
          erasures_of[symbols.payload.channel]++;
        end
      end
      if (ctrl.done_valid) begin
        int c;
        c = int'(ctrl.done_channel);
        if (!done_expected[c]) fail($sformatf("done for channel %0d without a switch", c));
        done_expected[c] = 1'b0;
        channels[c].commit_open = 1'b0;
        dones_seen++;
      end
    end
  end

  // Measure how long a dump waits while the packet sink is always ready
  always @(posedge clk) begin
    if (rst || packet_ready_percent < 100 || !dumps.valid || dumps.ready) begin
      stall = 0;
    end else begin
      stall++;
      if (stall > longest_stall) longest_stall = stall;
    end
    if (!rst && csr.interrupt) interrupts++;
  end

  // Count the lock decisions and NH20 searches of channels in a statistics run
  function automatic bit requirement_met(int stage, lock_flags_t locks);
    if (stage == RunPullIn) return locks.frequency;
    if (stage == RunNh20) return 1'b0;
    return locks.frequency && locks.phase && locks.code;
  endfunction

  always @(posedge clk) begin
    if (!rst && packets.valid && packets.ready) begin
      int c;
      int stage;
      c = int'(packets.payload.channel);
      stage = run_stage[c];
      if (stage >= 0 && packets.payload.task_num == 8'(channels[c].task_num)) begin
        run_decisions[stage]++;
        if (packets.payload.locks.code) run_code[stage]++;
        if (packets.payload.locks.frequency) run_frequency[stage]++;
        if (packets.payload.locks.phase) run_phase[stage]++;
        if (requirement_met(stage, packets.payload.locks)) begin
          run_all[stage]++;
          run_met[c] = 1'b1;
        end
        run_locks[c] = packets.payload.locks;
        // Sum the frequency detector's input, doubled in the two-quadrant coarse stages
        if (packets.payload.disc_valid.fll) begin
          longint size;
          size = (packets.payload.fll_error < 0) ? -longint'(packets.payload.fll_error)
                                                 : longint'(packets.payload.fll_error);
          run_size_sum[stage] += (stage <= RunNh20) ? 2 * size : size;
          run_size_count[stage]++;
        end
      end
    end
    if (!rst && events.valid && events.ready && events.payload.kind == EventNh20Found) begin
      int c;
      int stage;
      c = int'(events.payload.channel);
      stage = run_stage[c];
      if (stage >= 0) begin
        run_searches[stage]++;
        run_search[c] = events.payload.data;
        run_searched[c] = 1'b1;
        if (events.payload.data[Nh20DecidedBit]) begin
          run_decided[stage]++;
          if (stage == RunNh20) run_met[c] = 1'b1;
        end
      end
    end
  end

  // Sink readiness and DMA drops
  always @(negedge clk) begin
    packets.ready = $urandom_range(99, 0) < packet_ready_percent;
    events.ready = $urandom_range(1, 0) == 1;
    symbols.ready = $urandom_range(99, 0) < symbol_ready_percent;
    dump_records.dropped = !rst && dump_records.valid && $urandom_range(9, 0) == 0;
    if (dump_records.dropped) record_drops++;
  end

  // Register access through the window
  task automatic csr_access(bit write, int offset, bit [31:0] data, output bit [31:0] read_data,
                            output bit error);
    @(negedge clk);
    csr.request = 1'b1;
    csr.write = write;
    csr.address = 8'(offset / 4);
    csr.write_data = data;
    csr.write_strobe = 4'hF;
    @(negedge clk);
    csr.request = 1'b0;
    while (!csr.response) @(negedge clk);
    read_data = csr.read_data;
    error = csr.error;
  endtask

  task automatic check_register(int offset, longint expected, string name);
    bit [31:0] value;
    bit error;
    csr_access(1'b0, offset, '0, value, error);
    if (error || value != 32'(expected)) begin
      fail($sformatf("%s reads %0d (error %0b), expected %0d", name, value, error, expected));
    end else begin
      $display("idu: %s = %0d", name, value);
    end
  endtask

  // Wait for the pipeline and every queue to empty
  task automatic drain();
    packet_ready_percent = 100;
    repeat (400) @(negedge clk);
  endtask

  task automatic reset_all(int cycles);
    rst = 1'b1;
    dumps.valid = 1'b0;
    cfg.valid = 1'b0;
    ctrl.switch_valid = 1'b0;
    ctrl.abort_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    model.reset();
    record_drops = 0;
    symbols_skipped = 0;
    for (int c = 0; c < NumChannels; c++) begin
      channels[c].active = 1'b0;
      channels[c].generation = 0;
      channels[c].task_num = 0;
      channels[c].last_cycle = -1000;
      channels[c].commit_open = 1'b0;
      done_expected[c] = 1'b0;
      abort_expected[c] = 1'b0;
      aborted_valid[c] = 1'b0;
    end
    rst = 1'b0;
  endtask

  // Run a number of milliseconds of traffic with random reconfiguration
  task automatic run_traffic(int rounds, int channel_count, int operation_percent);
    int order[$];
    for (int c = 0; c < channel_count; c++) begin
      if (!channels[c].active) start_channel(c);
    end
    for (int r = 0; r < rounds; r++) begin
      order.delete();
      for (int c = 0; c < channel_count; c++) if (channels[c].active) order.push_back(c);
      order.shuffle();
      foreach (order[i]) begin
        int c;
        c = order[i];
        send_dump(c);
        if ($urandom_range(999, 0) < operation_percent && !channels[c].commit_open
            && !channels[c].switch_pending) begin
          case ($urandom_range(9, 0))
            0, 1, 2: commit(c, 0);
            3, 4: commit(c, 1);
            5, 6: commit(c, 2);
            7: commit(c, 3);
            8: begin
              abort_channel(c);
              start_channel(c);
            end
            default: begin
              channels[c].generation = (channels[c].generation + 1) % 256;
              channels[c].task_num = (channels[c].task_num + 1) % 256;
              send_switch(c, 1'b1);
            end
          endcase
        end
      end
      if (r % 50 == 0) begin
        $display("idu: round %0d, %0d dumps, %0d packets, %0d records, %0d events checked", r,
                 dumps_sent, packets_checked, records_checked, events_checked);
      end
    end
  endtask

  task automatic check_end();
    bit [31:0] value;
    bit error;
    drain();
    if (model.packets.size() != 0) fail($sformatf("%0d packets never came", model.packets.size()));
    if (model.records.size() != 0) fail($sformatf("%0d records never came", model.records.size()));
    if (model.events.size() != 0) fail($sformatf("%0d events never came", model.events.size()));
    for (int c = 0; c < NumChannels; c++) begin
      if (abort_expected[c]) fail($sformatf("abort of channel %0d never acknowledged", c));
      if (done_expected[c]) fail($sformatf("commit of channel %0d never reported done", c));
    end
    check_register(8, model.discarded, "IduDiscarded");
    check_register(12, record_drops, "IduRecordDrops");
    check_register(16, 0, "IduEventDrops");
    check_register(20, model.packets_sent, "IduPackets");
    symbols_skipped += model.symbols.size();
    model.symbols.delete();
    check_register(24, symbols_skipped, "IduSymbolDrops");

    // Status lookups
    for (int c = 0; c < NumChannels; c++) begin
      @(negedge clk);
      status.request = 1'b1;
      status.channel = 6'(c);
      @(negedge clk);
      status.request = 1'b0;
      if (model.channels[c].known && !channels[c].slave
          && (status.locks !== model.channels[c].locks || status.cn0 !== 16'(model.channels[c].cn0))) begin
        fail($sformatf("status of channel %0d: locks %b cn0 %0d, expected %b %0d", c, status.locks,
                       status.cn0, model.channels[c].locks, model.channels[c].cn0));
      end
    end

    // Unmapped offset answers with an error
    csr_access(1'b0, 32, '0, value, error);
    if (!error) fail("offset 0x20 did not answer with an error");
  endtask

  initial begin
    int rounds;
    int seed_rounds;
    model = new(NumChannels, NumAntennas);
    void'($value$plusargs("debug_channel=%d", model.debug_channel));
    cycle = 0;
    rounds = 400;
    if ($value$plusargs("rounds=%d", seed_rounds)) rounds = seed_rounds;
    noise_sigma = 400.0;
    packet_ready_percent = 70;
    symbol_ready_percent = 90;
    nh10 = Nh10L5;
    nh20 = Nh20L5;
    if ($test$plusargs("random_nh")) begin
      nh10 = 10'($urandom);
      nh20 = 20'($urandom);
    end
    model.nh10 = nh10;
    model.nh20 = nh20;
    dumps.valid = 1'b0;
    dumps.payload = '0;
    cfg.valid = 1'b0;
    cfg.access = '0;
    ctrl.switch_valid = 1'b0;
    ctrl.switch_event = '0;
    ctrl.abort_valid = 1'b0;
    ctrl.abort_channel = '0;
    status.request = 1'b0;
    status.channel = '0;
    csr.request = 1'b0;
    csr.write = 1'b0;
    csr.address = '0;
    csr.write_data = '0;
    csr.write_strobe = '0;
    csr.soft_reset = 1'b0;
    dump_records.dropped = 1'b0;

    for (int c = 0; c < NumChannels; c++) run_stage[c] = -1;
    select_lock_setting(1'b0);
    reset_all(5);

    if ($test$plusargs("noise_locks") || $test$plusargs("signal_locks")) begin
      real cn0_total;
      select_lock_setting($test$plusargs("weak_signal"));
      if (!$value$plusargs("cn0_total=%f", cn0_total)) cn0_total = 31.0;
      if ($test$plusargs("noise_locks")) noise_lock_test();
      else signal_lock_test(cn0_total);
      if (errors == 0 && packets_checked > 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", errors);
        $fatal(1);
      end
      $finish;
    end

    // Run the stopped retask alone
    if ($test$plusargs("stopped_retask")) begin
      stopped_retask_test();
      if (errors == 0 && packets_checked > 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", errors);
        $fatal(1);
      end
      $finish;
    end

    // Dump and register read in the first cycle after reset
    $display("idu: dump and register read in the first cycle after reset");
    channels[0].amplitude = 1000.0;
    fork
      send_dump(0, 1'b1);
      check_register(0, 0, "IduStatus");
    join
    start_channel(0);

    // Enable interrupts and run steady traffic
    begin
      bit [31:0] value;
      bit error;
      csr_access(1'b1, 4, 32'hF, value, error);
    end
    $display("idu: %0d rounds of traffic on 12 channels with reconfiguration", rounds);
    run_traffic(rounds, 12, 40);
    check_end();

    // Reset in mid-traffic, then traffic on every channel
    $display("idu: reset in mid-traffic");
    fork
      run_traffic(1000, 6, 0);
      begin
        repeat ($urandom_range(3000, 500)) @(negedge clk);
      end
    join_any
    disable fork;
    reset_all(3);
    fork
      send_dump(0, 1'b1);
      check_register(20, 0, "IduPackets");
    join
    $display("idu: %0d rounds on all %0d channels after reset", rounds / 4, NumChannels);
    run_traffic(rounds / 4, NumChannels, 20);
    check_end();

    // Sustained rate on every channel with the packet sink always ready and a slow symbol sink
    $display("idu: sustained dumps on all %0d channels, sink always ready, symbol sink stopped",
             NumChannels);
    packet_ready_percent = 100;
    symbol_ready_percent = 0;
    longest_stall = 0;
    run_traffic(20, NumChannels, 0);
    $display("idu: longest wait of a dump %0d cycles", longest_stall);
    if (longest_stall > 31) fail($sformatf("a dump waited %0d cycles, more than 31", longest_stall));
    symbol_ready_percent = 100;
    check_end();
    $display("idu: %0d symbols and %0d erasures checked, %0d dropped", symbols_checked,
             erasures_checked, symbols_skipped);
    if (symbols_skipped == 0) fail("no symbol dropped on a slow sink");
    if (erasures_checked == 0) fail("no erasure seen");
    symbol_ready_percent = 90;

    // Sticky status, write 1 to clear, and the interrupt
    begin
      bit [31:0] value;
      bit error;
      csr_access(1'b0, 0, '0, value, error);
      $display("idu: IduStatus = %b, %0d interrupts", value[3:0], interrupts);
      if (value[3:0] != 4'b1011) fail($sformatf("IduStatus %b, expected 1011", value[3:0]));
      if (interrupts == 0) fail("no interrupt pulse");
      csr_access(1'b1, 0, 32'h1, value, error);
      csr_access(1'b0, 0, '0, value, error);
      if (value[3:0] != 4'b1010) fail($sformatf("IduStatus %b after clearing bit 0", value[3:0]));
    end

    $display("idu: %0d dumps, %0d packets, %0d records (%0d pair), %0d events, %0d commits done, %0d aborts",
             dumps_sent, packets_checked, records_checked, pair_records, events_checked, dones_seen,
             aborts_acked);
    if (NumAntennas > 1 && pair_records == 0) fail("no pair record seen");

    fold_boundary();
    nh20_search_test();
    override_test();
    abort_queued_test();
    if (NumAntennas > 1) slave_after_abort_test();
    stopped_retask_test();
    $display("idu: %0d NH20 events checked", nh20_events);

    // Full-scale pilot on four channels, 100 ms sums
    $display("idu: full-scale dumps on four channels with 100 ms pilot sums");
    for (int c = 0; c < 4; c++) begin
      abort_channel(c);
      start_channel(c, 1'b1);
    end
    run_traffic(250, 4, 0);
    check_end();
    $display("idu: largest interval sum %0d", largest_sum);
    if (largest_sum <= 64'sd2147483647) fail("full-scale sums stayed inside 32 bits");
    if (largest_sum >= (64'sd1 << 35)) fail("full-scale sums outside the 36-bit packet fields");
    if (errors == 0 && packets_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    limit = 20_000_000;
    void'($value$plusargs("watchdog_cycles=%d", limit));
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
