// Acquisition engine and snapshot memory testbench

module tb_acq_bench #(
    parameter int unsigned FftLog2 = 8,
    parameter int unsigned CodeLength = 100,
    parameter int unsigned Samples = 1100,
    parameter int unsigned WriteDepth = 128
);
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import acq_ref_pkg::*;

  localparam int unsigned NumAntennas = 2;
  localparam int unsigned Points = 2 ** FftLog2;
  localparam int unsigned AirWords = 1 << 18;
  localparam int unsigned MaxSatellites = 2;
  localparam logic [39:0] ExportBase = 40'h12_3456_7000;
  localparam string Relative = "00001001100101111011";

  typedef enum int {
    WindowAcqUnit,
    WindowSnapshotUnit
  } window_e;

  // Clock, reset and settings
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 5_000_000;
  string test_name = "search";
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned ready_percent = 70;
  int unsigned blank_permille = 0;
  real noise_sigma = 2.0;

  always #5 clk = !clk;

  always_comb chp_ram_check_pkg::hardware_reset = rst;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_cycles) begin
      $display("ERROR watchdog: %0d cycles", watchdog_cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Units under test
  chp_sample_if #(.NumAntennas(NumAntennas)) samples ();
  chp_time_if time_bus ();
  chp_snapshot_if snapshot_port ();
  chp_export_if export_port ();
  chp_csr_if acq_csr ();
  chp_csr_if snapshot_csr ();
  chp_stream_if #(.payload_t(acq_request_t)) requests ();
  chp_stream_if #(.payload_t(channel_t)) cancels ();
  chp_stream_if #(.payload_t(acq_result_t)) results ();
  chp_record_if records ();

  chp_snapshot #(
      .NumAntennas(NumAntennas),
      .Samples(Samples)
  ) snapshot (
      .clk(clk),
      .rst(rst),
      .samples(samples),
      .time_bus(time_bus),
      .acq(snapshot_port),
      .export_port(export_port),
      .csr(snapshot_csr)
  );

  chp_acq #(
      .FftLog2(FftLog2),
      .CodeLength(CodeLength),
      .WriteDepth(WriteDepth)
  ) acq (
      .clk(clk),
      .rst(rst),
      .snapshot(snapshot_port),
      .acq_requests(requests),
      .acq_cancels(cancels),
      .acq_results(results),
      .records(records),
      .csr(acq_csr)
  );

  // Count the cycles in which the source holds a sample for want of write credit
  longint unsigned credit_waits = 0;

  always @(posedge clk) begin
    if (!rst && acq.source.active && !acq.source.issue) credit_waits++;
  end

  // Air: satellites, noise and pulses, decimated samples kept by index
  typedef struct {
    bit active;
    real amplitude;
    int frequency;
    int unsigned code_phase;
    bit sign_flips;
  } satellite_t;

  satellite_t satellites[MaxSatellites];
  bit code_i[];
  bit code_q[];
  logic [7:0] air[NumAntennas][AirWords];
  logic air_blank[AirWords];
  longint unsigned tick_index = 0;
  longint unsigned decimated_index = 0;

  function automatic real gaussian();
    real u1 = (real'($urandom_range(1, 1_000_000))) / 1_000_001.0;
    real u2 = (real'($urandom_range(0, 1_000_000))) / 1_000_001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic logic [3:0] quantize(real value);
    int level = value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    if (level > 7) level = 7;
    if (level < -8) level = -8;
    return 4'(level);
  endfunction

  // Decimated sample k of the air, antenna 0 carries the satellites
  function automatic logic [7:0] air_sample(longint unsigned k, int antenna);
    real re = noise_sigma * gaussian();
    real im = noise_sigma * gaussian();
    if (antenna == 0) begin
      foreach (satellites[s]) begin
        if (satellites[s].active) begin
          longint chips = longint'(k) - longint'(satellites[s].code_phase);
          longint period = chips >= 0 ? chips / CodeLength : (chips - CodeLength + 1) / CodeLength;
          int unsigned chip = int'(chips - period * CodeLength);
          real data_sign = satellites[s].sign_flips && Relative[int'(((period % 20) + 20) % 20)] == "1"
                           ? -1.0 : 1.0;
          real ci = code_i[chip] ? -1.0 : 1.0;
          real cq = code_q[chip] ? -1.0 : 1.0;
          real angle = 2.0 * Pi * (2.0 * real'(satellites[s].frequency) / 4294967296.0) * real'(k);
          real base_re = satellites[s].amplitude * data_sign * ci;
          real base_im = satellites[s].amplitude * cq;
          re += base_re * $cos(angle) - base_im * $sin(angle);
          im += base_re * $sin(angle) + base_im * $cos(angle);
        end
      end
    end
    return {quantize(im), quantize(re)};
  endfunction

  // Drive a tick every fourth cycle and the decimated stream after every second tick
  int unsigned phase_count = 0;

  always @(posedge clk) begin
    samples.tick <= 1'b0;
    samples.decimated_valid <= 1'b0;
    if (!rst) begin
      phase_count <= phase_count == 3 ? 0 : phase_count + 1;
      if (phase_count == 0) begin
        samples.tick <= 1'b1;
        time_bus.sample_index <= tick_index;
        samples.i <= '0;
        samples.q <= '0;
        tick_index <= tick_index + 1;
      end
      if (phase_count == 1 && tick_index % 2 == 0) begin
        logic [7:0] word[NumAntennas];
        logic blank = $urandom_range(0, 999) < blank_permille;
        for (int a = 0; a < NumAntennas; a++) begin
          word[a] = air_sample(decimated_index, a);
          air[a][decimated_index%AirWords] = word[a];
          samples.decimated_i[a] <= word[a][3:0];
          samples.decimated_q[a] <= word[a][7:4];
        end
        air_blank[decimated_index%AirWords] = blank;
        samples.decimated_blank <= {1'b0, blank};
        samples.decimated_valid <= 1'b1;
        decimated_index <= decimated_index + 1;
      end
    end
  end

  assign time_bus.epoch = 1'b0;
  assign time_bus.ms_tick = 1'b0;

  // Register windows
  task automatic access(input window_e window, input bit write, input logic [9:0] offset,
                        input logic [31:0] data, output logic [31:0] read_data,
                        output logic error);
    if (window == WindowAcqUnit) begin
      acq_csr.request <= 1'b1;
      acq_csr.write <= write;
      acq_csr.address <= offset[9:2];
      acq_csr.write_data <= data;
      acq_csr.write_strobe <= 4'hF;
      @(posedge clk);
      acq_csr.request <= 1'b0;
      while (!acq_csr.response) @(posedge clk);
      read_data = acq_csr.read_data;
      error = acq_csr.error;
    end else begin
      snapshot_csr.request <= 1'b1;
      snapshot_csr.write <= write;
      snapshot_csr.address <= offset[9:2];
      snapshot_csr.write_data <= data;
      snapshot_csr.write_strobe <= 4'hF;
      @(posedge clk);
      snapshot_csr.request <= 1'b0;
      while (!snapshot_csr.response) @(posedge clk);
      read_data = snapshot_csr.read_data;
      error = snapshot_csr.error;
    end
  endtask

  task automatic write_register(window_e window, logic [9:0] offset, logic [31:0] data);
    logic [31:0] ignored;
    logic error;
    access(window, 1'b1, offset, data, ignored, error);
    check(!error, $sformatf("write of 0x%03x answered SLVERR", offset));
  endtask

  task automatic read_register(input window_e window, input logic [9:0] offset,
                               output logic [31:0] data);
    logic error;
    access(window, 1'b0, offset, '0, data, error);
    check(!error, $sformatf("read of 0x%03x answered SLVERR", offset));
  endtask

  // DMA side of the export, with backpressure and an optional error response
  int export_error_beat = -1;
  int unsigned export_beats_taken = 0;
  int unsigned export_expected_beats = 0;
  logic [63:0] export_expected[$];
  bit export_busy = 1'b0;
  bit export_stop = 1'b0;

  always @(posedge clk) begin
    export_port.done <= 1'b0;
    export_port.error <= 1'b0;
    export_port.start_ready <= !export_busy && !rst;
    export_port.ready <= export_busy && !export_stop && $urandom_range(0, 99) < ready_percent;
    if (rst) begin
      export_busy <= 1'b0;
      export_stop <= 1'b0;
    end else begin
      if (export_port.start_valid && export_port.start_ready) begin
        export_busy <= 1'b1;
        export_beats_taken <= 0;
        check(export_port.address == ExportBase, "export address");
        check(int'(export_port.beats) == export_expected_beats, "export beat count");
      end
      if (export_port.valid && export_port.ready) begin
        // Words offered after a snapshot soft reset are zero
        check(export_expected.size() > 0 && export_port.data
              == (snapshot.export_zero ? 64'd0 : export_expected[0]),
              $sformatf("export beat %0d: 0x%016x", export_beats_taken, export_port.data));
        if (export_expected.size() > 0) void'(export_expected.pop_front());
        export_beats_taken <= export_beats_taken + 1;
        if (export_beats_taken + 1 == export_error_beat) begin
          export_stop <= 1'b1;
        end else if (export_beats_taken + 1 == export_expected_beats) begin
          export_busy <= 1'b0;
          export_port.done <= 1'b1;
        end
      end
      if (export_stop && $urandom_range(0, 9) == 0) begin
        export_stop <= 1'b0;
        export_busy <= 1'b0;
        export_port.done <= 1'b1;
        export_port.error <= 1'b1;
      end
    end
  end

  // Records and results, the results with backpressure
  record_t record_log[$];
  acq_result_t result_log[$];

  assign records.dropped = 1'b0;

  always @(posedge clk) begin
    results.ready <= $urandom_range(0, 99) < ready_percent;
    if (!rst && records.valid) record_log.push_back(records.record);
    if (!rst && results.valid && results.ready) result_log.push_back(results.payload);
  end

  initial begin
    requests.valid = 1'b0;
    requests.payload = '0;
    cancels.valid = 1'b0;
    cancels.payload = '0;
    acq_csr.request = 1'b0;
    acq_csr.soft_reset = 1'b0;
    snapshot_csr.request = 1'b0;
    snapshot_csr.soft_reset = 1'b0;
  end

  // Code, search settings and the reference model
  ref_code_t code;
  ref_search_t search;
  acq_model model = new();
  logic [7:0] captured[];
  longint unsigned capture_first;
  int unsigned code_scale = 0;
  int unsigned forward_scale = 0;
  int unsigned inverse_scale = 0;

  function automatic void choose_prn(int unsigned xbi_init, int unsigned xbq_init);
    code = '{xa_taps: 13'h1B00, xa_init: 13'h1FFF, xbi_taps: 13'h18ED, xbi_init: xbi_init,
             xbq_taps: 13'h18ED, xbq_init: xbq_init, code_length: CodeLength,
             xa_short: CodeLength < 8190 ? 16383 : 8190};
    code_chips(code, CodeLength, code_i, code_q);
  endfunction

  task automatic load_code();
    write_register(WindowAcqUnit, AcqXa, (code.xa_init << 16) | code.xa_taps);
    write_register(WindowAcqUnit, AcqXbi, (code.xbi_init << 16) | code.xbi_taps);
    write_register(WindowAcqUnit, AcqXbq, (code.xbq_init << 16) | code.xbq_taps);
    write_register(WindowAcqUnit, AcqCodeLengths, (code.xa_short << 16) | code.code_length);
    write_register(WindowAcqUnit, AcqCodeControl, (code_scale << 8) | search.amplitude);
    write_register(WindowAcqUnit, AcqCommand, 32'h1);
    wait_idle();
    model.load_code(code, FftLog2, CodeLength, search.amplitude, popcount(code_scale));
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    repeat (4) @(posedge clk);
    do begin
      repeat (20) @(posedge clk);
      read_register(WindowAcqUnit, AcqStatus, status);
    end while (status[AcqStatusBusyBit]);
  endtask

  task automatic capture(int unsigned length, int unsigned antenna);
    logic [31:0] value;
    logic [31:0] time_lo;
    write_register(WindowSnapshotUnit, SnapCaptureControl, antenna);
    write_register(WindowSnapshotUnit, SnapCaptureLength, length);
    write_register(WindowSnapshotUnit, SnapEvents, '1);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    do begin
      repeat (50) @(posedge clk);
      read_register(WindowSnapshotUnit, SnapEvents, value);
    end while (!value[SnapEventCaptureDone]);
    read_captured(antenna);
  endtask

  // Rebuild the captured samples from the air and the start time
  task automatic read_captured(int unsigned antenna);
    logic [31:0] value;
    logic [31:0] time_lo;
    int unsigned length;
    int unsigned blanked = 0;
    read_register(WindowSnapshotUnit, SnapLength, value);
    length = value;
    read_register(WindowSnapshotUnit, SnapTimeLo, time_lo);
    check(time_lo % 2 == 1, "capture start time is the tick of an odd sample");
    capture_first = (longint'(time_lo) - 1) / 2;
    captured = new[length];
    foreach (captured[m]) begin
      int unsigned index = int'((capture_first + m) % AirWords);
      captured[m] = air_blank[index] ? 8'h00 : air[antenna][index];
      blanked += (antenna == 0 && air_blank[index]);
    end
    read_register(WindowSnapshotUnit, SnapBlanked, value);
    check(value == blanked, $sformatf("blanked count %0d, expected %0d", value, blanked));
    $display("captured %0d samples from decimated sample %0d, %0d blanked", length,
             capture_first, blanked);
  endtask

  task automatic program_search();
    write_register(WindowAcqUnit, AcqForwardScale, forward_scale);
    write_register(WindowAcqUnit, AcqInverseScale, inverse_scale);
    write_register(WindowAcqUnit, AcqJobControl,
                   (1 << AcqRecordBit) | (search.refine << AcqRefineBit)
                   | (search.product_shift << AcqProductShiftLsb)
                   | (search.power_shift << AcqPowerShiftLsb) | (search.bin_total << AcqBinsLsb)
                   | search.blocks);
    write_register(WindowAcqUnit, AcqFreqFirst, search.freq_first);
    write_register(WindowAcqUnit, AcqFreqStep, search.freq_step);
    write_register(WindowAcqUnit, AcqStride, search.stride);
    write_register(WindowAcqUnit, AcqExclusion, search.exclusion);
    search.forward_halvings = popcount(forward_scale);
    search.inverse_halvings = popcount(inverse_scale);
    search.code_halvings = popcount(code_scale);
  endtask

  // Power tolerance: a relative part for the FFT's rounding and an absolute floor
  function automatic bit power_close(real hardware, real expected);
    real difference = hardware > expected ? hardware - expected : expected - hardware;
    return difference <= 0.03 * expected + 0.03 * model.floor_mean + 4.0 * real'(search.blocks);
  endfunction

  // Read every result register and compare it with the float search
  task automatic check_results(string label, bit expect_saturation);
    logic [31:0] value;
    logic [31:0] high;
    logic [31:0] flags;
    real floor_hw;
    model.search = search;
    model.run(captured);
    read_register(WindowAcqUnit, AcqResultFlags, flags);
    read_register(WindowAcqUnit, AcqError, value);
    $display("%s: result flags 0x%03x, error 0x%03x", label, flags, value);
    $display("%s: model peak 0 at lag %0d bin %0d power %.0f, floor %.1f, ratio %.1f", label,
             model.peaks[0].lag, model.peaks[0].bin, model.peaks[0].power, model.floor_mean,
             model.ratio);
    for (int p = 0; p < 4; p++) begin
      logic [31:0] lag_word;
      logic [31:0] power;
      logic [31:0] early;
      logic [31:0] late;
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakLag, lag_word);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakPower, power);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakEarly, early);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakLate, late);
      $display("%s: peak %0d at lag %0d bin %0d power %0d early %0d late %0d (model %0d %0d %.0f)",
               label, p, lag_word[13:0], lag_word[21:16], power, early, late, model.peaks[p].lag,
               model.peaks[p].bin, model.peaks[p].power);
      check(flags[8+p], $sformatf("%s: peak %0d not valid", label, p));
      check(power_close(real'(power), model.peaks[p].power),
            $sformatf("%s: peak %0d power %0d, model %.0f", label, p, power, model.peaks[p].power));
      // Lag and bin are exact where the model's peak stands clear of the next one
      if (p == 0 || !power_close(model.peaks[p].power, model.peaks[p-1].power)) begin
        if (p == 3 || !power_close(model.peaks[p].power, model.peaks[p+1].power)) begin
          check(lag_word[13:0] == model.peaks[p].lag && lag_word[21:16] == model.peaks[p].bin,
                $sformatf("%s: peak %0d at %0d/%0d, model %0d/%0d", label, p, lag_word[13:0],
                          lag_word[21:16], model.peaks[p].lag, model.peaks[p].bin));
          check(power_close(real'(early), model.peaks[p].early),
                $sformatf("%s: peak %0d early %0d, model %.0f", label, p, early, model.peaks[p].early));
          check(power_close(real'(late), model.peaks[p].late),
                $sformatf("%s: peak %0d late %0d, model %.0f", label, p, late, model.peaks[p].late));
        end
      end
    end
    read_register(WindowAcqUnit, AcqFloorLo, value);
    read_register(WindowAcqUnit, AcqFloorHi, high);
    floor_hw = real'(high) * 4294967296.0 + real'(value);
    check(floor_hw <= model.floor_sum * 1.03 + 4.0 * real'(search.bin_total * CodeLength * search.blocks)
          && floor_hw >= model.floor_sum * 0.97 - 4.0 * real'(search.bin_total * CodeLength * search.blocks),
          $sformatf("%s: floor sum %.0f, model %.0f", label, floor_hw, model.floor_sum));
    read_register(WindowAcqUnit, AcqFloorMean, value);
    check(value == 32'(longint'(floor_hw) / longint'(search.bin_total * CodeLength)),
          $sformatf("%s: floor mean %0d against the floor sum", label, value));
    read_register(WindowAcqUnit, AcqRatio, value);
    check(real'(value) <= model.ratio * 1.07 + 1.0 && real'(value) >= model.ratio * 0.93 - 1.0,
          $sformatf("%s: ratio %0d/256, model %.1f/256", label, value, model.ratio));
    read_register(WindowAcqUnit, AcqPeakFreq, value);
    check(int'(value) == model.peak_frequency, $sformatf("%s: peak frequency word", label));
    if (search.refine) begin
      read_register(WindowAcqUnit, AcqRefineBelow, value);
      check(power_close(real'(value), model.below),
            $sformatf("%s: refine below %0d, model %.0f", label, value, model.below));
      read_register(WindowAcqUnit, AcqRefineAbove, value);
      check(power_close(real'(value), model.above),
            $sformatf("%s: refine above %0d, model %.0f", label, value, model.above));
      $display("%s: refine below %.0f above %.0f", label, model.below, model.above);
    end
    check(flags[2] == model.saturated, $sformatf("%s: sum saturation flag %0d, model %0d", label,
                                                  flags[2], model.saturated));
    check(flags[2] == expect_saturation, $sformatf("%s: saturation expected %0d", label,
                                                    expect_saturation));
    read_register(WindowAcqUnit, AcqCycles, value);
    $display("%s: %0d engine cycles, %0d passes of %0d", label, value,
             3 * search.bin_total * search.blocks + 1, Points);
  endtask

  task automatic run_search(string label, bit expect_saturation);
    logic [31:0] value;
    write_register(WindowAcqUnit, AcqError, '1);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    wait_idle();
    read_register(WindowAcqUnit, AcqError, value);
    check(value[AcqIrqDoneBit], $sformatf("%s: job not done, error 0x%03x", label, value));
    check(value[4:0] == '0, $sformatf("%s: job refused, error 0x%03x", label, value));
    check_results(label, expect_saturation);
  endtask

  // Default settings for a few bin_total around a satellite
  task automatic default_search();
    search = '{log2_points: FftLog2, code_length: CodeLength, amplitude: 8, code_halvings: 0,
               forward_halvings: 0, inverse_halvings: 0, product_shift: 0, power_shift: 0,
               blocks: 4, bin_total: 5, stride: CodeLength, exclusion: 2, freq_first: 0,
               freq_step: 0, refine: 1'b1};
    search.freq_step = int'(64'h1_0000_0000 / (4 * CodeLength));
    search.freq_first = -2 * search.freq_step;
    if (FftLog2 <= 8) begin
      forward_scale = 'h01;
      code_scale = 'h00;
      inverse_scale = 'h1F;
      search.product_shift = 12;
    end else begin
      forward_scale = 'h0F0;
      code_scale = 'h0F;
      inverse_scale = 'h7F00;
      search.product_shift = 14;
    end
    search.power_shift = 2;
  endtask

  task automatic add_satellite(int index, real amplitude, int frequency, int unsigned phase,
                               bit flips);
    satellites[index] = '{active: 1'b1, amplitude: amplitude, frequency: frequency,
                          code_phase: phase, sign_flips: flips};
  endtask


  // Check the two records and the sequencer result of the last job against the registers
  task automatic check_outputs(string label, bit named, int unsigned channel, bit from_request = 0);
    logic [31:0] value;
    logic [31:0] lag_word[4];
    logic [31:0] power[4];
    logic [31:0] early[4];
    logic [31:0] late[4];
    logic [31:0] floor_mean;
    logic [31:0] ratio;
    logic [31:0] below;
    logic [31:0] above;
    logic [31:0] frequency;
    logic [31:0] time_lo;
    logic [31:0] time_hi;
    logic [31:0] flags;
    logic [31:0] jobs;
    record_t first;
    record_t second;
    acq_result_t result;
    for (int p = 0; p < 4; p++) begin
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakLag, lag_word[p]);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakPower, power[p]);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakEarly, early[p]);
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakLate, late[p]);
    end
    read_register(WindowAcqUnit, AcqFloorMean, floor_mean);
    read_register(WindowAcqUnit, AcqRatio, ratio);
    read_register(WindowAcqUnit, AcqRefineBelow, below);
    read_register(WindowAcqUnit, AcqRefineAbove, above);
    read_register(WindowAcqUnit, AcqPeakFreq, frequency);
    read_register(WindowAcqUnit, AcqTimeLo, time_lo);
    read_register(WindowAcqUnit, AcqTimeHi, time_hi);
    read_register(WindowAcqUnit, AcqResultFlags, flags);
    read_register(WindowAcqUnit, AcqJobs, jobs);
    read_register(WindowSnapshotUnit, SnapTimeLo, value);
    check(time_lo == value && time_hi == '0, $sformatf("%s: snapshot time", label));
    check(flags[4] == named, $sformatf("%s: named flag", label));
    check(flags[3] == search.refine, $sformatf("%s: refined flag", label));
    if (!search.refine) begin
      check(below == '0 && above == '0, $sformatf("%s: refine sums zero without the refine job", label));
    end
    check(record_log.size() == 2, $sformatf("%s: %0d records", label, record_log.size()));
    if (record_log.size() == 2) begin
      first = record_log.pop_front();
      second = record_log.pop_front();
      check(first.header.record_type == RecordAcquisition && second.header.record_type
            == RecordAcquisition, $sformatf("%s: record type", label));
      check(first.header.flags[0] == 1'b0 && second.header.flags[0] == 1'b1
            && first.header.flags[1] == named && first.header.flags[2] == flags[3]
            && first.header.flags[3] == from_request && second.header.flags[3] == from_request,
            $sformatf("%s: record flags 0x%04x 0x%04x", label, first.header.flags,
                      second.header.flags));
      check(first.header.channel == (named ? 8'(channel) : 8'hFF), $sformatf("%s: record channel", label));
      check(first.header.sequence_num == jobs[15:0] && second.header.sequence_num == jobs[15:0],
            $sformatf("%s: record sequence number", label));
      check(first.time_stamp == {time_hi, time_lo} && second.time_stamp == {time_hi, time_lo},
            $sformatf("%s: record time", label));
      check(first.payload[0] == {power[1], power[0]} && first.payload[1] == {power[3], power[2]},
            $sformatf("%s: record powers", label));
      for (int p = 0; p < 4; p++) begin
        check(first.payload[2][16*p+:16] == 16'(lag_word[p][13:0])
              && first.payload[3][8*p+:8] == 8'(lag_word[p][21:16]),
              $sformatf("%s: record lag and bin of peak %0d", label, p));
        check(second.payload[p] == {late[p], early[p]}, $sformatf("%s: record neighbours %0d", label, p));
      end
      check(first.payload[3][47:32] == ratio[15:0] && first.payload[3][63:48] == flags[15:0],
            $sformatf("%s: record ratio and flags", label));
      check(first.payload[4] == {frequency, floor_mean} && first.payload[5] == {above, below},
            $sformatf("%s: record floor, frequency and refine", label));
    end
    check(result_log.size() == 1, $sformatf("%s: %0d results", label, result_log.size()));
    if (result_log.size() == 1) begin
      result = result_log.pop_front();
      check(result.from_request == from_request && result.named_channel == named
            && (!named || result.channel == channel)
            && result.snapshot_time == {time_hi, time_lo} && result.lag == lag_word[0][13:0]
            && result.carrier_freq == frequency && result.peak_power == power[0]
            && result.early_power == early[0] && result.late_power == late[0]
            && result.below_power == below && result.above_power == above
            && result.floor_power == floor_mean, $sformatf("%s: sequencer result", label));
    end
  endtask

  // Expected code phase of a satellite in the last capture
  function automatic int unsigned true_lag(int index);
    return int'((longint'(satellites[index].code_phase) - longint'(capture_first % CodeLength)
                 + 2 * CodeLength) % CodeLength);
  endfunction

  task automatic expect_peak(string label, int index, int unsigned bin);
    logic [31:0] lag_word;
    bit found = 1'b0;
    for (int p = 0; p < 4; p++) begin
      read_register(WindowAcqUnit, AcqPeakBase + 10'(16 * p) + AcqPeakLag, lag_word);
      if (lag_word[13:0] == true_lag(index) && lag_word[21:16] == bin) found = 1'b1;
    end
    check(found, $sformatf("%s: satellite %0d at lag %0d bin %0d is not among the peaks", label,
                           index, true_lag(index), bin));
  endtask

  task automatic expect_error(window_e window, int unsigned bit_index, string label);
    logic [31:0] value;
    read_register(window, window == WindowAcqUnit ? AcqError : SnapError, value);
    check(value[bit_index], $sformatf("%s: error bit %0d not set (0x%03x)", label, bit_index, value));
    write_register(window, window == WindowAcqUnit ? AcqError : SnapError, '1);
  endtask

  task automatic snapshot_owner(output int unsigned owner);
    logic [31:0] value;
    read_register(WindowSnapshotUnit, SnapStatus, value);
    owner = value[1:0];
  endtask

  task automatic test_search();
    add_satellite(0, 1.2, search.freq_first + 3 * search.freq_step, CodeLength / 3, 1'b1);
    capture(Samples, 0);
    load_code();
    program_search();
    run_search("search", 1'b0);
    expect_peak("search", 0, 3);
    check_outputs("search", 1'b0, 0);
    // Name a channel and search again without the refine job
    write_register(WindowAcqUnit, AcqJobChannel, (1 << AcqNamedBit) | 17);
    search.refine = 1'b0;
    program_search();
    run_search("search again", 1'b0);
    check_outputs("search again", 1'b1, 17);
  endtask

  // One strong and one weak satellite at 16 blocks: both peaks and the saturation status
  task automatic test_strong_weak();
    add_satellite(0, 3.0, search.freq_first + 1 * search.freq_step, 11, 1'b1);
    add_satellite(1, 1.2, search.freq_first + 3 * search.freq_step, 67, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    search.power_shift = 0;
    search.refine = 1'b0;
    capture(Samples, 0);
    load_code();
    program_search();
    run_search("strong and weak", 1'b1);
    expect_peak("strong and weak", 0, 1);
    expect_peak("strong and weak", 1, 3);
    expect_error(WindowAcqUnit, AcqErrorSumSaturation, "strong and weak");
  endtask

  // Sixteen blocks at a stride of 0.6 code periods
  task automatic test_stride();
    add_satellite(0, 0.9, search.freq_first + 2 * search.freq_step, 41, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    search.power_shift = 4;
    capture(Samples, 0);
    load_code();
    program_search();
    run_search("stride", 1'b0);
    expect_peak("stride", 0, 2);
  endtask

  // Relative sign changing from block to block
  task automatic test_sign();
    real single[2];
    add_satellite(0, 0.9, search.freq_first + 2 * search.freq_step, 29, 1'b1);
    search.blocks = 10;
    search.power_shift = 4;
    capture(Samples, 0);
    load_code();
    program_search();
    run_search("sign", 1'b0);
    expect_peak("sign", 0, 2);
  endtask

  // Acquisition soft reset in mid-search, then a capture that must be accepted
  task automatic test_soft_reset();
    logic [31:0] value;
    logic error;
    int unsigned owner;
    add_satellite(0, 1.0, search.freq_first + 2 * search.freq_step, 53, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    capture(Samples, 0);
    load_code();
    program_search();
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    repeat ($urandom_range(2000, 9000)) @(posedge clk);
    snapshot_owner(owner);
    check(owner == SnapOwnerSearch, "search owns the snapshot");
    acq_csr.soft_reset <= 1'b1;
    repeat (3) @(posedge clk);
    access(WindowAcqUnit, 1'b0, AcqStatus, '0, value, error);
    check(error, "window answers SLVERR in soft reset");
    acq_csr.soft_reset <= 1'b0;
    // Take a command in the first cycle after the soft reset
    write_register(WindowSnapshotUnit, SnapError, '1);
    snapshot_owner(owner);
    check(owner == SnapOwnerFree, "soft reset released the snapshot");
    read_register(WindowAcqUnit, AcqStatus, value);
    check(!value[AcqStatusBusyBit] && !value[AcqStatusCodeReadyBit], "soft reset ended the job");
    capture(Samples, 0);
    read_register(WindowSnapshotUnit, SnapError, value);
    check(value == '0, $sformatf("capture after the soft reset refused (0x%x)", value));
    check(result_log.size() == 0 && record_log.size() == 0, "no result from the ended job");
    default_search();
    load_code();
    program_search();
    run_search("after soft reset", 1'b0);
    check_outputs("after soft reset", 1'b0, 0);
  endtask

  // Soft resets spread over the passes of a search, so that some meet spectrum writes in flight
  task automatic test_soft_reset_sweep();
    logic [31:0] value;
    int unsigned owner;
    add_satellite(0, 1.0, search.freq_first + 2 * search.freq_step, 53, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    capture(Samples, 0);
    for (int unsigned k = 0; k < 8; k++) begin
      load_code();
      program_search();
      write_register(WindowAcqUnit, AcqCommand, 32'h2);
      repeat (3000 + 97 * k) @(posedge clk);
      acq_csr.soft_reset <= 1'b1;
      repeat (2) @(posedge clk);
      acq_csr.soft_reset <= 1'b0;
      read_register(WindowAcqUnit, AcqStatus, value);
      check(!value[AcqStatusBusyBit], $sformatf("soft reset %0d ended the job", k));
      snapshot_owner(owner);
      check(owner == SnapOwnerFree, $sformatf("soft reset %0d released the snapshot", k));
    end
    check(result_log.size() == 0 && record_log.size() == 0, "no result from the ended jobs");
    default_search();
    load_code();
    program_search();
    run_search("after soft resets", 1'b0);
    check_outputs("after soft resets", 1'b0, 0);
  endtask

  // Export of a range, with an error response in mid-export when asked
  task automatic test_export(int error_beat);
    logic [31:0] value;
    int unsigned owner;
    int unsigned first_word = 3;
    int unsigned words = Samples / 8 - 5;
    blank_permille = 100;
    capture(Samples - 3, 0);
    write_register(WindowSnapshotUnit, SnapExportAddrLo, ExportBase[31:0]);
    write_register(WindowSnapshotUnit, SnapExportAddrHi, 32'(ExportBase[39:32]));
    write_register(WindowSnapshotUnit, SnapExportFirst, first_word);
    write_register(WindowSnapshotUnit, SnapExportWords, words);
    export_expected.delete();
    for (int unsigned w = first_word; w < first_word + words; w++) begin
      logic [63:0] word = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < captured.size()) word[8*b+:8] = captured[8*w+b];
      end
      export_expected.push_back(word);
    end
    export_expected_beats = words;
    export_error_beat = error_beat;
    write_register(WindowSnapshotUnit, SnapEvents, '1);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h2);
    // A capture while the export runs is refused
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    expect_error(WindowSnapshotUnit, SnapErrorBusy, "capture during export");
    do begin
      repeat (50) @(posedge clk);
      snapshot_owner(owner);
    end while (owner == SnapOwnerExport);
    read_register(WindowSnapshotUnit, SnapEvents, value);
    if (error_beat < 0) begin
      check(value[SnapEventExportDone], "export done event");
      check(export_expected.size() == 0, $sformatf("%0d words not exported", export_expected.size()));
    end else begin
      check(!value[SnapEventExportDone], "no done event after an error");
      expect_error(WindowSnapshotUnit, SnapErrorExport, "export error");
    end
    blank_permille = 0;
    capture(Samples, 1);
    read_register(WindowSnapshotUnit, SnapError, value);
    check(value == '0, $sformatf("capture after the export refused (0x%x)", value));
    // An export past the capture is refused
    write_register(WindowSnapshotUnit, SnapExportFirst, Samples / 8);
    write_register(WindowSnapshotUnit, SnapExportWords, 2);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h2);
    expect_error(WindowSnapshotUnit, SnapErrorRange, "export past the capture");
  endtask

  // Snapshot soft reset in mid-capture and in mid-export
  task automatic test_snapshot_soft_reset();
    logic [31:0] value;
    logic error;
    int unsigned owner;
    write_register(WindowSnapshotUnit, SnapCaptureLength, Samples);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    repeat (8 * Samples / 3) @(posedge clk);
    snapshot_csr.soft_reset <= 1'b1;
    repeat (2) @(posedge clk);
    access(WindowSnapshotUnit, 1'b0, SnapStatus, '0, value, error);
    check(error, "snapshot window answers SLVERR in soft reset");
    snapshot_csr.soft_reset <= 1'b0;
    read_register(WindowSnapshotUnit, SnapStatus, value);
    check(value[1:0] == SnapOwnerFree && !value[SnapStatusValidBit],
          $sformatf("soft reset ended the capture (status 0x%x)", value));
    read_register(WindowSnapshotUnit, SnapCaptureLength, value);
    check(value == Samples, "capture length back to its reset value");
    // Export a full capture and reset in the middle: the rest goes out as zeros
    capture(Samples, 0);
    write_register(WindowSnapshotUnit, SnapExportAddrLo, ExportBase[31:0]);
    write_register(WindowSnapshotUnit, SnapExportAddrHi, 32'(ExportBase[39:32]));
    write_register(WindowSnapshotUnit, SnapExportFirst, 0);
    write_register(WindowSnapshotUnit, SnapExportWords, Samples / 8);
    export_expected.delete();
    for (int unsigned w = 0; w < Samples / 8; w++) begin
      logic [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = captured[8*w+b];
      export_expected.push_back(word);
    end
    export_expected_beats = Samples / 8;
    export_error_beat = -1;
    write_register(WindowSnapshotUnit, SnapCommand, 32'h2);
    wait (export_beats_taken > Samples / 32);
    snapshot_csr.soft_reset <= 1'b1;
    repeat (4) @(posedge clk);
    snapshot_csr.soft_reset <= 1'b0;
    do begin
      repeat (50) @(posedge clk);
      snapshot_owner(owner);
    end while (owner == SnapOwnerExport);
    check(export_expected.size() == 0, "every word of the export offered");
    capture(Samples, 0);
    read_register(WindowSnapshotUnit, SnapError, value);
    check(value == '0, $sformatf("capture after the snapshot soft reset refused (0x%x)", value));
  endtask

  // Refusals: range, snapshot busy, engine busy, no code and bad settings
  task automatic test_refused();
    logic [31:0] value;
    logic [31:0] ignored;
    logic error;
    int unsigned owner;

    // Check that a read-only register refuses a write and keeps its value
    read_register(WindowSnapshotUnit, SnapTimeLo, value);
    access(WindowSnapshotUnit, 1'b1, SnapTimeLo, ~value, ignored, error);
    check(error, "write to SnapTimeLo answered SLVERR");
    read_register(WindowSnapshotUnit, SnapTimeLo, ignored);
    check(ignored == value, "SnapTimeLo kept its value after a refused write");
    access(WindowSnapshotUnit, 1'b1, 10'h3FC, 32'h1, ignored, error);
    check(error, "write to an unlisted snapshot offset answered SLVERR");

    add_satellite(0, 1.0, search.freq_first + 2 * search.freq_step, 53, 1'b1);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    expect_error(WindowAcqUnit, AcqErrorNoCode, "search without a code spectrum");
    load_code();
    program_search();
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    repeat (10) @(posedge clk);
    expect_error(WindowAcqUnit, AcqErrorRange, "search without a capture");
    capture(2 * CodeLength + 3 * CodeLength - 1, 0);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    repeat (20) @(posedge clk);
    expect_error(WindowAcqUnit, AcqErrorRange, "job past the snapshot");
    snapshot_owner(owner);
    check(owner == SnapOwnerFree, "refused job released the snapshot");
    write_register(WindowAcqUnit, AcqJobControl, 32'h0000_0100);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    expect_error(WindowAcqUnit, AcqErrorSettings, "zero blocks");
    // A search while a capture runs is refused
    write_register(WindowSnapshotUnit, SnapCaptureLength, Samples);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    program_search();
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    repeat (10) @(posedge clk);
    expect_error(WindowAcqUnit, AcqErrorSnapshotBusy, "search during a capture");
    // A code command during a capture is accepted
    write_register(WindowAcqUnit, AcqCommand, 32'h1);
    wait_idle();
    read_register(WindowAcqUnit, AcqError, value);
    check(value[4:0] == '0, "code command during a capture");
    do begin
      repeat (50) @(posedge clk);
      snapshot_owner(owner);
    end while (owner != SnapOwnerFree);
    read_captured(0);
    // Commands while a job runs are refused, and the job finishes unharmed
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    repeat (100) @(posedge clk);
    write_register(WindowAcqUnit, AcqCommand, 32'h1);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    expect_error(WindowSnapshotUnit, SnapErrorBusy, "capture during a search");
    // Settings written during the job apply to the next one only
    write_register(WindowAcqUnit, AcqFreqFirst, 32'h1234_5678);
    wait_idle();
    read_register(WindowAcqUnit, AcqError, value);
    check(value[AcqErrorBusy] && value[AcqIrqDoneBit], $sformatf("commands during a job (0x%03x)", value));
    write_register(WindowAcqUnit, AcqError, '1);
    check_results("busy", 1'b0);
  endtask

  // Narrow search of the loaded code for a channel, five bins around bin 2
  function automatic acq_request_t sequencer_request(int unsigned channel);
    acq_request_t request;
    request = '0;
    request.channel = channel_t'(channel);
    request.carrier_freq = 2 * search.freq_step;
    request.bin_count = 6'd5;
    request.xa_taps = 13'(code.xa_taps);
    request.xa_init = 13'(code.xa_init);
    request.xbi_taps = 13'(code.xbi_taps);
    request.xbi_init = 13'(code.xbi_init);
    request.xbq_taps = 13'(code.xbq_taps);
    request.xbq_init = 13'(code.xbq_init);
    request.code_length = 14'(code.code_length);
    request.xa_short_cycle = 14'(code.xa_short);
    return request;
  endfunction

  task automatic offer_request(acq_request_t request);
    requests.payload <= request;
    requests.valid <= 1'b1;
    @(posedge clk);
    while (!requests.ready) @(posedge clk);
    requests.valid <= 1'b0;
  endtask

  // One-cycle cancel, and the cycles from it to an idle engine as the engine's flops see them
  longint unsigned cancel_cycle = 0;
  bit cancel_watch = 1'b0;
  int unsigned cancel_wait = 0;

  always @(posedge clk) begin
    if (!rst && cancels.valid) begin
      $display("cancel of channel %0d in engine state %0d, request running %0d", cancels.payload,
               acq.control.state, acq.request_running);
      cancel_cycle <= cycle;
      cancel_watch <= 1'b1;
    end else if (cancel_watch && !acq.busy) begin
      cancel_wait  <= int'(cycle - cancel_cycle);
      cancel_watch <= 1'b0;
    end
  end

  task automatic send_cancel(int unsigned channel);
    cancels.payload <= channel_t'(channel);
    cancels.valid <= 1'b1;
    @(posedge clk);
    cancels.valid <= 1'b0;
  endtask

  // Narrow search asked for by the sequencer
  task automatic test_request();
    acq_request_t request;
    logic [31:0] value;
    int unsigned owner;
    add_satellite(0, 1.0, 3 * search.freq_step, 71, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    search.power_shift = 4;
    search.bin_total = 5;
    load_code();
    program_search();
    // Change the registers' code, which the request overrides
    write_register(WindowAcqUnit, AcqXbi, 32'h0001_18ED);
    request = sequencer_request(9);
    // Keep the snapshot busy with a capture first, so the request has to wait for it
    write_register(WindowSnapshotUnit, SnapCaptureLength, Samples);
    write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
    offer_request(request);
    while (result_log.size() == 0) begin
      repeat (100) @(posedge clk);
    end
    read_captured(0);
    search.freq_first = request.carrier_freq - 2 * search.freq_step;
    search.refine = 1'b1;
    check_results("request", 1'b0);
    check_outputs("request", 1'b1, 9, 1'b1);
    expect_peak("request", 0, 3);
  endtask

  // Cancels of sequencer requests: running, of another channel, offered behind a host job and offered
  // in the soft reset, each followed by clean work
  task automatic test_request_cancel();
    // Setup, claim, code, capture, check, prime, run, peak, ratio and floor
    localparam int unsigned CancelStates[10] = '{13, 2, 1, 4, 5, 6, 7, 8, 9, 10};
    acq_request_t request;
    logic [31:0] jobs_before;
    logic [31:0] value;
    int unsigned owner;
    int unsigned worst = 0;
    add_satellite(0, 1.0, 3 * search.freq_step, 71, 1'b1);
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    search.power_shift = 4;
    search.bin_total = 5;
    load_code();
    program_search();
    request = sequencer_request(9);

    // Cancel the running request in each state of its run. The claim waits out a host capture.
    foreach (CancelStates[k]) begin
      int unsigned waited = 0;
      read_register(WindowAcqUnit, AcqJobs, jobs_before);
      if (CancelStates[k] == 2) begin
        write_register(WindowSnapshotUnit, SnapCaptureLength, Samples);
        write_register(WindowSnapshotUnit, SnapCommand, 32'h1);
      end
      offer_request(request);
      while (acq.control.state != CancelStates[k] && waited < 200_000) begin
        @(posedge clk);
        waited++;
      end
      check(acq.request_running, $sformatf("request %0d runs before its cancel", k));
      send_cancel(9);
      repeat (8) @(posedge clk);
      check(!acq.busy && !acq.request_running && !cancel_watch,
            $sformatf("cancel %0d left the engine busy", k));
      if (cancel_wait > worst) worst = cancel_wait;
      do begin
        snapshot_owner(owner);
      end while (owner == SnapOwnerCapture);
      check(owner == SnapOwnerFree, $sformatf("cancel %0d released the snapshot", k));
      read_register(WindowAcqUnit, AcqJobs, value);
      check(value == jobs_before, $sformatf("cancel %0d counted a job", k));
    end
    check(result_log.size() == 0 && record_log.size() == 0,
          "no result or record from a cancelled request");
    check(worst <= 4, $sformatf("cancel to idle in %0d cycles", worst));
    $display("FIGURE cancel to idle engine: at most %0d cycles over %0d cancels", worst,
             $size(CancelStates));

    // A cancel naming another channel is ignored, and the request answers
    offer_request(request);
    repeat (3000) @(posedge clk);
    send_cancel(10);
    repeat (8) @(posedge clk);
    check(acq.request_running, "cancel of another channel ended the request");
    while (result_log.size() == 0) repeat (100) @(posedge clk);
    wait_idle();
    read_captured(0);
    search.freq_first = request.carrier_freq - 2 * search.freq_step;
    check_results("request through another channel's cancel", 1'b0);
    check_outputs("request through another channel's cancel", 1'b1, 9, 1'b1);

    // A host job naming the channel runs through a cancel, which takes the offered request
    default_search();
    search.blocks = 16;
    search.stride = CodeLength * 6 / 10;
    search.power_shift = 4;
    capture(Samples, 0);
    load_code();
    program_search();
    write_register(WindowAcqUnit, AcqJobChannel, (1 << AcqNamedBit) | 9);
    write_register(WindowAcqUnit, AcqError, '1);
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    fork
      offer_request(request);
      begin
        repeat (400) @(posedge clk);
        check(requests.valid, "request waits behind the host job");
        send_cancel(9);
      end
    join
    check(acq.busy && !acq.request_running, "host job runs on after the cancel");
    wait_idle();
    repeat (100) @(posedge clk);
    check(!acq.busy && result_log.size() == 1, "cancelled request ran after the host job");
    read_register(WindowAcqUnit, AcqError, value);
    check(value[AcqIrqDoneBit] && value[4:0] == '0, $sformatf("host job error 0x%03x", value));
    check_results("host job through a cancel", 1'b0);
    check_outputs("host job through a cancel", 1'b1, 9, 1'b0);

    // A cancel in the soft reset drops the offered request once the reset ends
    acq_csr.soft_reset <= 1'b1;
    fork
      offer_request(request);
      begin
        repeat (3) @(posedge clk);
        send_cancel(9);
        repeat (3) @(posedge clk);
        check(requests.valid, "request taken in the soft reset");
        acq_csr.soft_reset <= 1'b0;
      end
    join
    repeat (100) @(posedge clk);
    check(!acq.busy && result_log.size() == 0, "request cancelled in the soft reset ran");

    // A host job afterwards runs clean
    write_register(WindowAcqUnit, AcqJobChannel, 0);
    default_search();
    capture(Samples, 0);
    load_code();
    program_search();
    run_search("after cancels", 1'b0);
    check_outputs("after cancels", 1'b0, 0);
  endtask

  // Full size, a few bins
  task automatic test_full();
    search.blocks = 1;
    search.bin_total = 2;
    search.freq_first = -search.freq_step;
    search.refine = 1'b0;
    add_satellite(0, 0.15, 0, 4321, 1'b1);
    capture(2 * CodeLength, 0);
    load_code();
    program_search();
    run_search("full size", 1'b0);
    expect_peak("full size", 0, 1);
    check_outputs("full size", 1'b0, 0);
  endtask

  // Full search of one PRN: 41 bins, 10 blocks, both hypotheses, cycles against the budgets
  task automatic test_full_search();
    logic [31:0] cycles;
    logic [31:0] value;
    search.blocks = 10;
    search.bin_total = 41;
    search.freq_step = 104_960;
    search.freq_first = -20 * search.freq_step;
    search.power_shift = 4;
    search.refine = 1'b0;
    add_satellite(0, 0.15, search.freq_first + 23 * search.freq_step, 777, 1'b1);
    capture(Samples, 0);
    load_code();
    program_search();
    write_register(WindowAcqUnit, AcqCommand, 32'h2);
    wait_idle();
    read_register(WindowAcqUnit, AcqCycles, cycles);
    expect_peak("full search", 0, 23);
    $display("FIGURE full search, 41 bins, 10 blocks: %0d cycles, %.2f ms at 81.84 MHz, budget 493 ms, limit 600 ms",
             cycles, real'(cycles) / 81_840.0);
    check(real'(cycles) / 81_840.0 <= 600.0, "search within 600 ms");
    if (real'(cycles) / 81_840.0 > 493.0) $display("FIGURE over the 493 ms cycle budget");
  endtask

  task automatic reset_block();
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  initial begin
    logic [31:0] value;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("blank_permille=%d", blank_permille));
    $display("test %s, %0d points, code length %0d, snapshot of %0d samples", test_name, Points,
             CodeLength, Samples);
    foreach (satellites[s]) satellites[s].active = 1'b0;
    choose_prn(13'h0C2B, 13'h1A4C);
    default_search();
    reset_block();

    // Run each test in a fork of its own, because Verilator would otherwise inline every test into one
    // coroutine, which the C++ compiler takes minutes to build
    case (test_name)
      "search": begin
        fork
          test_search();
        join
      end
      "strong_weak": begin
        fork
          test_strong_weak();
        join
      end
      "stride": begin
        fork
          test_stride();
        join
      end
      "sign": begin
        fork
          test_sign();
        join
      end
      "soft_reset": begin
        fork
          test_soft_reset();
        join
      end
      "soft_reset_sweep": begin
        fork
          test_soft_reset_sweep();
        join
      end
      "export": begin
        fork
          test_export(-1);
        join
      end
      "export_error": begin
        fork
          test_export(int'(Samples / 8 / 2));
        join
      end
      "refused": begin
        fork
          test_refused();
        join
      end
      "request": begin
        fork
          test_request();
        join
      end
      "request_cancel": begin
        fork
          test_request_cancel();
        join
      end
      "snapshot_soft_reset": begin
        fork
          test_snapshot_soft_reset();
        join
      end
      "full": begin
        fork
          test_full();
        join
      end
      "full_search": begin
        fork
          test_full_search();
        join
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // A queue shallower than the FFT's latency must have made the source wait
    if (WriteDepth < chp_acq_fft_pkg::latency(FftLog2)) begin
      check(credit_waits != 0, $sformatf("no wait for write credit with a queue of %0d", WriteDepth));
    end
    $display("source waited %0d cycles for write credit", credit_waits);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
