// Handoff test: reference match, epoch start, error against the true signal, backpressure, faults and reset

localparam real ChipRate = 10.23e6;
localparam real CarrierToCode = 115.0;
localparam real CodeBudgetChips = 0.25;
localparam real DopplerBudgetHz = 25.0;
localparam real CoherentSeconds = 1.0e-3;

task automatic send_handoff(handoff_request_t request);
  @(negedge clk);
  handoff_requests.valid = 1'b1;
  handoff_requests.payload = request;
  @(posedge clk);
  while (!handoff_requests.ready) @(posedge clk);
  handoff_sent.push_back(request);
  @(negedge clk);
  handoff_requests.valid = 1'b0;
endtask

task automatic wait_handoffs_done();
  int unsigned guard;
  guard = 0;
  while (handoff_sent.size() != 0 && guard < 100_000) begin
    @(posedge clk);
    guard++;
  end
  if (handoff_sent.size() != 0) fail("handoff answers missing");
endtask

function automatic real sinc(real x);
  if (x == 0.0) return 1.0;
  return $sin(3.141592653589793 * x) / (3.141592653589793 * x);
endfunction

function automatic logic [31:0] model_power(real amplitude, real scale);
  real value;
  value = scale * amplitude * amplitude;
  if (value > 4.0e9) value = 4.0e9;
  return 32'(longint'(value));
endfunction

function automatic real triangle(real offset);
  return offset >= 1.0 || offset <= -1.0 ? 0.0 : 1.0 - (offset < 0.0 ? -offset : offset);
endfunction

// Build an acquisition result of a signal at code phase phase_chips and Doppler doppler_hz. The
// search peaks where a snapshot sample is centred mid-chip on chip 0, and snapshot sample m is
// centred on the chip 0.75 before the one at receiver time snapshot + 2m.
function automatic handoff_request_t model_request(real phase_chips, real bin_hz, real doppler_hz,
                                                   longint unsigned snapshot,
                                                   longint unsigned elapsed, real scale);
  handoff_request_t request;
  int lag;
  real peak_sample;
  real offset;
  real frequency[3];
  request = '0;
  request.channel = channel_t'($urandom_range(NumChannels - 1));
  request.task_num = task_num_t'($urandom());
  request.start_time = snapshot + elapsed;
  request.result.named_channel = 1'b1;
  request.result.snapshot_time = snapshot;
  peak_sample = real'(CodeLength) - phase_chips + 1.25;
  peak_sample = peak_sample - real'(CodeLength) * $floor(peak_sample / real'(CodeLength));
  lag = int'($floor(peak_sample + 0.5));
  offset = peak_sample - real'(lag);
  lag = lag % int'(CodeLength);
  request.result.lag = LagWidth'(lag);
  request.result.carrier_freq = 32'(longint'($floor(bin_hz * 4294967296.0 / SampleRate + 0.5)));
  for (int k = 0; k < 3; k++) begin
    frequency[k] = sinc((doppler_hz - bin_hz - 250.0 * real'(k - 1)) * CoherentSeconds);
  end
  request.result.peak_power = model_power(triangle(offset) * frequency[1], scale);
  request.result.early_power = model_power(triangle(-1.0 - offset) * frequency[1], scale);
  request.result.late_power = model_power(triangle(1.0 - offset) * frequency[1], scale);
  request.result.below_power = model_power(triangle(offset) * frequency[0], scale);
  request.result.above_power = model_power(triangle(offset) * frequency[2], scale);
  request.result.floor_power = 32'd1000;
  return request;
endfunction

task automatic run_handoff();
  int unsigned cases;
  real worst_code;
  real worst_doppler;
  real worst_code_240;
  real worst_advance;
  cases = 400;
  void'($value$plusargs("rounds=%d", cases));
  void'($value$plusargs("handoff_ready_percent=%d", handoff_ready_percent));
  hardware_reset(5);
  worst_code = 0.0;
  worst_doppler = 0.0;
  worst_code_240 = 0.0;
  worst_advance = 0.0;

  // Random cases against the true signal
  $display("tb_loop: %0d random handoffs, result ready %0d %%", cases, handoff_ready_percent);
  for (int i = 0; i < cases; i++) begin
    handoff_request_t request;
    handoff_result_t answer;
    real phase, bin, doppler, start_phase, code_error, doppler_error, chips_per_sample;
    longint unsigned snapshot, elapsed, advance;
    phase = real'($urandom_range(CodeLength * 1000 - 1)) / 1000.0;
    bin = 500.0 * real'(int'($urandom_range(20)) - 10);

    // Put some starts within the Doppler drift of an epoch, so that the chips left wrap both ways
    if (i % 50 == 7 || i % 50 == 9) begin
      phase = real'($urandom_range(400)) / 1000.0 + (i % 50 == 7 ? 10229.0 : 0.0);
      bin = i % 50 == 7 ? 5000.0 : -5000.0;
    end
    case (i % 4)
      0: doppler = bin + 240.0;
      1: doppler = bin - 240.0;
      default: doppler = bin + real'($urandom_range(5000)) / 10.0 - 250.0;
    endcase
    snapshot = {32'($urandom()), 32'($urandom())} >> 2;
    elapsed = (i % 5 == 0) ? 64'd12_276_000 - 64'($urandom_range(3)) : 64'($urandom_range(12_276_000, 1));
    if (i % 50 == 7 || i % 50 == 9) elapsed = 64'd12_255_541;
    request = model_request(phase, bin, doppler, snapshot, elapsed,
                            real'($urandom_range(4000, 10)) * 1.0e5);
    answer = handoff_reference(request);
    send_handoff(request);

    // Check the epoch start of the reference answer, then its error against the truth at S
    chips_per_sample = (ChipRate + doppler / CarrierToCode) / SampleRate;
    advance = answer.start_time - request.start_time;
    if (answer.fault) fail("handoff of a valid result answered with a fault");
    if (answer.code_chip != '0) fail($sformatf("handoff start at chip %0d", answer.code_chip));
    if (real'(answer.code_fraction) / 4294967296.0 >= 0.5) begin
      fail($sformatf("handoff fraction %0.6f chip past one sample", real'(answer.code_fraction) / 4294967296.0));
    end
    if (answer.start_time < request.start_time
        || real'(advance) > real'(CodeLength) / chips_per_sample + 1.0) begin
      fail($sformatf("handoff start %0d samples after the request", advance));
    end
    if (real'(advance) > worst_advance) worst_advance = real'(advance);
    start_phase = phase + real'(elapsed + advance) * chips_per_sample;
    start_phase = start_phase - real'(CodeLength) * $floor(start_phase / real'(CodeLength));
    code_error = real'(answer.code_fraction) / 4294967296.0 - start_phase;
    if (code_error > real'(CodeLength) / 2.0) code_error -= real'(CodeLength);
    if (code_error < -real'(CodeLength) / 2.0) code_error += real'(CodeLength);
    doppler_error = real'(signed'(answer.carrier_freq)) * SampleRate / 4294967296.0 - doppler;
    if ((code_error < 0 ? -code_error : code_error) > worst_code) begin
      worst_code = code_error < 0 ? -code_error : code_error;
    end
    if ((doppler_error < 0 ? -doppler_error : doppler_error) > worst_doppler) begin
      worst_doppler = doppler_error < 0 ? -doppler_error : doppler_error;
    end
    if (i % 4 < 2 && (code_error < 0 ? -code_error : code_error) > worst_code_240) begin
      worst_code_240 = code_error < 0 ? -code_error : code_error;
    end
  end
  wait_handoffs_done();
  $display("FIGURE handoff_code_error_chips %0.4f budget %0.2f", worst_code, CodeBudgetChips);
  $display("FIGURE handoff_code_error_240hz_chips %0.4f", worst_code_240);
  $display("FIGURE handoff_start_advance_samples %0.0f", worst_advance);
  $display("FIGURE handoff_doppler_error_hz %0.3f budget %0.1f", worst_doppler, DopplerBudgetHz);
  if (worst_code > CodeBudgetChips) fail("handoff code error over its budget");
  if (worst_doppler > DopplerBudgetHz) fail("handoff Doppler error over its budget");

  // Anchor result of the sequencer document, whose epoch is at its snapshot time
  begin
    handoff_request_t request;
    handoff_result_t answer;
    real chips_per_sample, start_phase, code_error;
    request = model_request(0.0, 1500.0, 1500.0, 64'd1_000_000, 64'd511_500, 1.0e6);
    request.result.lag = LagWidth'(1);
    request.result.peak_power = 32'd6;
    request.result.early_power = 32'd0;
    request.result.late_power = 32'd2;
    request.result.below_power = 32'd1;
    request.result.above_power = 32'd1;
    answer = handoff_reference(request);
    chips_per_sample = (ChipRate + 1500.0 / CarrierToCode) / SampleRate;
    start_phase = real'(answer.start_time - request.result.snapshot_time) * chips_per_sample;
    start_phase = start_phase - real'(CodeLength) * $floor(start_phase / real'(CodeLength) + 0.5);
    code_error = real'(answer.code_fraction) / 4294967296.0 - start_phase;
    $display("tb_loop: anchor handoff %0.4f chip from its epoch", code_error);
    if ((code_error < 0 ? -code_error : code_error) > 0.001) fail("anchor handoff off its epoch");
    send_handoff(request);
  end

  // Faults: a start at or before the snapshot, a span of 2^24 samples, a lag past the code, a clamp
  $display("tb_loop: handoff fault cases");
  begin
    handoff_request_t request;
    int unsigned faults_before;
    wait_handoffs_done();
    faults_before = handoff_faults;
    request = model_request(100.0, 0.0, 0.0, 64'd5_000_000, 64'd0, 1.0e8);
    send_handoff(request);
    request.start_time = request.result.snapshot_time - 64'd1;
    send_handoff(request);
    request.start_time = request.result.snapshot_time + (64'd1 << 24);
    send_handoff(request);
    request = model_request(100.0, 0.0, 0.0, 64'd5_000_000, 64'd1000, 1.0e8);
    request.result.lag = LagWidth'(CodeLength);
    send_handoff(request);
    request = model_request(100.0, 0.0, 0.0, 64'd5_000_000, 64'd16_000_000, 1.0e8);
    request.result.carrier_freq = 32'h7FFF_FFFF;
    send_handoff(request);
    request = model_request(100.0, 0.0, 0.0, 64'd5_000_000, 64'd1000, 1.0e8);
    request.result.peak_power = 32'd0;
    request.result.early_power = 32'hFFFF_FFFF;
    request.result.late_power = 32'd0;
    send_handoff(request);
    wait_handoffs_done();
    $display("tb_loop: %0d of 6 cases answered with fault (the peak below its neighbour is no fault)",
             handoff_faults - faults_before);
    if (handoff_faults - faults_before != 5) fail("fault cases not answered with fault");
  end

  // Reset in the middle of a job, then a clean handoff
  $display("tb_loop: reset during a handoff");
  begin
    handoff_request_t request;
    request = model_request(2000.5, 0.0, 120.0, 64'd9_000_000, 64'd6_000_000, 1.0e8);
    handoff_check = 0;
    send_handoff(request);
    repeat (30) @(posedge clk);
    hardware_reset(3);
    handoff_sent.delete();
    if (handoff_results.valid) fail("handoff answer valid after reset");
    handoff_check = 1;
    send_handoff(request);
    wait_handoffs_done();
  end
  $display("tb_loop: %0d handoff answers, %0d with fault", handoff_answers, handoff_faults);
  $display("FIGURE handoff job %0d cycles from its start to its end", max_handoff_cycles);
endtask
