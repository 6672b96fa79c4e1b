// Front-end signal model

class chp_satellite;
  int prn;
  real cn0_dbhz = 45.0;
  // Total code phase in chips at sample 0, whose whole milliseconds index the NH bits and symbols
  real code_phase_chips;
  real doppler_hz;
  real doppler_rate_hz_s;
  real carrier_phase_cycles;
  // Extra carrier phase on each antenna, for heading tests
  real antenna_phase_cycles[2];
  bit data_enable = 1;
  bit pilot_enable = 1;
  bit enabled = 1;
  // Data symbols at 100 sps, random past the end of the list
  bit symbols[$];

  bit i5_chips[];
  bit q5_chips[];

  function new(int prn);
    this.prn = prn;
    chp_l5_code::chips(0, prn, i5_chips);
    chp_l5_code::chips(1, prn, q5_chips);
  endfunction

  function real seconds(longint sample);
    return real'(sample) / SampleRateHz;
  endfunction

  function real carrier_cycles_at(longint sample);
    real t = seconds(sample);
    return carrier_phase_cycles + doppler_hz * t + 0.5 * doppler_rate_hz_s * t * t;
  endfunction

  // Code Doppler follows the carrier at 115 carrier cycles per chip
  function real code_phase_at(longint sample);
    real t = seconds(sample);
    return code_phase_chips + ChipRateHz * t
        + (doppler_hz * t + 0.5 * doppler_rate_hz_s * t * t) / CarrierCyclesPerChip;
  endfunction

  function longint epoch_at(longint sample);
    return longint'($floor(code_phase_at(sample) / real'(CodeLength)));
  endfunction

  function bit symbol(longint index);
    while (symbols.size() <= index) symbols.push_back(1'($urandom));
    return symbols[index];
  endfunction

  // Unit-amplitude data and pilot levels before the carrier
  function void levels(longint sample, output real data, output real pilot);
    real code = code_phase_at(sample);
    longint epoch = longint'($floor(code / real'(CodeLength)));
    int chip = int'(longint'($floor(code)) - epoch * CodeLength);
    int nh10_index = int'(epoch % 10);
    int nh20_index = int'(epoch % 20);
    bit data_bit;
    bit pilot_bit;

    if (nh10_index < 0) nh10_index += 10;
    if (nh20_index < 0) nh20_index += 20;
    data_bit = i5_chips[chip] ^ Nh10L5[9-nh10_index] ^ symbol(epoch < 0 ? 0 : epoch / 10);
    pilot_bit = q5_chips[chip] ^ Nh20L5[19-nh20_index];
    data = data_enable ? (data_bit ? -1.0 : 1.0) : 0.0;
    pilot = pilot_enable ? (pilot_bit ? -1.0 : 1.0) : 0.0;
  endfunction
endclass

// DME-like interferer: Gaussian pulse pairs at a carrier offset
class chp_dme_source;
  real amplitude = 20.0;
  real offset_hz = 500.0e3;
  // Half-amplitude width and pair spacing of the X mode
  real width_us = 3.5;
  real spacing_us = 12.0;
  // Mean rate of pulse pairs, Poisson
  real pairs_per_second = 2700.0;
  bit enabled = 1;
  // Antennas that receive the pulses
  bit on_antenna[2] = '{1, 1};
  // Model sample numbers of the first pulse of each pair so far
  longint pair_starts[$];
  longint next_pair = -1;
  int pairs_sent;

  function real sigma_samples();
    return width_us * 1.0e-6 * SampleRateHz / 2.3548;
  endfunction

  function longint spacing_samples();
    return longint'(spacing_us * 1.0e-6 * SampleRateHz);
  endfunction

  // Schedule a pair on demand, starting at a model sample
  function void pair_at(longint sample);
    pair_starts.push_back(sample);
    pairs_sent++;
  endfunction

  function void add(longint sample, ref real re, ref real im);
    real sigma = sigma_samples();
    longint reach = longint'(4.0 * sigma);
    real phase = 2.0 * Pi * offset_hz * real'(sample) / SampleRateHz;

    if (!enabled) return;
    if (next_pair < 0) next_pair = sample;
    while (next_pair <= sample) begin
      pair_starts.push_back(next_pair + reach);
      pairs_sent++;
      next_pair += longint'(-$ln(chp_random::uniform()) * SampleRateHz / pairs_per_second) + 1;
    end
    while (pair_starts.size() > 64) void'(pair_starts.pop_front());
    foreach (pair_starts[p]) begin
      for (int pulse = 0; pulse < 2; pulse++) begin
        longint centre = pair_starts[p] + pulse * spacing_samples();
        real distance = real'(sample - centre);
        real envelope;
        if (distance > real'(reach) || distance < -real'(reach)) continue;
        envelope = amplitude * $exp(-distance * distance / (2.0 * sigma * sigma));
        re += envelope * $cos(phase);
        im += envelope * $sin(phase);
      end
    end
  endfunction
endclass

class chp_fe_model;
  localparam int LogLength = 4096;

  virtual chp_tb_antenna_if antenna[2];
  int num_antennas;
  chp_satellite satellites[$];
  chp_dme_source interferers[$];

  // Noise per component before the gain, the unit of signal amplitude
  real noise_sigma = 1.0;
  // Gain in dB for each gain code
  real gain_db[8] = '{-6.0, -3.0, 0.0, 3.0, 6.0, 9.0, 12.0, 15.0};
  // Oscillator phase noise: white phase and random-walk frequency, per sample
  real phase_noise_cycles;
  real frequency_walk_hz;

  bit jitter;
  // Model sample numbers of strobes sent on one antenna only
  longint single_antenna_log[$];
  int single_antenna_present[$];
  int overrun_strobes;
  int single_antenna_strobes;
  int single_antenna;
  bit running;

  longint sample_count;
  longint strobe_count;
  // Elastic buffer of the conditioner as its document states it, to predict its counters
  int buffer_entries;
  int cycles_since_pop = CyclesPerSample;
  bit offered[2];
  int overruns_predicted;
  int mismatches_predicted;
  // Recent antenna 0 samples, for aligning model samples with the design's sample index
  sample_t log_i[$];
  sample_t log_q[$];
  longint log_first;
  real oscillator_frequency_hz;
  real oscillator_phase_cycles;

  // Offset in codes added after the gain, as an ADC offset would be
  real dc_offset_i[2];
  real dc_offset_q[2];

  // Noise drawn from the sample number when noise_seed is set, so that two runs of one scenario see
  // the same samples whatever else consumes random numbers
  longint unsigned noise_seed;
  bit rewind_pending;

  // Codes and gain codes driven for every model sample, kept while history is set
  bit history;
  sample_t history_i[2][$];
  sample_t history_q[2][$];
  logic [GainWidth-1:0] history_gain[2][$];

  function new(virtual chp_tb_antenna_if antenna0, virtual chp_tb_antenna_if antenna1 = null);
    antenna[0] = antenna0;
    antenna[1] = antenna1;
    num_antennas = antenna1 == null ? 1 : 2;
    idle();
  endfunction

  function void add_satellite(chp_satellite satellite);
    satellites.push_back(satellite);
  endfunction

  function void add_interferer(chp_dme_source source);
    interferers.push_back(source);
  endfunction

  function void set_jitter(bit enable);
    jitter = enable;
  endfunction

  // The next strobes arrive on consecutive cycles, faster than the elastic buffer drains
  function void overrun(int strobes);
    overrun_strobes = strobes;
  endfunction

  // The next strobes assert valid on one antenna only
  function void one_antenna(int antenna_index, int strobes);
    single_antenna = antenna_index;
    single_antenna_strobes = strobes;
  endfunction

  function void idle();
    for (int a = 0; a < num_antennas; a++) begin
      antenna[a].valid = 0;
      antenna[a].i = '0;
      antenna[a].q = '0;
    end
  endfunction

  function sample_t quantize(real value, logic [GainWidth-1:0] gain, real offset = 0.0);
    real scaled = value * $pow(10.0, gain_db[gain] / 20.0) + offset;
    if (scaled >= 7.0) return 4'sd7;
    if (scaled <= -8.0) return -4'sd8;
    return sample_t'($rtoi(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5));
  endfunction

  static function longint unsigned mix64(longint unsigned z);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Standard normal deviate that depends only on the seed, the sample, the antenna and the component
  function real sample_gaussian(longint sample, int antenna_index, int component);
    longint unsigned key = noise_seed + 64'(sample) * 8 + 64'(antenna_index * 4 + component * 2);
    real u1 = (real'(mix64(key) >> 11) + 1.0) / 9007199254740992.0;
    real u2 = (real'(mix64(key + 1) >> 11) + 1.0) / 9007199254740992.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  // Complex baseband of every satellite plus noise, one antenna
  function void signal(longint sample, int antenna_index, output real re, output real im);
    real data;
    real pilot;
    real amplitude;
    real phase;

    if (noise_seed != 0) begin
      re = noise_sigma * sample_gaussian(sample, antenna_index, 0);
      im = noise_sigma * sample_gaussian(sample, antenna_index, 1);
    end else begin
      re = noise_sigma * chp_random::gaussian();
      im = noise_sigma * chp_random::gaussian();
    end
    foreach (satellites[s]) begin
      if (!satellites[s].enabled) continue;
      satellites[s].levels(sample, data, pilot);
      amplitude = noise_sigma * $sqrt($pow(10.0, satellites[s].cn0_dbhz / 10.0) / SampleRateHz);
      phase = 2.0 * Pi * (satellites[s].carrier_cycles_at(sample) + oscillator_phase_cycles
                          + satellites[s].antenna_phase_cycles[antenna_index]);
      re += amplitude * (data * $cos(phase) - pilot * $sin(phase));
      im += amplitude * (data * $sin(phase) + pilot * $cos(phase));
    end
    foreach (interferers[d]) if (interferers[d].on_antenna[antenna_index]) interferers[d].add(sample, re, im);
  endfunction

  function void advance_oscillator();
    if (frequency_walk_hz != 0.0) oscillator_frequency_hz += frequency_walk_hz * chp_random::gaussian();
    oscillator_phase_cycles += oscillator_frequency_hz / SampleRateHz;
    if (phase_noise_cycles != 0.0) oscillator_phase_cycles += phase_noise_cycles * chp_random::gaussian();
  endfunction

  function void drive_sample();
    real re;
    real im;
    bit active[2];

    for (int a = 0; a < num_antennas; a++) active[a] = 1;
    if (single_antenna_strobes > 0) begin
      for (int a = 0; a < num_antennas; a++) active[a] = a == single_antenna;
      single_antenna_strobes--;
      single_antenna_log.push_back(sample_count);
      single_antenna_present.push_back(single_antenna);
    end
    for (int a = 0; a < num_antennas; a++) begin
      signal(sample_count, a, re, im);
      antenna[a].valid = active[a];
      antenna[a].i = quantize(re, antenna[a].gain, dc_offset_i[a]);
      antenna[a].q = quantize(im, antenna[a].gain, dc_offset_q[a]);
      if (history) begin
        history_i[a].push_back(antenna[a].i);
        history_q[a].push_back(antenna[a].q);
        history_gain[a].push_back(antenna[a].gain);
      end
    end
    log_i.push_back(antenna[0].i);
    log_q.push_back(antenna[0].q);
    if (log_i.size() > LogLength) begin
      void'(log_i.pop_front());
      void'(log_q.pop_front());
      log_first++;
    end
    advance_oscillator();
    sample_count++;
    strobe_count++;
  endfunction

  // Step the buffer by one cycle, offering the strobes registered at the last edge
  function void buffer_step();
    bit any = 0;
    bit all = 1;
    bit pop;

    for (int a = 0; a < num_antennas; a++) begin
      any |= offered[a];
      all &= offered[a];
    end
    pop = buffer_entries > 0 && cycles_since_pop >= CyclesPerSample;
    if (pop) cycles_since_pop = 0;
    if (any && !all) mismatches_predicted++;
    if (any && (buffer_entries < 2 || pop)) buffer_entries++;
    else if (any) overruns_predicted++;
    if (pop) buffer_entries--;
    cycles_since_pop++;
    for (int a = 0; a < num_antennas; a++) offered[a] = antenna[a].valid;
  endfunction

  function void buffer_reset();
    buffer_entries = 0;
    cycles_since_pop = CyclesPerSample;
    offered = '{0, 0};
  endfunction

  // Strobe on a four-cycle grid, late by one cycle at random when jitter is on
  task run();
    int phase;
    int late;

    running = 1;
    phase = 0;
    late = 0;
    forever begin
      @(negedge antenna[0].clk);
      buffer_step();
      if (rewind_pending) begin
        rewind_pending = 0;
        phase = 0;
        late = 0;
      end
      if (!running) begin
        idle();
        continue;
      end
      if (overrun_strobes > 0) begin
        drive_sample();
        overrun_strobes--;
        phase = 1;
        continue;
      end
      if (phase == late) begin
        drive_sample();
      end else begin
        for (int a = 0; a < num_antennas; a++) antenna[a].valid = 0;
      end
      phase++;
      if (phase == CyclesPerSample) begin
        phase = 0;
        late = jitter ? int'($urandom_range(1)) : 0;
      end
    end
  endtask

  function void start();
    fork
      run();
    join_none
  endfunction

  // Model sample number of a run of observed samples, or -1 when it is not found exactly once
  function longint locate(sample_t i[$], sample_t q[$]);
    longint found = -1;
    int match_count = 0;
    for (int first = 0; first + i.size() <= log_i.size(); first++) begin
      bit match = 1;
      foreach (i[n]) begin
        if (log_i[first+n] != i[n] || log_q[first+n] != q[n]) begin
          match = 0;
          break;
        end
      end
      if (match) begin
        match_count++;
        found = log_first + longint'(first);
      end
    end
    return match_count == 1 ? found : -1;
  endfunction

  function void stop();
    running = 0;
  endfunction

  // Restart the sample sequence from model sample 0 on the four-cycle grid, for a repeated run
  function void rewind();
    sample_count = 0;
    strobe_count = 0;
    log_i.delete();
    log_q.delete();
    log_first = 0;
    oscillator_frequency_hz = 0.0;
    oscillator_phase_cycles = 0.0;
    for (int a = 0; a < 2; a++) begin
      history_i[a].delete();
      history_q[a].delete();
      history_gain[a].delete();
    end
    rewind_pending = 1;
  endfunction

  function void resume();
    running = 1;
  endfunction
endclass
