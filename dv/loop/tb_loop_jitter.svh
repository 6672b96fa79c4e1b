// Closed-loop jitter test with a correlator-domain model

localparam real DumpSeconds = 0.001;
localparam int unsigned IntervalMs = 20;
localparam real ProgrammedBandwidth = 10.0;
localparam real BandwidthTolerance = 0.01;
localparam real JitterLimitDb = 1.0;
localparam int unsigned SettleUpdates = 200;
localparam int unsigned JitterUpdates = 3_000;
localparam int unsigned ImpulseUpdates = 600;
localparam real ImpulseCycles = 0.1;
localparam channel_t JitterChannel = 6'd5;

// Correlator-domain state of the tracked channel
real true_phase;
real code_error;
longint unsigned nco_phase;
int unsigned code_word;
int unsigned pending_codes[$];
longint unsigned noise_state;
longint unsigned phase_log[longint unsigned];
real true_frequency;
real true_rate;
packet_t last_closed_packet;
real replica_phase;
int signed active_word;
// Written rates wait for their boundary, two of them at a time with 1 ms intervals
int signed pending_words[$];
longint unsigned pending_ms[$];
longint unsigned ms_index;
real previous_angle;
bit previous_valid;

// Noise from a seeded xorshift generator, so that two runs can see the same noise
function automatic real uniform();
  noise_state ^= noise_state << 13;
  noise_state ^= noise_state >> 7;
  noise_state ^= noise_state << 17;
  return (real'(noise_state >> 32) + 0.5) / 4294967296.0;
endfunction

function automatic real gaussian();
  real u1;
  real u2;
  u1 = uniform();
  u2 = uniform();
  return $sqrt(-2.0 * $ln(u1)) * $cos(TwoPi * u2);
endfunction

// Correlation function of the full-band front end, the reset fit of LoopCorrC0 to LoopCorrC2
// scaled to one at the peak
function automatic real correlation(real offset);
  real x;
  real value;
  x = offset < 0.0 ? -offset : offset;
  value = 1.0 - (0.19834407 * x + 1.4427154 * x * x) / 1.0086906;
  return value > 0.0 ? value : 0.0;
endfunction

localparam real CorrelatorScale = 10000.0;
localparam real KalmanSpacing = 0.5;

int signed early_sum[2];
int signed prompt_sum[2];
int signed late_sum[2];

function automatic int wrap16(real cycles);
  longint value;
  value = longint'($floor(cycles * 65536.0 + 0.5));
  value = ((value % 65536) + 65536) % 65536;
  return value >= 32768 ? int'(value - 65536) : int'(value);
endfunction

// One coherent interval: returns the mean true phase error and the prompt angle (cycles)
task automatic run_interval(real noise_sigma, output real mean_error, output real angle,
                            input int unsigned length_ms = IntervalMs);
  real sum_re;
  real sum_im;
  real error_sum;
  real replica_frequency;
  real advance;
  real phase_error;
  real frequency_error;
  real amplitude;
  real taps_re[3];
  real taps_im[3];
  real code_mean;
  real code_drift;
  sum_re = 0.0;
  sum_im = 0.0;
  error_sum = 0.0;
  taps_re = '{0.0, 0.0, 0.0};
  taps_im = '{0.0, 0.0, 0.0};
  for (int m = 0; m < length_ms; m++) begin
    while (pending_ms.size() > 0 && pending_ms[0] == ms_index) begin
      active_word = pending_words.pop_front();
      code_word = pending_codes.pop_front();
      void'(pending_ms.pop_front());
    end
    phase_log[ms_index] = nco_phase;
    replica_frequency = real'(active_word) * SampleRate / 4294967296.0;
    advance = real'(active_word) * real'(SamplesPerMs) / 4294967296.0;
    phase_error = (true_phase + true_frequency * DumpSeconds / 2.0 + true_rate * DumpSeconds * DumpSeconds / 6.0)
                  - (replica_phase + advance / 2.0);
    frequency_error = true_frequency - replica_frequency;
    amplitude = frequency_error == 0.0 ? 1.0
        : $sin(TwoPi / 2.0 * frequency_error * DumpSeconds) / (TwoPi / 2.0 * frequency_error * DumpSeconds);
    code_drift = ((true_frequency + true_rate * DumpSeconds / 2.0) / 115.0
                  - (real'(code_word) - 2147483648.0) * SampleRate / 4294967296.0) * DumpSeconds;
    code_mean = code_error + code_drift / 2.0;
    for (int t = 0; t < 3; t++) begin
      real gain;
      gain = amplitude * correlation(code_mean + real'(t - 1) * KalmanSpacing / 2.0);
      taps_re[t] += gain * $cos(TwoPi * phase_error) + noise_sigma * gaussian();
      taps_im[t] += gain * $sin(TwoPi * phase_error) + noise_sigma * gaussian();
    end
    error_sum += phase_error;
    true_phase += true_frequency * DumpSeconds + true_rate * DumpSeconds * DumpSeconds / 2.0;
    true_frequency += true_rate * DumpSeconds;
    replica_phase += advance;
    code_error += code_drift;
    nco_phase = (nco_phase + longint'(unsigned'(active_word)) * SamplesPerMs) % 64'h1_0000_0000;
    ms_index++;
  end
  sum_re = taps_re[1];
  sum_im = taps_im[1];
  early_sum = '{int'($rtoi(taps_re[0] * CorrelatorScale)), int'($rtoi(taps_im[0] * CorrelatorScale))};
  prompt_sum = '{int'($rtoi(taps_re[1] * CorrelatorScale)), int'($rtoi(taps_im[1] * CorrelatorScale))};
  late_sum = '{int'($rtoi(taps_re[2] * CorrelatorScale)), int'($rtoi(taps_im[2] * CorrelatorScale))};
  mean_error = error_sum / real'(length_ms);
  angle = $atan2(sum_im, sum_re) / TwoPi;
endtask

// Send the interval's packet and apply its rate at the boundary after the next dump
task automatic close_loop(real pll_cycles, real angle, input int unsigned length_ms = IntervalMs,
                          input bit previous_generation = 0);
  packet_t packet;
  rate_write_t write;
  int unsigned seen_before;
  packet = '0;
  packet.channel = JitterChannel;
  packet.generation = channels[JitterChannel].generation - generation_t'(previous_generation);
  packet.task_num = channels[JitterChannel].task_num;
  packet.epoch = epoch_t'(ms_index - 1);
  channels[JitterChannel].epoch = packet.epoch;
  packet.sample_time = ms_index * SamplesPerMs;
  packet.length_ms = 7'(length_ms);
  packet.disc_valid = '{pll: 1'b1, fll: previous_valid, dll: 1'b0};
  packet.pll_error = disc_t'(wrap16(pll_cycles));
  packet.fll_error = disc_t'(wrap16(angle - previous_angle));
  packet.early = '{re: early_sum[0], im: early_sum[1]};
  packet.prompt = '{re: prompt_sum[0], im: prompt_sum[1]};
  packet.late = '{re: late_sum[0], im: late_sum[1]};
  previous_angle = angle;
  previous_valid = 1;
  last_closed_packet = packet;
  seen_before = seen_rates.size();
  send_predicted(packet, 0, 0, 0);
  for (int guard = 0; guard < 1000 && seen_rates.size() == seen_before; guard++) @(negedge clk);
  if (seen_rates.size() == seen_before) begin
    fail("no rate write for the interval");
  end else begin
    write = seen_rates[seen_rates.size() - 1];
    pending_words.push_back(int'(write.carrier_freq));
    pending_codes.push_back(write.code_rate);
    pending_ms.push_back(ms_index + 1);
  end
endtask

task automatic reset_channel_model(real frequency);
  true_phase = 0.0;
  true_frequency = frequency;
  true_rate = 0.0;
  replica_phase = 0.0;
  active_word = 0;
  code_word = 32'h8000_0000;
  code_error = 0.0;
  nco_phase = 0;
  phase_log.delete();
  pending_words.delete();
  pending_codes.delete();
  pending_ms.delete();
  ms_index = 0;
  previous_angle = 0.0;
  previous_valid = 0;
endtask

// Start the tracked channel on a third-order PLL with the given gains
task automatic start_pll(real g1, real g2, real g3);
  word_t gains[11];
  foreach (gains[k]) gains[k] = '0;
  gains[3] = to_word(g1);
  gains[4] = to_word(g2);
  gains[5] = to_word(g3);
  gains[8] = to_word(1.0 / 115.0);
  start_task(JitterChannel, 2, gains, 0, 0);
endtask

// Measure the noise bandwidth from the engine's response to one discriminator impulse
task automatic measure_bandwidth(real g1, real g2, real g3, output real bandwidth);
  real mean_error;
  real angle;
  real sum;
  start_pll(g1, g2, g3);
  reset_channel_model(0.0);
  sum = 0.0;
  for (int k = 0; k < ImpulseUpdates; k++) begin
    run_interval(0.0, mean_error, angle);
    sum += (mean_error / ImpulseCycles) * (mean_error / ImpulseCycles);
    close_loop(angle + (k == 0 ? ImpulseCycles : 0.0), angle);
  end
  bandwidth = sum / (2.0 * DumpSeconds * IntervalMs);
endtask

task automatic measure_jitter(real cn0_db, output real measured, output real formula);
  real cn0;
  real sigma;
  real mean_error;
  real angle;
  real square_sum;
  real period;
  real disc_sum;
  int unsigned updates = JitterUpdates;

  // Take fewer updates on request, for a run that checks the path rather than the figure
  void'($value$plusargs("jitter_updates=%d", updates));
  disc_sum = 0.0;
  period = DumpSeconds * IntervalMs;
  cn0 = 10.0 ** (cn0_db / 10.0);
  sigma = $sqrt(1.0 / (2.0 * DumpSeconds * cn0));
  reset_channel_model(0.7);
  square_sum = 0.0;
  for (int k = 0; k < SettleUpdates + updates; k++) begin
    run_interval(sigma, mean_error, angle);
    if (k >= SettleUpdates) square_sum += (TwoPi * mean_error) * (TwoPi * mean_error);
    if (k >= SettleUpdates) disc_sum += (TwoPi * (angle - mean_error)) * (TwoPi * (angle - mean_error));
    close_loop(angle, angle);
    if (k % 500 == 0) $display("tb_loop: %0.0f dB-Hz, update %0d", cn0_db, k);
  end
  measured = square_sum / real'(updates);
  $display("tb_loop: discriminator noise %0.6f rad^2, expected %0.6f", disc_sum / real'(updates),
           1.0 / (2.0 * period * cn0));
  formula = ProgrammedBandwidth / cn0 * (1.0 + 1.0 / (2.0 * period * cn0));
endtask

task automatic run_jitter();
  real g1;
  real g2;
  real g3;
  real analog_g1;
  real analog_g2;
  real analog_g3;
  real bandwidth;
  real analog_bandwidth;
  real measured;
  real formula;
  real difference;
  real points[2];
  real period;
  period = DumpSeconds * IntervalMs;
  points = '{36.0, 31.0};
  event_ready_percent = 100;
  drop_percent = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
  end
  hardware_reset(5);

  // Gains of the programmed bandwidth, and the analog-derived ones for comparison
  design_pll(3, ProgrammedBandwidth, period, DumpSeconds, g1, g2, g3);
  pll_gains(3, ProgrammedBandwidth / 0.7845 * period, period, analog_g1, analog_g2, analog_g3);
  $display("tb_loop: gains G1 %0.6f Hz/cycle, G2 %0.6f Hz/cycle, G3 %0.6f Hz/s/cycle", g1, g2, g3);

  measure_bandwidth(analog_g1, analog_g2, analog_g3, analog_bandwidth);
  measure_bandwidth(g1, g2, g3, bandwidth);
  $display("FIGURE bandwidth: programmed %0.2f Hz, realized %0.3f Hz (analog-derived gains realize %0.2f Hz)",
           ProgrammedBandwidth, bandwidth, analog_bandwidth);
  if (bandwidth > ProgrammedBandwidth * (1.0 + BandwidthTolerance)
      || bandwidth < ProgrammedBandwidth * (1.0 - BandwidthTolerance)) begin
    fail("realized bandwidth differs from the programmed one");
  end

  run_pull_in();

  foreach (points[i]) begin
    real kalman_jitter;
    noise_state = {32'($urandom()), 32'($urandom())} | 64'd1;
    start_pll(g1, g2, g3);
    measure_jitter(points[i], measured, formula);
    difference = 10.0 * $log10(measured / formula);
    $display("FIGURE jitter: %0.0f dB-Hz, measured %0.3f deg, formula %0.3f deg, difference %0.2f dB (limit %0.1f dB)",
             points[i], $sqrt(measured) * 360.0 / TwoPi, $sqrt(formula) * 360.0 / TwoPi, difference,
             JitterLimitDb);
    if (difference > JitterLimitDb || difference < -JitterLimitDb) fail("jitter outside its limit");
    start_kalman(points[i]);
    measure_jitter(points[i], kalman_jitter, formula);
    $display("FIGURE jitter: %0.0f dB-Hz, Kalman filter %0.3f deg beside the PLL's %0.3f deg (reported, no limit)",
             points[i], $sqrt(kalman_jitter) * 360.0 / TwoPi, $sqrt(measured) * 360.0 / TwoPi);
  end

  run_switch(g1, g2, g3);
endtask

// Pull in a 100 Hz offset with the 1 ms FLL
localparam real PullInOffset = 100.0;
localparam real PullInBandwidth = 10.0;
localparam real PullInCn0Db = 45.0;
localparam int unsigned PullInUpdates = 600;
localparam real PullInLimitHz = 2.0;

task automatic run_pull_in();
  word_t gains[11];
  real scale;
  real mean_error;
  real angle;
  real sigma;
  real residual;
  foreach (gains[k]) gains[k] = '0;
  scale = PullInBandwidth / 0.53 * DumpSeconds;
  gains[1] = to_word(1.414 * scale);
  gains[2] = to_word(scale * scale / DumpSeconds);
  gains[8] = to_word(1.0 / 115.0);
  start_task(JitterChannel, 0, gains, 0, 0);
  reset_channel_model(PullInOffset);
  noise_state = {32'($urandom()), 32'($urandom())} | 64'd1;
  sigma = $sqrt(1.0 / (2.0 * DumpSeconds * 10.0 ** (PullInCn0Db / 10.0)));
  for (int k = 0; k < PullInUpdates; k++) begin
    run_interval(sigma, mean_error, angle, 1);
    close_loop(angle, angle, 1);
  end
  residual = true_frequency - real'(active_word) * SampleRate / 4294967296.0;
  $display("FIGURE pull-in: 1 ms FLL, %0.0f Hz offset, %0.3f Hz left after %0d updates (limit %0.1f Hz)",
           PullInOffset, residual, PullInUpdates, PullInLimitHz);
  if (residual > PullInLimitHz || residual < -PullInLimitHz) fail("FLL did not pull in");
endtask

// Kalman filter runs: noise terms for the C/N0, and the switch between the loops
localparam real KalmanRateNoise = 0.01;
localparam real KalmanSlope = 2.0 * (0.19834407 + 1.4427154 * KalmanSpacing) / 1.0086906;
localparam int unsigned SwitchUpdates = 200;
localparam real SwitchCn0Db = 36.0;
localparam real SlipLimitCycles = 0.25;

task automatic start_kalman(real cn0_db);
  word_t gains[11];
  real cn0;
  real period;
  real snr;
  period = DumpSeconds * IntervalMs;
  cn0 = 10.0 ** (cn0_db / 10.0);
  snr = 2.0 * period * cn0;
  kalman_words[0] = to_word(KalmanRateNoise);
  kalman_words[1] = to_word((1.0 + 1.0 / snr) / snr / (TwoPi * TwoPi));
  kalman_words[2] = to_word(1.0 / (period * cn0 * KalmanSlope * KalmanSlope));
  foreach (gains[k]) gains[k] = '0;
  gains[8] = to_word(1.0 / 115.0);
  start_task(JitterChannel, 3, gains, 0, 0);
endtask

// Track for a number of updates and return the largest true phase error seen
task automatic track(real sigma, int unsigned updates, inout real worst);
  real mean_error;
  real angle;
  for (int k = 0; k < updates; k++) begin
    run_interval(sigma, mean_error, angle);
    close_loop(angle, angle);
    if (mean_error > worst) worst = mean_error;
    if (-mean_error > worst) worst = -mean_error;
  end
endtask

// One switch run: plan 0 stays on the PLL, plan 1 goes PLL, Kalman, PLL and plan 2 PLL, Kalman.
// Returns the NCO phase at the boundaries where the first word after each switch applies.
task automatic switch_run(int plan, real g1, real g2, real g3, longint unsigned seed,
                          output longint unsigned phase[2], output longint unsigned boundary[2],
                          output real worst);
  word_t gains[11];
  real sigma;
  real cn0;
  real snr;
  real period;
  period = DumpSeconds * IntervalMs;
  cn0 = 10.0 ** (SwitchCn0Db / 10.0);
  snr = 2.0 * period * cn0;
  sigma = $sqrt(1.0 / (2.0 * DumpSeconds * cn0));
  start_pll(g1, g2, g3);
  reset_channel_model(0.7);
  noise_state = seed;
  worst = 0.0;
  foreach (gains[k]) gains[k] = '0;
  gains[3] = to_word(g1);
  gains[4] = to_word(g2);
  gains[5] = to_word(g3);
  gains[8] = to_word(1.0 / 115.0);
  kalman_words[0] = to_word(KalmanRateNoise);
  kalman_words[1] = to_word((1.0 + 1.0 / snr) / snr / (TwoPi * TwoPi));
  kalman_words[2] = to_word(1.0 / (period * cn0 * KalmanSlope * KalmanSlope));
  track(sigma, SwitchUpdates, worst);
  worst = 0.0;
  if (plan != 0) commit_loop(JitterChannel, 3, gains, 0);
  boundary[0] = ms_index + IntervalMs + 1;
  track(sigma, SwitchUpdates, worst);
  if (plan == 1) commit_loop(JitterChannel, 2, gains, 0);
  boundary[1] = ms_index + IntervalMs + 1;
  phase[0] = phase_log[boundary[0]];
  track(sigma, SwitchUpdates, worst);
  phase[1] = phase_log[boundary[1]];
endtask

task automatic run_switch(real g1, real g2, real g3);
  longint unsigned seed;
  longint unsigned phase[3][2];
  longint unsigned boundary[3][2];
  real worst[3];
  longint difference[2];
  seed = {32'($urandom()), 32'($urandom())} | 64'd1;
  random_stage_writes = 0;
  for (int plan = 0; plan < 3; plan++) begin
    switch_run(plan, g1, g2, g3, seed, phase[plan], boundary[plan], worst[plan]);
    $display("tb_loop: switch run %0d done, largest phase error %0.3f cycles after the first switch", plan,
             worst[plan]);
  end
  // PLL to Kalman against the PLL alone, Kalman to PLL against the Kalman alone
  difference[0] = longint'(phase[1][0]) - longint'(phase[0][0]);
  difference[1] = longint'(phase[1][1]) - longint'(phase[2][1]);
  foreach (difference[i]) begin
    if (difference[i] > 64'sh8000_0000) difference[i] -= 64'sh1_0000_0000;
    if (difference[i] < -64'sh8000_0000) difference[i] += 64'sh1_0000_0000;
  end
  $display("FIGURE switch: NCO phase across PLL to Kalman %0d LSB, across Kalman to PLL %0d LSB (limit 1 LSB)",
           difference[0], difference[1]);
  $display("FIGURE switch: largest phase error after the switches %0.3f cycles (PLL alone %0.3f, slip limit %0.2f)",
           worst[1], worst[0], SlipLimitCycles);
  if (difference[0] > 1 || difference[0] < -1 || difference[1] > 1 || difference[1] < -1) begin
    fail("NCO phase moved across a loop switch");
  end
  if (worst[1] > SlipLimitCycles) fail("phase error after a loop switch beyond the slip limit");
  // The Kalman filter must have taken over: its NCO phase later differs from the PLL run's
  if (phase[1][1] == phase[0][1] || phase[2][1] == phase[0][1]) fail("loop switch had no effect on the rates");
endtask
