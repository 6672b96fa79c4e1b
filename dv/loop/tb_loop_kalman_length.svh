// Kalman filter across changes of coherent length

localparam real LengthCn0Db = 45.0;
localparam real LengthDopplerRate = 20.0;
localparam real LengthStartHz = 3.0;
localparam int unsigned LengthShortUpdates = 400;
localparam int unsigned LengthLongUpdates = 150;
localparam int unsigned LengthSettleUpdates = 200;
localparam int unsigned LengthSkipChecks = 3;
// Initial Doppler and Doppler-rate variances that cover the start error and the dynamics
localparam real LengthInitDoppler = 25.0;
localparam real LengthInitRate = 1000.0;
localparam real LengthCodeLimit = 0.125;
localparam real LengthLockThreshold = 0.8;
localparam int unsigned LengthLockShift = 3;
localparam real LengthL5Hz = 1176.45e6;
localparam real LengthPi = 3.141592653589793;
// Agreement of the float64 step with the engine's binary32 step, absolute (Hz, chips/s, cycles) and
// relative. The rates divide the phase by T, so 1 ms steps amplify the binary32 rounding of the state.
localparam real LengthRateTolerance = 2.0e-4;
localparam real LengthPhaseTolerance = 2.0e-6;
localparam real LengthRelativeTolerance = 1.0e-5;

// Carrier and code Doppler written by the filter, from the millisecond they apply
typedef struct {
  real from_ms;
  real carrier;
  real code;
} length_rate_t;

length_rate_t length_rates[$];
real length_worst_difference;

function automatic real length_real(word_t word);
  return to_real(word);
endfunction

// Replica advance over a span in ms, from the written rates, in cycles and chips
function automatic void length_replica(real from_ms, real to_ms, output real carrier, output real code);
  carrier = 0.0;
  code = 0.0;
  foreach (length_rates[i]) begin
    real start;
    real stop;
    start = length_rates[i].from_ms > from_ms ? length_rates[i].from_ms : from_ms;
    stop = i + 1 < length_rates.size() ? length_rates[i+1].from_ms : to_ms;
    if (stop > to_ms) stop = to_ms;
    if (stop > start) begin
      carrier += length_rates[i].carrier * (stop - start) * 1.0e-3;
      code += length_rates[i].code * (stop - start) * 1.0e-3;
    end
  end
endfunction

// One Kalman step in float64 from the filter equations, on the state words before the step.
// Returns the new carrier and code Doppler (Hz, chips/s) and the updated phase and Doppler.
task automatic length_float_step(word_t words[32], slot_t slot, packet_t packet, int spacing_sixteenths,
                                 real last_ms, real end_ms, int unsigned next_ms, output real carrier,
                                 output real code, output real phase, output real doppler);
  real x[4];
  real p[4][4];
  real f[4][4];
  real q[4][4];
  real fp[4][4];
  real pm[4][4];
  real k[4];
  real column[4];
  real a;
  real t;
  real next_t;
  real span;
  real white;
  real walk;
  real qa;
  real replica_carrier;
  real replica_code;
  real innovation;
  real s1;
  real s2;
  real num;
  real den;
  real beta;
  real spacing;
  real gain;
  real shrink;
  real ds;
  real lead_carrier;
  real lead_code;
  real error_phase;
  real error_code;
  real advance;
  real mean_doppler;
  int index[4][4];
  index = '{'{7, 8, 9, 10}, '{8, 11, 12, 13}, '{9, 12, 14, 15}, '{10, 13, 15, 16}};

  // State, covariance and parameters
  for (int i = 0; i < 4; i++) begin
    x[i] = length_real(words[3+i]);
    for (int j = 0; j < 4; j++) p[i][j] = length_real(words[index[i][j]]);
  end
  a = length_real(slot[8]);
  qa = length_real(slot[11]);
  t = real'(packet.length_ms) * 1.0e-3;
  next_t = real'(next_ms) * 1.0e-3;
  span = (end_ms - t * 1.0e3 / 2.0 - last_ms) * 1.0e-3;

  // Transition and process noise over the span between the two interval middles
  f = '{'{1.0, 0.0, a * span, a * span * span / 2.0}, '{0.0, 1.0, span, span * span / 2.0},
        '{0.0, 0.0, 1.0, span}, '{0.0, 0.0, 0.0, 1.0}};
  white = length_real(globals[0]) / 2.0 * LengthL5Hz * LengthL5Hz;
  walk = 2.0 * LengthPi * LengthPi * length_real(globals[1]) * LengthL5Hz * LengthL5Hz;
  q[1][1] = white * span + walk * span ** 3 / 3.0 + qa * span ** 5 / 20.0;
  q[1][2] = walk * span ** 2 / 2.0 + qa * span ** 4 / 8.0;
  q[1][3] = qa * span ** 3 / 6.0;
  q[2][2] = walk * span + qa * span ** 3 / 3.0;
  q[2][3] = qa * span ** 2 / 2.0;
  q[3][3] = qa * span;
  q[2][1] = q[1][2];
  q[3][1] = q[1][3];
  q[3][2] = q[2][3];
  for (int j = 1; j < 4; j++) begin
    q[0][j] = a * q[1][j];
    q[j][0] = q[0][j];
  end
  q[0][0] = a * q[0][1];

  // Prediction, with the replica's advance over the span taken off both errors
  length_replica(last_ms, end_ms - t * 1.0e3 / 2.0, replica_carrier, replica_code);
  advance = span * x[2] + span * span / 2.0 * x[3];
  x[1] = x[1] + advance - replica_carrier;
  x[0] = x[0] + a * advance - replica_code;
  x[2] = x[2] + span * x[3];
  for (int i = 0; i < 4; i++) begin
    for (int j = 0; j < 4; j++) begin
      fp[i][j] = 0.0;
      for (int m = 0; m < 4; m++) fp[i][j] += f[i][m] * p[m][j];
    end
  end
  for (int i = 0; i < 4; i++) begin
    for (int j = 0; j < 4; j++) begin
      pm[i][j] = q[i][j];
      for (int m = 0; m < 4; m++) pm[i][j] += fp[i][m] * f[j][m];
    end
  end

  // Phase measurement
  s1 = pm[1][1] + length_real(slot[12]);
  innovation = real'(packet.pll_error) / 65536.0 - x[1];
  for (int i = 0; i < 4; i++) k[i] = pm[i][1] / s1;
  for (int i = 0; i < 4; i++) x[i] += k[i] * innovation;
  for (int i = 0; i < 4; i++) column[i] = pm[i][1];
  for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) pm[i][j] -= k[i] * column[j];

  // Code measurement on the correlation polynomial
  spacing = real'(spacing_sixteenths) / 16.0;
  num = length_real(globals[2]) * (real'(packet.early.re - packet.late.re) * real'(packet.prompt.re)
                                   + real'(packet.early.im - packet.late.im) * real'(packet.prompt.im));
  den = real'(packet.prompt.re) * real'(packet.prompt.re) + real'(packet.prompt.im) * real'(packet.prompt.im)
        + 1.0;
  beta = -2.0 * (length_real(globals[3]) + length_real(globals[4]) * spacing);
  s2 = pm[0][0] + length_real(slot[13]);
  gain = (num - beta * x[0] * den) / (beta * den * s2);
  shrink = beta * den / (beta * den * s2);
  for (int i = 0; i < 4; i++) column[i] = pm[i][0];
  for (int i = 0; i < 4; i++) x[i] += column[i] * gain;
  for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) pm[i][j] -= column[i] * column[j] * shrink;

  // Rates that remove the errors predicted to where they apply over the interval that follows
  ds = t / 2.0 + 1.0e-3;
  length_replica(end_ms - t * 1.0e3 / 2.0, end_ms + 1.0, lead_carrier, lead_code);
  advance = x[2] * ds + x[3] * ds * ds / 2.0;
  error_phase = x[1] + advance - lead_carrier;
  error_code = x[0] + a * advance - lead_code;
  mean_doppler = x[2] + x[3] * (ds + next_t / 2.0);
  carrier = mean_doppler + error_phase / next_t;
  code = a * mean_doppler + error_code / next_t;
  phase = x[1];
  doppler = x[2];
endtask

// Measurement noise words for an interval length at the test's C/N0
function automatic void length_kalman_words(int unsigned length_ms);
  real cn0;
  real period;
  real snr;
  period = DumpSeconds * real'(length_ms);
  cn0 = 10.0 ** (LengthCn0Db / 10.0);
  snr = 2.0 * period * cn0;
  kalman_words[0] = to_word(KalmanRateNoise);
  kalman_words[1] = to_word((1.0 + 1.0 / snr) / snr / (TwoPi * TwoPi));
  kalman_words[2] = to_word(1.0 / (period * cn0 * KalmanSlope * KalmanSlope));
endfunction

// Compare one float64 value with the engine's binary32 one
function automatic void length_compare(string name, real expected, real seen, real absolute,
                                       int unsigned update);
  real difference;
  real limit;
  difference = expected - seen;
  if (difference < 0.0) difference = -difference;
  limit = absolute + LengthRelativeTolerance * (expected < 0.0 ? -expected : expected);
  if (difference / limit > length_worst_difference) length_worst_difference = difference / limit;
  if (difference > limit) begin
    fail($sformatf("update %0d: %s %0.6f from the engine, %0.6f from the float64 filter", update, name, seen,
                   expected));
  end
endfunction

// Commit the next segment's length and measurement noise, and switch before the last packet of the
// old length. The change to 20 ms goes through the host's integration word, the change back to 1 ms
// through the stage word's pilot override, so both sources of the length are used.
task automatic length_commit(word_t gains[11], int unsigned length_ms);
  generation_t generation;
  logic slot;
  wait_channel(JitterChannel);
  generation = channels[JitterChannel].generation + 1'b1;
  slot = generation[0];
  cfg_send(CfgCopy, JitterChannel, slot, '0, '0);
  length_kalman_words(length_ms);
  program_loop(JitterChannel, slot, 3, gains, 0);
  if (length_ms > 1) begin
    cfg_send(CfgWrite, JitterChannel, slot, PageIntegCtrl,
             (32'(CombinePilot) << CombineLsb) | (32'(length_ms) << PilotMsLsb) | 32'd1);
  end else begin
    cfg_send(CfgWrite, JitterChannel, slot, PageSeqStage, (32'(length_ms) << StagePilotMsLsb) | 32'(StageTrack));
  end
  channels[JitterChannel].generation = generation;
  switch_channel(JitterChannel, generation, channels[JitterChannel].task_num, 0);
endtask

task automatic run_kalman_length();
  word_t gains[11];
  int unsigned plan[3];
  int unsigned lengths[3];
  real sigma;
  real cn0;
  real mean_error;
  real angle;
  real worst_phase[3];
  real change_phase[3];
  real worst_code[3];
  real lowest_lock[3];
  real lock;
  real last_middle;
  int unsigned update;
  int unsigned checks;
  logic [31:0] value;
  bit error;
  event_ready_percent = 100;
  drop_percent = 0;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
  end
  hardware_reset(5);
  globals[7] = to_word(LengthInitDoppler);
  globals[8] = to_word(LengthInitRate);
  for (int k = 7; k < 9; k++) begin
    csr_access(1, 10'(int'(LoopClockH0) + 4 * k), globals[k], value, error);
    if (error) fail("write to a Kalman parameter refused");
  end
  cn0 = 10.0 ** (LengthCn0Db / 10.0);
  sigma = $sqrt(1.0 / (2.0 * DumpSeconds * cn0));
  noise_state = {32'($urandom()), 32'($urandom())} | 64'd1;
  lengths = '{1, 20, 1};
  plan = '{LengthShortUpdates, LengthLongUpdates, LengthShortUpdates};

  // Start on the Kalman filter at 1 ms
  foreach (gains[k]) gains[k] = '0;
  gains[8] = to_word(1.0 / 115.0);
  length_kalman_words(1);
  start_task(JitterChannel, 3, gains, 0, 0);
  reset_channel_model(LengthStartHz);
  true_rate = LengthDopplerRate;
  length_rates.delete();
  length_rates.push_back('{from_ms: -1.0e9, carrier: 0.0, code: 0.0});
  length_worst_difference = 0.0;
  lock = 0.0;
  last_middle = 0.0;
  update = 0;
  checks = 0;

  foreach (plan[segment]) begin
    worst_phase[segment] = 0.0;
    worst_code[segment] = 0.0;
    lowest_lock[segment] = 1.0;
    change_phase[segment] = 0.0;
    for (int n = 0; n < int'(plan[segment]); n++) begin
      word_t words_prior[32];
      real expected_carrier;
      real expected_code;
      real expected_phase;
      real expected_doppler;
      real ratio;
      real power;
      packet_t packet;
      logic slot;
      bit change;
      int unsigned next_ms;
      run_interval(sigma, mean_error, angle, lengths[segment]);

      // Phase lock detector of the integration unit on the prompt sum
      power = real'(prompt_sum[0]) * real'(prompt_sum[0]) + real'(prompt_sum[1]) * real'(prompt_sum[1]);
      ratio = power == 0.0 ? 0.0
          : (real'(prompt_sum[0]) * real'(prompt_sum[0]) - real'(prompt_sum[1]) * real'(prompt_sum[1])) / power;
      lock = lock + (ratio - lock) / real'(1 << LengthLockShift);

      // The last interval of a segment is sent after the switch to the next length
      words_prior = channels[JitterChannel].words;
      change = segment + 1 < $size(plan) && n + 1 == int'(plan[segment]);
      next_ms = change ? lengths[segment+1] : lengths[segment];
      if (change) length_commit(gains, next_ms);
      slot = channels[JitterChannel].generation[0] ^ change;
      close_loop(angle, angle, lengths[segment], change);

      // Independent float64 step once the filter has written its own rates over a whole span
      if (update >= LengthSkipChecks) begin
        length_float_step(words_prior, channels[JitterChannel].slots[slot], last_closed_packet, channels[JitterChannel].spacing[slot],
                          last_middle, real'(ms_index), next_ms, expected_carrier, expected_code, expected_phase,
                          expected_doppler);
        length_compare("carrier Doppler", expected_carrier, length_real(channels[JitterChannel].words[17]),
                       LengthRateTolerance, update);
        length_compare("code Doppler", expected_code, length_real(channels[JitterChannel].words[20]),
                       LengthRateTolerance, update);
        length_compare("Doppler", expected_doppler, length_real(channels[JitterChannel].words[5]),
                       LengthRateTolerance, update);
        length_compare("phase", expected_phase, length_real(channels[JitterChannel].words[4]),
                       LengthPhaseTolerance, update);
        checks++;
      end
      last_middle = real'(ms_index) - real'(lengths[segment]) / 2.0;
      length_rates.push_back('{from_ms: real'(ms_index + 1),
                               carrier: length_real(channels[JitterChannel].words[17]),
                               code: length_real(channels[JitterChannel].words[20])});

      if (trace) begin
        $display("trace update %0d: %0d ms, phase error %0.4f, angle %0.4f, lock %0.3f, rate %0.3f Hz, f %0.3f, r %0.3f, phi %0.4f",
                 update, lengths[segment], mean_error, angle, lock, length_real(channels[JitterChannel].words[17]),
                 length_real(channels[JitterChannel].words[5]), length_real(channels[JitterChannel].words[6]),
                 length_real(channels[JitterChannel].words[4]));
      end

      // Phase error, code error and lock once the first segment has settled
      if (segment > 0 || n >= int'(LengthSettleUpdates)) begin
        if ((mean_error < 0.0 ? -mean_error : mean_error) > worst_phase[segment]) begin
          worst_phase[segment] = mean_error < 0.0 ? -mean_error : mean_error;
        end
        if ((code_error < 0.0 ? -code_error : code_error) > worst_code[segment]) begin
          worst_code[segment] = code_error < 0.0 ? -code_error : code_error;
        end
        if (lock < lowest_lock[segment]) lowest_lock[segment] = lock;
      end
      if (segment > 0 && n < 2 && (mean_error < 0.0 ? -mean_error : mean_error) > change_phase[segment]) begin
        change_phase[segment] = mean_error < 0.0 ? -mean_error : mean_error;
      end
      update++;
    end
    $display("tb_loop: %0d ms segment done after %0d updates, largest phase error %0.4f cycle, code error %0.4f chip, lowest lock %0.3f",
             lengths[segment], update, worst_phase[segment], worst_code[segment], lowest_lock[segment]);
  end

  foreach (plan[segment]) begin
    $display("FIGURE kalman_length: %0d ms segment, largest phase error %0.4f cycle (limit %0.2f), code error %0.4f chip (limit %0.3f), lowest phase lock %0.3f (threshold %0.1f)",
             lengths[segment], worst_phase[segment], SlipLimitCycles, worst_code[segment], LengthCodeLimit,
             lowest_lock[segment], LengthLockThreshold);
    if (worst_phase[segment] > SlipLimitCycles) fail("phase error beyond its limit across a change of length");
    if (worst_code[segment] > LengthCodeLimit) fail("code error beyond its limit across a change of length");
    if (lowest_lock[segment] < LengthLockThreshold) fail("phase lock lost across a change of length");
  end
  for (int segment = 1; segment < 3; segment++) begin
    $display("FIGURE kalman_length: change from %0d ms to %0d ms, largest phase error in the first two intervals %0.4f cycle",
             lengths[segment-1], lengths[segment], change_phase[segment]);
  end
  $display("FIGURE kalman_length: %0d steps against the float64 filter, largest difference %0.3f of its tolerance",
           checks, length_worst_difference);
  if (checks == 0) fail("no step checked against the float64 filter");
endtask
