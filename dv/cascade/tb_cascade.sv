// Sequencer cascade top-level testbench

module tb_cascade
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import chp_track_tests::*;
  import ref_track_fp32_pkg::*;
  import ref_track_loop_pkg::*;
#(
  parameter int unsigned NumSlices = 2
) (
  input logic clk,
  chp_tb_antenna_if antenna0,
  chp_tb_axil_if lite,
  chp_tb_axi_if master,
  chp_tb_control_if control
);
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned NumAntennas = 1;
  localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;
  localparam int Prn = 4;
  localparam real Doppler = 1_200.0;
  localparam logic [39:0] EventRingBase = 40'h10_0030_0000;
  localparam int EventRing = 3;
  localparam int EventRingSize = 256;

  // The design under test is the enclosing harness's, and dut reaches it by upward name resolution.
  // Every block below stays idle while env is null, which it is in the harness's own tests.
  chp_env env;

  // Channels whose abort the register file still holds
  logic [NumChannels-1:0] aborting_seen = '0;

  always @(posedge clk) aborting_seen <= dut.core.regs.aborting;

  // Publish the core's streams and every record source
  always @(posedge clk) begin
    if (env != null) env.next_cycle();
    if (env != null && control.rst_n) begin
      if (dut.core.samples.tick) begin
        env.publish_sample(dut.core.time_bus.sample_index, dut.core.time_bus.epoch,
                           dut.core.samples.i[0], dut.core.samples.q[0], dut.core.samples.i[0],
                           dut.core.samples.q[0]);
      end
      if (dut.core.dumps.valid && dut.core.dumps.ready) env.publish_dump(dut.core.dumps.payload);
      if (dut.core.latches.valid && dut.core.latches.ready) env.publish_latch(dut.core.latches.payload);
      if (dut.core.packets.valid && dut.core.packets.ready) env.publish_packet(dut.core.packets.payload);
      if (dut.core.rates.valid) env.publish_rate(dut.core.rates.write);
      if (dut.core.cfg.valid && dut.core.cfg.ready) env.publish_cfg(dut.core.cfg.access);
      if (dut.core.commit.arm_valid) env.publish_arm(dut.core.commit.arm);
      if (dut.core.commit.refuse_valid) env.publish_refuse(dut.core.commit.refuse_channel);
      if (dut.core.commit.switch_valid) env.publish_switch(dut.core.commit.switch_event);
      if (dut.core.commit.abort_valid) env.publish_abort(dut.core.commit.abort_channel);
      if (dut.core.commit.abort_done_valid) env.publish_abort_done(dut.core.commit.abort_done);
      for (int c = 0; c < NumChannels; c++) begin
        if (aborting_seen[c] && !dut.core.regs.aborting[c]) env.publish_abort_finished(channel_t'(c));
      end
      if (dut.core.measurement_records.valid) env.publish_record(0, dut.core.measurement_records.record);
      if (dut.core.timebase_event_records.valid) env.publish_record(1, dut.core.timebase_event_records.record);
      if (dut.core.dump_records.valid) env.publish_record(2, dut.core.dump_records.record);
      if (dut.core.loop_records.valid) env.publish_record(3, dut.core.loop_records.record);
      if (dut.core.bit_stream_records.valid) env.publish_record(4, dut.core.bit_stream_records.record);
      if (dut.core.acquisition_records.valid) env.publish_record(5, dut.core.acquisition_records.record);
      if (dut.core.seq_event_records.valid && dut.core.seq_event_records.ready) begin
        env.publish_record(6, dut.core.seq_event_records.record);
      end
      if (dut.core.measurement_records.dropped) env.publish_record_dropped(0);
      if (dut.core.timebase_event_records.dropped) env.publish_record_dropped(1);
      if (dut.core.dump_records.dropped) env.publish_record_dropped(2);
      if (dut.core.loop_records.dropped) env.publish_record_dropped(3);
      if (dut.core.bit_stream_records.dropped) env.publish_record_dropped(4);
      if (dut.core.acquisition_records.dropped) env.publish_record_dropped(5);
      if (dut.core.seq_event_records.dropped) env.publish_record_dropped(6);
      env.publish_end_of_cycle();
    end
  end

  // Sequencer inputs and outputs seen on the core's streams
  handoff_request_t handoff_seen[$];
  handoff_result_t answers_seen[$];
  acq_request_t search_seen[$];
  longint search_taken[$];
  seq_commit_t commits_seen[$];
  packet_t packets_seen[MaxChannels][$];
  dump_t last_dump[MaxChannels];
  int records_offered;
  int records_dropped;

  always @(posedge clk) begin
    if (env != null && control.rst_n) begin
      if (dut.core.handoff_requests.valid && dut.core.handoff_requests.ready) begin
        handoff_seen.push_back(dut.core.handoff_requests.payload);
      end
      if (dut.core.handoff_results.valid && dut.core.handoff_results.ready) begin
        answers_seen.push_back(dut.core.handoff_results.payload);
        check_answer(dut.core.handoff_results.payload);
      end
      if (dut.core.acq_requests.valid && dut.core.acq_requests.ready) begin
        search_seen.push_back(dut.core.acq_requests.payload);
        search_taken.push_back(now());
      end
      if (dut.core.seq_commits.valid && dut.core.seq_commits.ready) begin
        commits_seen.push_back(dut.core.seq_commits.payload);
        check_commit(dut.core.seq_commits.payload);
      end
      if (dut.core.dumps.valid && dut.core.dumps.ready) begin
        last_dump[dut.core.dumps.payload.channel] = dut.core.dumps.payload;
      end
      if (dut.core.packets.valid && dut.core.packets.ready) begin
        packets_seen[dut.core.packets.payload.channel].push_back(dut.core.packets.payload);
        show_packet(dut.core.packets.payload);
        trace_packet(dut.core.packets.payload);
        expect_lock_event(dut.core.packets.payload);
      end
      if (dut.core.idu_events.valid && dut.core.idu_events.ready) begin
        check_idu_event(dut.core.idu_events.payload);
      end
      if (dut.core.seq_event_records.valid && dut.core.seq_event_records.ready) records_offered++;
      if (dut.core.seq_event_records.dropped) records_dropped++;
    end
  end

  // Test state
  string test_name;
  longint offset;
  chp_dma_scoreboard dma;
  chp_track_scoreboard track;
  chp_satellite satellites[MaxChannels];
  bit search_answered[MaxChannels];

  // Stage registers as programmed, for the commit check
  logic [31:0] pull_in_word = 32'h8301_0100;
  logic [31:0] nh20_word = 32'h8101_0100;
  logic [31:0] loss_word = 32'h8301_0100;
  logic [31:0] track_word[SeqTrackSteps] = '{32'h9101_0101, 32'h9114_1401, 32'd0, 32'd0};

  // Tracking loop of the requirements' precise measurements, for the last tracking step
  localparam real TrackBandwidthHz = 10.0;
  localparam real TrackPeriodS = 20.0e-3;
  localparam real DumpWaitS = 1.0e-3;
  localparam int TrackLongPackets = 3;
  int track_long_packets = TrackLongPackets;

  // Handoff budget of the loop document, for answers to search results
  localparam real CodeBudgetChips = 0.25;
  localparam real DopplerBudgetHz = 25.0;
  real worst_code_error;
  real worst_doppler_error;
  int budget_checks;

  // Print every tenth packet of a channel that has a satellite
  function automatic void show_packet(packet_t packet);
    int channel = int'(packet.channel);
    if (satellites[channel] == null || packets_seen[channel].size() % 10 != 1) return;
    chp_report::info(test_name, $sformatf(
                     "channel %0d packet %0d: generation %0d, %0d ms, locks %03b, C/N0 word %0d, sample %0d",
                     channel, packets_seen[channel].size(), packet.generation, packet.length_ms, packet.locks,
                     packet.cn0, packet.sample_time));
  endfunction

  // Loop trace of one channel against its satellite (+trace_channel=<n>)
  int trace_channel = -1;

  function automatic real wrapped(real value, real period);
    return value - $floor(value / period + 0.5) * period;
  endfunction

  // Replica errors at the start of the model's current code period: code and carrier phase (signal
  // minus replica) and the rate errors of the active words
  function automatic string replica_errors(int channel);
    ref_track_nco_pkg::ref_track_nco_channel state = track.nco.channels[channel];
    chp_satellite sat = satellites[channel];
    longint sample = state.period_start;
    real code_error;
    real phase_error;
    real frequency_error;
    real code_rate_error;
    if (sat == null || !state.running) return "";
    code_error = wrapped(sat.code_phase_at(sample + offset) - real'(state.code_phase) / NcoScale, real'(CodeLength));
    phase_error = wrapped(sat.carrier_cycles_at(sample + offset) - real'(state.carrier[31:0]) / NcoScale, 1.0);
    frequency_error = real'(state.carrier_freq) * SampleRateHz / NcoScale - sat.doppler_hz;
    code_rate_error = (real'(state.code_rate) - 2147483648.0) * SampleRateHz / NcoScale -
        sat.doppler_hz / CarrierCyclesPerChip;
    return $sformatf("code %0.4f chip (replica at %0.3f of a sample), phase %0.3f cycle, frequency %0.2f Hz, code rate %0.3f chip/s",
                     code_error, real'(state.code_phase[30:0]) / 2147483648.0, phase_error, frequency_error,
                     code_rate_error);
  endfunction

  function automatic void trace_packet(packet_t packet);
    if (int'(packet.channel) != trace_channel) return;
    chp_report::info("trace", $sformatf(
                     "packet g%0d e%0d %0d ms: pll %0.4f, fll %0.4f, dll %0.4f (valid %03b), locks %03b, C/N0 %0.1f; %s",
                     packet.generation, packet.epoch, packet.length_ms, real'(packet.pll_error) / 65536.0,
                     real'(packet.fll_error) / 65536.0, real'(packet.dll_error) / 32768.0, packet.disc_valid,
                     packet.locks, real'(packet.cn0) / 256.0, replica_errors(int'(packet.channel))));
  endfunction

  function automatic void check(bit ok, string what);
    if (!ok) chp_report::error(test_name, what);
  endfunction

  function automatic longint now();
    return longint'(dut.core.time_bus.sample_index);
  endfunction

  task automatic wait_ms(int count);
    env.cycles(count * 81_840);
  endtask

  task automatic write_page(int channel, page_word_t word, logic [31:0] data);
    env.host.write_ok(chp_host::page_address(channel, int'(word)), data);
  endtask

  task automatic write_seq(logic [9:0] register, logic [31:0] data);
    env.host.write_ok(WindowSeq + 16'(register), data);
    case (register)
      SeqPullInWord: pull_in_word = data;
      SeqNh20Word: nh20_word = data;
      SeqLossWord: loss_word = data;
      default: begin
        for (int step = 0; step < SeqTrackSteps; step++) begin
          if (register == SeqTrackWord0 + 10'(4 * step)) track_word[step] = data;
        end
      end
    endcase
  endtask

  task automatic read_seq(logic [9:0] register, output logic [31:0] data);
    env.host.read_ok(WindowSeq + 16'(register), data);
  endtask

  // Host settings of a channel under sequencer control, committed while it is idle
  task automatic program_channel(int channel, int prn, bit gains_for_load = 0, int cn0_shift = 3,
                                 int frequency_shift = 2);
    loop_gains_t fll = fll_gains(gains_for_load ? 10.0 : 40.0, 1.0e-3, !gains_for_load, 20.0,
                                 gains_for_load ? 0.0 : 1.0 / 115.0);

    // The host's PLL gains serve 1 ms tracking in the tests whose stage words name no gain set. A
    // 25 Hz loop designed at 1 ms settles from any phase within about 50 ms. Keep the FLL assist small, because at 1 ms an assist of 0.05 Hz per Hz
    // puts a closed-loop pole near 10 rad/s, and the phase error then decays too slowly for the dwell.
    loop_gains_t pll = pll2_gains(25.0, 1.0e-3, 0.02, 10.0);
    write_page(channel, PageXaTaps, 32'(XaTapsL5));
    write_page(channel, PageXaInit, 32'(LfsrAllOnes));
    write_page(channel, PageXbiTaps, 32'(XbTapsL5));
    write_page(channel, PageXbiInit, 32'(chp_l5_code::xb_init(0, prn)));
    write_page(channel, PageXbqTaps, 32'(XbTapsL5));
    write_page(channel, PageXbqInit, 32'(chp_l5_code::xb_init(1, prn)));
    write_page(channel, PageCodeLengths, (32'(XaShortCycle) << XaShortLsb) | 32'(CodeLength));
    write_page(channel, PageCorrCtrl, (32'd2 << NoiseDelayLsb) | (32'd8 << SpacingLsb));

    // Pull-in runs in coarse mode, where the sign hypothesis flips the prompt with every data and
    // NH10 transition. Use the two-quadrant FLL, because the four-quadrant one sees each flip as
    // half a cycle and never reports a frequency lock.
    write_page(channel, PageIntegCtrl, (1 << FllDiscLsb) | (int'(CombinePilot) << CombineLsb) | (1 << PilotMsLsb) | 1);

    // Smooth both lock detectors by 1/4 instead of the reset 1/8. The frequency detector then falls
    // below its threshold from the start value within about ten 1 ms packets instead of twenty,
    // which the loss test's two pull-ins need, and the phase detector passes 0.8 within the 15 ms
    // dwell of tracking step 0 once the PLL has settled.
    write_page(channel, PageLockCtrl, 32'(frequency_shift << 4) | 32'h2);
    write_page(channel, PageLockThresholds, 32'h1000_6666);
    write_page(channel, PageCn0Ctrl, 32'h1A00_0000 | 32'(cn0_shift));
    write_page(channel, WordLoopCtrl, 32'(LoopFll) | (32'(fll.dll) << DllEnableBit));
    write_page(channel, WordF1, fp32_from_real(fll.f1));
    write_page(channel, WordF2, fp32_from_real(fll.f2));
    write_page(channel, WordG1, fp32_from_real(pll.g1));
    write_page(channel, WordG2, fp32_from_real(pll.g2));
    write_page(channel, WordG3, 32'd0);
    write_page(channel, WordFa1, fp32_from_real(pll.fa1));
    write_page(channel, WordFa2, 32'd0);
    write_page(channel, WordD1, fp32_from_real(fll.d1));
    write_page(channel, WordD2, 32'd0);
    write_page(channel, WordA, fp32_from_real(fll.aid));
    env.host.commit(channel, 3'b111);
  endtask

  // Ten words of a global gain set in page order, written to the loop window and to the model
  task automatic write_gain_set(int set, loop_gains_t gains);
    logic [9:0] base = set == 1 ? LoopGainSet1 : set == 2 ? LoopGainSet2 : LoopGainSet3;
    fp32_t words[10] = '{fp32_from_real(gains.f1), fp32_from_real(gains.f2), fp32_from_real(gains.g1),
                         fp32_from_real(gains.g2), fp32_from_real(gains.g3), fp32_from_real(gains.fa1),
                         fp32_from_real(gains.d1), fp32_from_real(gains.aid), fp32_from_real(gains.fa2),
                         fp32_from_real(gains.d2)};
    foreach (words[k]) begin
      env.host.write_ok(WindowLoop + 16'(base) + 16'(4 * k), words[k]);
      track.loop.set_gain(set, WordF1 + page_word_t'(k), words[k]);
    end
  endtask

  // Give every stage its own loop: a wide FLL for the 1 ms pull-in and NH20 search (set 1), the 25 Hz
  // PLL2 for tracking at 1 ms (set 2), and a 10 Hz PLL3 designed in discrete time for 20 ms for the
  // last tracking step (set 3)
  task automatic setup_stage_loops();
    loop_gains_t pull_in = fll_gains(40.0, 1.0e-3, 1, 20.0, CarrierAid);
    loop_gains_t wide = pll2_gains(25.0, 1.0e-3, 0.02, 20.0);
    loop_gains_t narrow = '{default: 0};
    real bandwidth;
    bit stable;

    // Run the FLL at first order, so that it leaves the rate integrator a at zero. The PLL2 of step 0
    // does not use a, and the PLL3 of step 1 takes it over, so the noise that a second-order FLL
    // leaves there (about -39 Hz/s) pulls the 10 Hz loop out of phase lock.
    pull_in.f2 = 0.0;
    loop_model_pkg::design_pll(3, TrackBandwidthHz, TrackPeriodS, DumpWaitS, narrow.g1, narrow.g2, narrow.g3);
    bandwidth = loop_model_pkg::realized_bandwidth(narrow.g1, narrow.g2, narrow.g3, TrackPeriodS, DumpWaitS, 4000,
                                                   stable);
    narrow.d1 = 10.0;
    narrow.aid = CarrierAid;
    chp_report::info(test_name, $sformatf(
                     "20 ms PLL3: G1 %0.4f Hz/cycle, G2 %0.5f Hz/cycle, G3 %0.4f Hz/s/cycle, realized %0.3f Hz",
                     narrow.g1, narrow.g2, narrow.g3, bandwidth));
    check(stable && bandwidth > 0.99 * TrackBandwidthHz && bandwidth < 1.01 * TrackBandwidthHz,
          $sformatf("20 ms PLL3 realizes %0.3f Hz, designed for %0.1f Hz", bandwidth, TrackBandwidthHz));
    write_gain_set(1, pull_in);
    write_gain_set(2, wide);
    write_gain_set(3, narrow);
    write_seq(SeqPullInWord, 32'h8301_0100 | (32'd1 << StageGainSetLsb));
    write_seq(SeqNh20Word, 32'h8101_0100 | (32'd1 << StageGainSetLsb));
    write_seq(SeqTrackWord0, 32'h9101_0101 | (32'd2 << StageGainSetLsb));
    write_seq(SeqTrackWord0 + 4, 32'h8114_1401 | (32'(LoopPll3) << StageLoopTypeLsb) | (32'd3 << StageGainSetLsb));
  endtask

  // Satellite on the code grid of the model, at a Doppler and C/N0
  function automatic chp_satellite add_satellite(int prn, real doppler_hz, real cn0_dbhz, real phase_chips);
    chp_satellite sat = new(prn);
    sat.doppler_hz = doppler_hz;
    sat.cn0_dbhz = cn0_dbhz;
    sat.code_phase_chips = 50.0 * real'(CodeLength) + phase_chips;
    env.fe.add_satellite(sat);
    return sat;
  endfunction

  // Rings of every source, records of the sequencer on ring 3 by the reset ring map
  task automatic dma_write(int offset_bytes, logic [31:0] data);
    env.host.write_ok(WindowDma + 16'(offset_bytes), data);
    dma.model.write_register(offset_bytes, data);
  endtask

  task automatic setup_rings();
    for (int ring = 0; ring < ref_dma_pkg::NumRings; ring++) begin
      int base = ref_dma_pkg::RingRegisters + ring * ref_dma_pkg::RingStride;
      logic [39:0] address = EventRingBase - 40'(EventRing - ring) * 40'h10_0000;
      dma_write(base + ref_dma_pkg::RingBaseLo, address[31:0]);
      dma_write(base + ref_dma_pkg::RingBaseHi, 32'(address[39:32]));
      dma_write(base + ref_dma_pkg::RingSize, EventRingSize);
      dma_write(base + ref_dma_pkg::RingControl, 32'd1);
    end
  endtask

  // Acquisition result on the core's idle stream end, as the acquisition engine would give it
  task automatic inject_result(acq_result_t result);
    @(negedge clk);
    force dut.core.acq_results.payload = result;
    force dut.core.acq_results.valid = 1'b1;
    @(posedge clk);
    while (!dut.core.acq_results.ready) @(posedge clk);
    @(negedge clk);
    release dut.core.acq_results.valid;
    release dut.core.acq_results.payload;
  endtask

  function automatic real size_of(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real triangle(real chips);
    return size_of(chips) < 1.0 ? 1.0 - size_of(chips) : 0.0;
  endfunction

  function automatic real sinc(real x);
    return x == 0.0 ? 1.0 : $sin(x) / x;
  endfunction

  function automatic logic [31:0] power_word(real amplitude);
    return 32'(longint'(100_000.0 * amplitude * amplitude + 0.5));
  endfunction

  // Search result from the satellite's truth: the snapshot sample centred mid-chip on chip 0
  // rounded to a sample, with snapshot sample m centred on the chip 0.75 before the one at receiver
  // time snapshot + 2m, the true Doppler a given distance above the bin centre, and noise-free powers
  // of the triangular code correlation and of a 1 ms coherent block in the neighbouring lags and
  // half bins
  function automatic acq_result_t search_result(int channel, chp_satellite sat, longint snapshot,
                                                real bin_miss_hz);
    acq_result_t result = '0;
    real chips = sat.code_phase_at(snapshot + offset);
    real peak_sample = 1.25 - chips - $floor((1.25 - chips) / real'(CodeLength)) * real'(CodeLength);
    longint lag = longint'($floor(peak_sample + 0.5));
    real delta = peak_sample - real'(lag);
    real code[3] = '{triangle(-1.0 - delta), triangle(delta), triangle(1.0 - delta)};
    real doppler[3];

    for (int k = 0; k < 3; k++) doppler[k] = sinc(Pi * (bin_miss_hz - 250.0 * real'(k - 1)) * 1.0e-3);
    result.named_channel = 1'b1;
    result.channel = channel_t'(channel);
    result.snapshot_time = rx_time_t'(snapshot);
    result.lag = LagWidth'(lag % CodeLength);
    result.carrier_freq = carrier_word(sat.doppler_hz - bin_miss_hz);
    result.peak_power = power_word(code[1] * doppler[1]);
    result.early_power = power_word(code[0] * doppler[1]);
    result.late_power = power_word(code[2] * doppler[1]);
    result.below_power = power_word(code[1] * doppler[0]);
    result.above_power = power_word(code[1] * doppler[2]);
    result.floor_power = 32'd100;
    return result;
  endfunction

  // Code and Doppler error of a handoff answer against the satellite at the answer's start sample
  function automatic void answer_error(handoff_result_t answer, chp_satellite sat, output real code_error,
                                       output real doppler_error);
    real chips = sat.code_phase_at(longint'(answer.start_time) + offset);
    real past_epoch = chips - $floor(chips / real'(CodeLength) + 0.5) * real'(CodeLength);
    code_error = real'(answer.code_fraction) / NcoScale - past_epoch;
    doppler_error = real'(answer.carrier_freq) * SampleRateHz / NcoScale - sat.doppler_hz;
  endfunction

  // Handoff program of the loop document, for a bit-exact check of every answer
  localparam fp32_t KHzWord = 32'h3B9C_18F0;
  localparam fp32_t KRateWord = 32'h4351_EB92;
  localparam fp32_t KCodeDoppler = 32'h2FE9_A67B;
  localparam fp32_t KCodeWord = 32'h3FE9_A67B;
  localparam fp32_t KTwo24 = 32'h4B80_0000;
  localparam fp32_t KCodeLength = 32'h461F_D800;
  localparam fp32_t KOne = 32'h3F80_0000;
  localparam fp32_t KLeadEven = 32'h3FA0_0000;
  localparam fp32_t KLeadOdd = 32'h3FE0_0000;
  localparam longint PeriodSamples = 20_460;
  localparam longint Two24 = 64'd1 << 24;

  bit handoff_fault;

  function automatic fp32_t checked(fp32_t value);
    if (fp32_is_special(value)) handoff_fault = 1;
    return value;
  endfunction

  function automatic fp32_t add32(fp32_t x, fp32_t y);
    return checked(fp32_add(x, y));
  endfunction

  function automatic fp32_t sub32(fp32_t x, fp32_t y);
    return checked(fp32_sub(x, y));
  endfunction

  function automatic fp32_t mul32(fp32_t x, fp32_t y);
    return checked(fp32_mul(x, y));
  endfunction

  function automatic fp32_t rcp32(fp32_t x);
    return checked(fp32_rcp(x));
  endfunction

  // Round to an integer and note a clamp as a fault
  function automatic longint fix32(fp32_t x);
    real value = fp32_to_real(x);
    if (fp32_is_special(x) || value >= 2147483647.5 || value < -2147483648.5) handoff_fault = 1;
    return fp32_to_int_nearest(x, 32);
  endfunction

  function automatic fp32_t power32(logic [31:0] power);
    return fp32_from_int(longint'(power >> 1));
  endfunction

  // Centroid offset of three equally spaced powers
  function automatic fp32_t centroid(fp32_t gain, fp32_t low, fp32_t centre, fp32_t high);
    return mul32(gain, mul32(sub32(high, low), rcp32(add32(add32(add32(low, high), centre), KOne))));
  endfunction

  function automatic handoff_result_t reference_answer(handoff_request_t request);
    handoff_result_t answer = '0;
    acq_result_t result = request.result;
    longint span = longint'(request.start_time) - longint'(result.snapshot_time);
    longint residue;
    longint chips;
    longint left;
    longint y;
    longint u;
    longint v;
    longint r;
    longint w;
    longint n;
    int period_step = 0;
    fp32_t code_offset;
    fp32_t doppler_offset;
    fp32_t f;
    fp32_t x;
    fp32_t d;
    fp32_t e;

    answer.channel = request.channel;
    answer.task_num = request.task_num;
    answer.start_time = request.start_time;
    handoff_fault = 0;
    if (request.start_time <= result.snapshot_time || span >= Two24 || result.lag >= LagWidth'(CodeLength)) begin
      answer.fault = 1'b1;
      return answer;
    end

    // Whole chips in integers from the chip at the snapshot, the Doppler term in binary32. The sum
    // after the epoch sample is the chip before.
    residue = span % (2 * PeriodSamples);
    chips = (CodeLength - longint'(result.lag)) + residue / 2;
    code_offset = centroid(32'h3FA0_0000, power32(result.late_power), power32(result.peak_power),
                           power32(result.early_power));
    doppler_offset = centroid(32'h4469_8000, power32(result.below_power), power32(result.peak_power),
                              power32(result.above_power));
    f = add32(mul32(fp32_from_int(longint'(result.carrier_freq)), KHzWord), doppler_offset);
    answer.carrier_freq = 32'(fix32(mul32(f, KRateWord)));
    answer.code_rate = 32'(fix32(mul32(f, KCodeWord))) + 32'h8000_0000;
    x = add32(add32(mul32(fp32_from_int(span), mul32(f, KCodeDoppler)), code_offset), span % 2 == 1 ? KLeadOdd : KLeadEven);
    y = fix32(mul32(x, KTwo24));

    // Samples to the next code epoch
    left = CodeLength - chips % CodeLength;
    d = mul32(f, KCodeDoppler);
    e = mul32(add32(add32(d, d), add32(d, d)), rcp32(add32(add32(d, d), KOne)));
    u = fix32(mul32(sub32(mul32(fp32_from_int(left), KTwo24), mul32(x, KTwo24)), e));
    v = fix32(mul32(mul32(e, KCodeLength), KTwo24));
    r = left * Two24 - y;
    if (r < 0) begin
      r += CodeLength * Two24;
      period_step = 1;
    end else if (r >= CodeLength * Two24) begin
      r -= CodeLength * Two24;
      period_step = -1;
    end
    w = u + period_step * v;
    n = 2 * r - w;
    if (handoff_fault) begin
      answer = '0;
      answer.channel = request.channel;
      answer.task_num = request.task_num;
      answer.start_time = request.start_time;
      answer.fault = 1'b1;
      return answer;
    end
    answer.start_time = request.start_time + rx_time_t'((n + Two24 - 1) >>> 24);
    answer.code_chip = '0;
    answer.code_fraction = 32'(((-n) & (Two24 - 1)) << 7);
    return answer;
  endfunction

  // Check every answer of the loop engine's handoff program, against the budget for search results
  function automatic void check_answer(handoff_result_t answer);
    int channel = int'(answer.channel);
    real code_error;
    real doppler_error;
    handoff_request_t request;
    bit found = 0;

    foreach (handoff_seen[k]) begin
      if (handoff_seen[k].channel == answer.channel && handoff_seen[k].task_num == answer.task_num) begin
        request = handoff_seen[k];
        found = 1;
      end
    end
    check(found, $sformatf("handoff answer for channel %0d tag %0d without a request", channel, answer.task_num));
    if (found) begin
      handoff_result_t expected = reference_answer(request);
      check(answer == expected, $sformatf("channel %0d handoff answer\n   got      %p\n   expected %p\n   request  %p",
                                          channel, answer, expected, request));
    end
    check(!answer.fault && answer.code_chip == '0, $sformatf("channel %0d: handoff answer faulted or not at chip 0",
                                                             channel));
    if (!found || satellites[channel] == null) return;
    answer_error(answer, satellites[channel], code_error, doppler_error);
    if (request.result.floor_power == 0) begin
      chp_report::info(test_name, $sformatf(
                       "channel %0d reacquisition from the anchor starts at sample %0d, %0.3f chip and %0.2f Hz off",
                       channel, answer.start_time, code_error, doppler_error));
      return;
    end
    chp_report::info(test_name, $sformatf(
                     "channel %0d handoff starts at sample %0d, %0.3f chip and %0.2f Hz off (budget %0.2f, %0.0f)",
                     channel, answer.start_time, code_error, doppler_error, CodeBudgetChips, DopplerBudgetHz));
    check(code_error <= CodeBudgetChips && code_error >= -CodeBudgetChips,
          $sformatf("channel %0d: handoff code error %0.3f chip over budget", channel, code_error));
    check(doppler_error <= DopplerBudgetHz && doppler_error >= -DopplerBudgetHz,
          $sformatf("channel %0d: handoff Doppler error %0.2f Hz over budget", channel, doppler_error));
    if (size_of(code_error) > worst_code_error) worst_code_error = size_of(code_error);
    if (size_of(doppler_error) > worst_doppler_error) worst_doppler_error = size_of(doppler_error);
    budget_checks++;
  endfunction

  // Sequencer event records, as offered and as read back from host memory
  typedef struct {
    int channel;
    int generation;
    int new_stage;
    int old_stage;
    int cause;
    int step;
    int nh_phase;
    longint sample_index;
  } stage_record_t;

  function automatic stage_record_t unpack_record(logic [63:0] word[4]);
    stage_record_t item;
    item.channel = int'(word[0][55:48]);
    item.generation = int'(word[0][47:40]);
    item.sample_index = longint'(word[1]);
    item.new_stage = int'(word[2][10:8]);
    item.old_stage = int'(word[2][14:12]);
    item.cause = int'(word[2][20:16]);
    item.step = int'(word[2][26:24]);
    item.nh_phase = int'(word[3][4:0]);
    return item;
  endfunction

  task automatic read_stage_records(output stage_record_t records[$]);
    logic [31:0] write_index;
    int base = ref_dma_pkg::RingRegisters + EventRing * ref_dma_pkg::RingStride;
    records.delete();
    env.host.read_ok(WindowDma + 16'(base + ref_dma_pkg::RingWriteIndex), write_index);
    for (int slot = 0; slot < int'(write_index); slot++) begin
      logic [63:0] word[4];
      logic [39:0] address = EventRingBase + 40'(slot * ref_dma_pkg::SlotBytes);
      for (int n = 0; n < 4; n++) word[n] = env.memory.read64(address + 40'(8 * n));
      if (word[0][63:56] != 8'h04) continue;
      records.push_back(unpack_record(word));
    end
  endtask

  stage_record_t records_cache[$];
  always @(posedge clk) begin
    if (env != null && control.rst_n && dut.core.seq_event_records.valid
        && dut.core.seq_event_records.ready) begin
      logic [63:0] word[4];
      record_header_t header;
      header = dut.core.seq_event_records.record.header;
      word[0] = {8'(header.record_type), 8'(header.channel), header.generation, 40'd0};
      word[1] = 64'(dut.core.seq_event_records.record.time_stamp);
      word[2] = dut.core.seq_event_records.record.payload[0];
      word[3] = dut.core.seq_event_records.record.payload[1];
      records_cache.push_back(unpack_record(word));
    end
  end

  // Compare one channel's causes with the expected list and print them
  function automatic void check_causes(stage_record_t records[$], int channel, int expected[$],
                                       output stage_record_t mine[$]);
    string seen = "";
    mine.delete();
    foreach (records[k]) begin
      if (records[k].channel == channel) begin
        mine.push_back(records[k]);
        seen = {seen, $sformatf(" %0d(%0d>%0d g%0d)", records[k].cause, records[k].old_stage,
                                records[k].new_stage, records[k].generation)};
      end
    end
    chp_report::info(test_name, $sformatf("channel %0d records, cause(old>new generation):%s", channel, seen));
    check(mine.size() == expected.size(), $sformatf("channel %0d: %0d stage records, expected %0d", channel,
                                                    mine.size(), expected.size()));
    foreach (expected[k]) begin
      if (k < mine.size()) begin
        check(mine[k].cause == expected[k], $sformatf("channel %0d record %0d has cause %0d, expected %0d",
                                                      channel, k, mine[k].cause, expected[k]));
      end
    end
  endfunction

  function automatic int count_cause(int channel, int cause);
    int count = 0;
    foreach (records_cache[k]) if (records_cache[k].channel == channel && records_cache[k].cause == cause) count++;
    return count;
  endfunction

  // Wait until a channel has sent a record with the cause, or a limit
  task automatic wait_for_cause(int channel, int cause, int count, int limit_ms);
    for (int ms = 0; ms < limit_ms; ms++) begin
      if (count_cause(channel, cause) >= count) return;
      wait_ms(1);
    end
    chp_report::error(test_name, $sformatf("channel %0d: cause %0d not seen %0d times in %0d ms", channel,
                                           cause, count, limit_ms));
  endtask

  // Sequencer commit against the stage table: the stage register of the channel's latest recorded
  // stage, the NH20 phase in tracking, and the handoff answer in a start
  int commits_checked;
  logic [31:0] last_stage_word[MaxChannels] = '{default: '0};

  function automatic void check_commit(seq_commit_t commit);
    int channel = int'(commit.channel);
    stage_record_t latest;
    bit found = 0;
    int stage = int'(commit.words[0][StageLsb+:StageWidth]);
    bit start = commit.words[0][StageHandoffStartBit];
    logic [31:0] expected;
    string where = $sformatf("channel %0d commit of stage %0d", channel, stage);

    foreach (records_cache[k]) begin
      if (records_cache[k].channel == channel && records_cache[k].new_stage != int'(StageHandoff)) begin
        latest = records_cache[k];
        found = 1;
      end
    end
    check(found, {where, ": no stage record before it"});
    if (!found) return;
    check(stage == latest.new_stage, $sformatf("%s: latest record enters stage %0d", where, latest.new_stage));

    case (stage)
      int'(StagePullIn): expected = {pull_in_word[31:8], 8'(StagePullIn)};
      int'(StageNh20Search): expected = {nh20_word[31:8], 8'(StageNh20Search)};
      int'(StageLoss): expected = {loss_word[31:8], 8'(StageLoss)};
      int'(StageTrack): expected = {track_word[latest.step][31:8], 8'(StageTrack)} | (32'd1 << NhKnownBit);
      default: expected = 32'd0;
    endcase
    if (start) expected[StageHandoffStartBit] = 1'b1;
    check(commit.words[0] == expected, $sformatf("%s: stage word %h, expected %h", where, commit.words[0], expected));
    check(commit.words[1] == (stage == int'(StageTrack) ? 32'(latest.nh_phase) : 32'd0),
          $sformatf("%s: NH phase word %h", where, commit.words[1]));
    // Hold for an NH20 boundary a start and any commit that can change the coherent lengths
    begin
      logic [4:0] data_ms = commit.words[0][StageDataMsLsb+:5];
      logic [6:0] pilot_ms = commit.words[0][StagePilotMsLsb+:7];
      bit kept = data_ms != '0 && pilot_ms != '0 && data_ms == last_stage_word[channel][StageDataMsLsb+:5]
          && pilot_ms == last_stage_word[channel][StagePilotMsLsb+:7];
      check(commit.groups == {1'b1, start || !kept, start}, $sformatf("%s: groups %b", where, commit.groups));
      last_stage_word[channel] = commit.words[0];
    end
    check(!start || (stage == int'(StagePullIn) && latest.cause == 3), {where, ": start outside a handoff"});

    // Start words from the channel's last handoff answer
    if (start) begin
      handoff_result_t answer = '0;
      foreach (answers_seen[k]) if (answers_seen[k].channel == commit.channel) answer = answers_seen[k];
      check(commit.words[2] == answer.start_time[31:0] && commit.words[3] == answer.start_time[63:32] &&
            commit.words[4] == 32'(answer.carrier_freq) && commit.words[5] == 32'(answer.code_chip) &&
            commit.words[6] == answer.code_fraction && commit.words[7] == answer.code_rate,
            {where, ": start words differ from the handoff answer"});
    end
    commits_checked++;
  endfunction

  // Lock-change events predicted from the packets, which the tracking model checks
  logic [2:0] packet_locks[MaxChannels];
  task_num_t packet_task[MaxChannels];
  bit packet_task_known[MaxChannels];
  event_t lock_events_due[MaxChannels][$];
  event_t lock_events_seen[MaxChannels][$];
  int lock_events_checked;
  int nh20_events[MaxChannels];

  function automatic void expect_lock_event(packet_t packet);
    int channel = int'(packet.channel);
    event_t item;
    if (!packet_task_known[channel] || packet_task[channel] != packet.task_num) packet_locks[channel] = 3'b000;
    packet_task[channel] = packet.task_num;
    packet_task_known[channel] = 1;
    if (packet.locks == packet_locks[channel]) return;
    packet_locks[channel] = packet.locks;
    item = '0;
    item.kind = EventLockChange;
    item.channel = packet.channel;
    item.generation = packet.generation;
    item.data = 32'(packet.locks);
    lock_events_due[channel].push_back(item);
    match_lock_events(channel);
  endfunction

  function automatic void match_lock_events(int channel);
    while (lock_events_due[channel].size() > 0 && lock_events_seen[channel].size() > 0) begin
      event_t due = lock_events_due[channel].pop_front();
      event_t seen = lock_events_seen[channel].pop_front();
      check(seen == due, $sformatf("channel %0d lock event: got %p, expected %p", channel, seen, due));
      lock_events_checked++;
    end
  endfunction

  // The decided NH20 phase must put the dump on the satellite's own NH20 chip
  function automatic void check_idu_event(event_t item);
    int channel = int'(item.channel);
    if (item.kind == EventLockChange) begin
      lock_events_seen[channel].push_back(item);
      match_lock_events(channel);
    end else if (item.kind == EventNh20Found && item.data[16] && satellites[channel] != null) begin
      dump_t dump = last_dump[channel];
      longint epoch = satellites[channel].epoch_at(longint'(dump.sample_time) + offset - SamplesPerMs / 2);
      int truth = int'((epoch - longint'(dump.epoch)) % 20);
      if (truth < 0) truth += 20;
      nh20_events[channel]++;
      chp_report::info(test_name, $sformatf("channel %0d NH20 phase %0d decided, signal phase %0d", channel,
                                            item.data[4:0], truth));
      check(int'(item.data[4:0]) == truth, $sformatf("channel %0d: NH20 phase %0d, signal phase %0d", channel,
                                                    item.data[4:0], truth));
    end
  endfunction

  function automatic void check_lock_events_drained();
    for (int channel = 0; channel < NumChannels; channel++) begin
      check(lock_events_seen[channel].size() == 0 && lock_events_due[channel].size() <= 1,
            $sformatf("channel %0d: %0d lock events unexplained, %0d not sent", channel,
                      lock_events_seen[channel].size(), lock_events_due[channel].size()));
    end
    chp_report::info(test_name, $sformatf("%0d lock events and %0d commits checked", lock_events_checked,
                                          commits_checked));
  endfunction

  // Common sequencer settings of the cascade tests
  task automatic setup_sequencer(int pull_in_ms, int nh20_ms, int dwell0_ms, int lead_ms = 3);
    write_seq(SeqHandoffTimeout, 4);
    write_seq(SeqPullInTimeout, pull_in_ms);
    write_seq(SeqNh20Timeout, nh20_ms);
    write_seq(SeqSearchTimeout, 3);
    write_seq(SeqStartLead, lead_ms * SamplesPerMs);
    write_seq(SeqTrackDwell0, dwell0_ms);
    write_seq(SeqControl, 32'd1 << SeqAutoHandoffBit);

    // Decide the NH20 phase on one period, which is plenty at 50 dB-Hz
    env.host.write_ok(WindowIdu + 16'(IduNh20Ctrl), 32'h0000_0180);
  endtask

  // Scoreboard of dumps, packets, rate writes, latches and records against the tracking model
  function automatic void start_tracking_model();
    track = new(env);
    env.subscribe(track);
  endfunction

  task automatic finish_tracking_model();
    track.check_drained(1);
    chp_report::info(test_name, track.summary());
    check(track.mismatches == 0, $sformatf("%0d tracking mismatches", track.mismatches));
    check(track.checked_packets > 0, "no packet checked against the tracking model");
    check_lock_events_drained();
  endtask

  task automatic finish_dma();
    env.memory.awready_percent = 100;
    env.memory.wready_percent = 100;
    env.cycles(20_000);
    chp_report::info(test_name, $sformatf("DMA: %0d records written, %0d model mismatches",
                                          dma.records_written, dma.errors()));
    check(dma.errors() == 0, $sformatf("%0d DMA mismatches", dma.errors()));
  endtask

  function automatic int long_packets_sent(int channel);
    int count = 0;
    foreach (packets_seen[channel][n]) if (packets_seen[channel][n].length_ms == 7'd20) count++;
    return count;
  endfunction

  // Two channels on one PRN from their own search results to 20 ms pilot tracking on a 10 Hz PLL
  task automatic test_track();
    int channels[2] = '{1, NumChannels - 2};
    real bin_miss[2] = '{240.0, -130.0};
    int expected[$] = '{2, 3, 5, 6, 9};
    stage_record_t records[$];

    start_tracking_model();
    satellites[channels[0]] = add_satellite(Prn, Doppler, 50.0, 3_000.25);
    satellites[channels[1]] = satellites[channels[0]];
    setup_rings();
    setup_sequencer(60, 80, 15);
    setup_stage_loops();
    foreach (channels[k]) program_channel(channels[k], Prn);
    wait_ms(1);
    foreach (channels[k]) begin
      acq_result_t result = search_result(channels[k], satellites[channels[k]], now() - 5_000 * (k + 1), bin_miss[k]);
      chp_report::info(test_name, $sformatf("search result for channel %0d: PRN %0d, lag %0d, %0.0f Hz off the bin centre",
                                            channels[k], Prn, result.lag, bin_miss[k]));
      inject_result(result);
    end

    // Run until both channels track at 20 ms and each has sent enough 20 ms packets
    foreach (channels[k]) wait_for_cause(channels[k], 9, 1, 130);
    foreach (channels[k]) begin
      chp_report::info(test_name, $sformatf("channel %0d enters 20 ms tracking with w %0.3f Hz and a %0.3f Hz/s",
                                            channels[k], fp32_to_real(track.loop.channels[channels[k]].w),
                                            fp32_to_real(track.loop.channels[channels[k]].a)));
    end
    for (int ms = 0; ms < 85 && !(long_packets_sent(channels[0]) >= track_long_packets
                                  && long_packets_sent(channels[1]) >= track_long_packets); ms++) begin
      wait_ms(1);
    end
    wait_ms(1);
    records = records_cache;
    foreach (channels[k]) begin
      stage_record_t mine[$];
      int channel = channels[k];
      int long_packets = 0;
      check_causes(records, channel, expected, mine);
      if (mine.size() == expected.size()) begin
        int first = mine[0].generation;
        int generations[5] = '{0, 0, 1, 2, 3};
        int stages[5] = '{StageHandoff, StagePullIn, StageNh20Search, StageTrack, StageTrack};
        foreach (generations[n]) begin
          check(mine[n].generation == (first + generations[n]) % 256, $sformatf(
                "channel %0d record %0d carries generation %0d, expected %0d", channel, n,
                mine[n].generation, (first + generations[n]) % 256));
          check(mine[n].new_stage == stages[n], $sformatf("channel %0d record %0d enters stage %0d, expected %0d",
                                                          channel, n, mine[n].new_stage, stages[n]));
        end
        check(mine[3].step == 0 && mine[4].step == 1, "tracking steps are not 0 then 1");
        check(mine[4].nh_phase == mine[3].nh_phase, "NH20 phase changed between the tracking steps");

        // Packets of the last generation are 20 ms pilot sums, and the 10 Hz loop keeps every lock flag
        // set from its second packet on
        foreach (packets_seen[channel][n]) begin
          packet_t packet = packets_seen[channel][n];
          if (int'(packet.generation) == (first + 4) % 256) begin
            check(packet.length_ms == 7'd20, $sformatf("channel %0d packet of generation %0d is %0d ms long",
                                                       channel, packet.generation, packet.length_ms));
            check(long_packets == 0 || packet.locks == 3'b111, $sformatf(
                  "channel %0d: 20 ms packet %0d holds locks %03b", channel, long_packets, packet.locks));
            long_packets++;
          end
        end
        chp_report::info(test_name, $sformatf("channel %0d: %0d packets of 20 ms in generation %0d", channel,
                                              long_packets, (first + 4) % 256));
        check(long_packets >= track_long_packets, $sformatf("channel %0d: %0d packets of the last generation, expected %0d",
                                                            channel, long_packets, track_long_packets));
        check(packets_seen[channel].size() > 0 && packets_seen[channel][$].locks == 3'b111,
              $sformatf("channel %0d: last packet does not hold every lock", channel));

        // The first dump of tracking ends at most two code periods after the NH20 decision
        begin
          longint delay = -1;
          foreach (packets_seen[channel][n]) begin
            if (int'(packets_seen[channel][n].generation) == (first + 3) % 256) begin
              delay = longint'(packets_seen[channel][n].sample_time) - mine[3].sample_index;
              break;
            end
          end
          chp_report::info(test_name, $sformatf("channel %0d: first tracking dump %0d samples after the NH20 decision",
                                                channel, delay));
          check(delay >= 0 && delay <= 2 * SamplesPerMs + SamplesPerMs / 100, $sformatf(
                "channel %0d: first tracking dump %0d samples after the NH20 decision, limit two code periods",
                channel, delay));
        end
      end
    end
    check(budget_checks == 2, $sformatf("%0d handoff answers checked against the budget, expected 2", budget_checks));

    // The tracking commit keeps the 1 ms lengths of the NH20 search, so it is not held for an NH20
    // boundary and switches before the search could decide again
    foreach (channels[k]) begin
      check(nh20_events[channels[k]] == 1, $sformatf("channel %0d: %0d NH20 phases decided, expected 1",
                                                     channels[k], nh20_events[channels[k]]));
    end
    chp_report::info(test_name, $sformatf("worst handoff error: %0.3f chip, %0.2f Hz", worst_code_error,
                                          worst_doppler_error));
    finish_tracking_model();
    finish_dma();
  endtask

  // Loss, a reacquisition that times out in handoff, then a second one back to tracking
  task automatic test_loss();
    int channel = 2;
    int expected[$] = '{2, 3, 5, 6, 10, 13, 11, 13, 3, 5, 6};
    stage_record_t records[$];
    stage_record_t mine[$];
    chp_satellite sat;

    start_tracking_model();
    sat = add_satellite(Prn + 1, -700.0, 50.0, 1_234.6);
    satellites[channel] = sat;
    setup_rings();

    // The C/N0 estimate is not smoothed, so that code lock clears in the first block after the loss
    setup_sequencer(40, 80, 0);
    write_seq(SeqTrackWord0 + 4, 32'd0);
    write_seq(SeqLossTime, 2);
    write_seq(SeqLimits, (32'd3 << SeqNh20RetriesLsb) | (32'd4 << SeqReacquisitionsLsb)
              | (32'd2 << SeqSearchShiftLsb) | (32'd4 << SeqLossMaskLsb));
    program_channel(channel, Prn + 1, 0, 0);
    wait_ms(1);
    inject_result(search_result(channel, sat, now() - 2_000, 180.0));
    wait_for_cause(channel, 6, 1, 120);
    wait_ms(3);

    // A reacquisition retasks a running channel. Its start commit queues behind the tracking commit
    // and the loss words of the lock loss and of the handoff timeout, each held for an NH20 boundary
    // of the old task, so it can wait three periods of 20 ms. A start sample that has passed by then
    // is refused, so lengthen the lead to 55 ms. The pull-in timer runs from the handoff answer, so it
    // must cover the lead as well. Write both now rather than before the first handoff, whose start
    // would otherwise come 52 ms later, because no transition of the channel is due until the loss.
    write_seq(SeqStartLead, 55 * SamplesPerMs);
    write_seq(SeqPullInTimeout, 100);

    // Satellite off, and the first reacquisition's answer hidden from the sequencer. Hide it by its
    // valid rather than by the sequencer's ready, because a forced ready is not seen by the
    // sequencer's own logic, which then takes the answer anyway.
    chp_report::info(test_name, "satellite off");
    sat.enabled = 0;
    force dut.core.handoff_results.valid = 1'b0;
    wait_for_cause(channel, 13, 1, 40);
    wait_for_cause(channel, 11, 1, 20);
    release dut.core.handoff_results.valid;
    chp_report::info(test_name, "handoff answers visible again");
    wait_for_cause(channel, 13, 2, 20);
    chp_report::info(test_name, "satellite on");
    sat.enabled = 1;

    // The second reacquisition starts from the anchor and finds the satellite
    if (handoff_seen.size() > 0) begin
      acq_result_t anchor = handoff_seen[handoff_seen.size()-1].result;
      real chips = sat.code_phase_at(longint'(anchor.snapshot_time) + offset);
      real into_epoch = chips - $floor(chips / real'(CodeLength) + 0.5) * real'(CodeLength);
      chp_report::info(test_name, $sformatf("anchor at sample %0d, %0.3f chips from the satellite's epoch",
                                            anchor.snapshot_time, into_epoch));
      check(anchor.named_channel && anchor.lag == 1 && anchor.peak_power == 6 && anchor.early_power == 0 &&
            anchor.late_power == 2 && anchor.below_power == 1 && anchor.above_power == 1 &&
            anchor.floor_power == 0, "anchor result fields differ from the sequencer document");
      check(into_epoch > -0.5 && into_epoch < 0.5, "anchor more than half a chip off the satellite's code epoch");
    end
    wait_for_cause(channel, 6, 2, 120);
    wait_ms(2);
    records = records_cache;
    check_causes(records, channel, expected, mine);

    check(budget_checks == 1, $sformatf("%0d handoff answers checked against the budget, expected 1", budget_checks));
    finish_tracking_model();
    finish_dma();
  endtask

  // Narrow search request of a channel: its last handoff's carrier and its committed generators
  function automatic void check_search(int channel, int prn);
    acq_request_t request;
    handoff_result_t answer;
    handoff_request_t handoff;
    int found = 0;
    foreach (search_seen[k]) begin
      if (search_seen[k].channel == channel_t'(channel)) begin
        request = search_seen[k];
        found++;
      end
    end
    foreach (answers_seen[k]) if (answers_seen[k].channel == channel_t'(channel)) answer = answers_seen[k];
    foreach (handoff_seen[k]) if (handoff_seen[k].channel == channel_t'(channel)) handoff = handoff_seen[k];
    check(found == 1, $sformatf("channel %0d: %0d narrow search requests, expected 1", channel, found));
    if (found != 1) return;
    foreach (search_seen[k])
      if (search_seen[k].channel == channel_t'(channel))
        chp_report::info(test_name, $sformatf("channel %0d: narrow search request taken at sample %0d", channel,
                                              search_taken[k]));
    check(request.bin_count == 6'd5 && (request.carrier_freq == answer.carrier_freq ||
                                        request.carrier_freq == handoff.result.carrier_freq) &&
          request.xbi_init == chp_l5_code::xb_init(0, prn) && request.xbq_init == chp_l5_code::xb_init(1, prn) &&
          request.code_length == ChipIndexWidth'(CodeLength),
          $sformatf("channel %0d: narrow search request differs from its last handoff and generator settings",
                    channel));
  endfunction

  // Wait until the acquisition engine has taken a channel's narrow search request, or a limit
  task automatic wait_for_search(int channel, int limit_ms);
    for (int ms = 0; ms < limit_ms; ms++) begin
      foreach (search_seen[k]) if (search_seen[k].channel == channel_t'(channel)) return;
      wait_ms(1);
    end
  endtask

  // NH20 search timeout on one channel and a pull-in timeout on another without a satellite, each
  // followed by a narrow search that times out too
  task automatic test_nh20_timeout();
    int channel = 3;
    int empty_channel = 5;
    int expected[$] = '{2, 3, 5, 11, 14, 16};
    int expected_empty[$] = '{2, 3, 11, 14, 16};
    stage_record_t records[$];
    stage_record_t mine[$];
    acq_result_t result = '0;
    int pull_in_ms = 40;

    void'($value$plusargs("pull_in_ms=%d", pull_in_ms));
    chp_report::info(test_name, $sformatf("pull-in timeout %0d ms", pull_in_ms));
    start_tracking_model();
    satellites[channel] = add_satellite(Prn + 2, 400.0, 50.0, 77.0);
    setup_rings();
    setup_sequencer(pull_in_ms, 3, 15);
    program_channel(channel, Prn + 2);

    // Keep the reset smoothing on the channel without a signal, where the shift of 2 lets noise alone
    // reach frequency lock within its pull-in time
    program_channel(empty_channel, Prn + 5, 0, 3, 3);
    wait_ms(1);
    inject_result(search_result(channel, satellites[channel], now() - 500, -60.0));

    // A result for a PRN that the front end does not send
    result.named_channel = 1'b1;
    result.channel = channel_t'(empty_channel);
    result.snapshot_time = rx_time_t'(now() - 500);
    result.lag = LagWidth'(4_321);
    result.carrier_freq = carrier_word(900.0);
    result.peak_power = 32'd1;
    result.early_power = 32'd1;
    result.late_power = 32'd1;
    result.below_power = 32'd1;
    result.above_power = 32'd1;
    inject_result(result);

    wait_for_cause(channel, 16, 1, 90);
    wait_for_cause(empty_channel, 16, 1, 90);

    // A request that waits behind the other channel's search stays offered, so the engine takes it
    // after the channel's own search timeout, which a short pull-in brings about
    wait_for_search(channel, 40);
    wait_for_search(empty_channel, 40);
    wait_ms(1);
    records = records_cache;
    check_causes(records, channel, expected, mine);
    check_causes(records, empty_channel, expected_empty, mine);
    check_search(channel, Prn + 2);
    check_search(empty_channel, Prn + 5);
    finish_tracking_model();
    finish_dma();
  endtask

  // All channels handed off onto about one start sample, in the sequencer's 1 ms FLL pull-in
  task automatic test_load();
    longint snapshot;
    longint start;
    int named = 0;
    int pull_ins = 0;
    int in_memory = 0;
    stage_record_t records[$];
    logic [31:0] transitions;
    logic [31:0] drops;

    start_tracking_model();
    void'(add_satellite(3, -2_300.0, 48.0, 100.1));
    void'(add_satellite(7, 1_700.0, 45.0, 4_000.4));
    setup_rings();
    setup_sequencer(1000, 1000, 0);
    write_seq(SeqStartLead, 12 * SamplesPerMs);
    for (int channel = 0; channel < NumChannels; channel++) program_channel(channel, channel % 10 + 1, 1);
    env.cycles(300);

    // Place every channel's code epoch on one sample past every request's start, within one period
    snapshot = now();
    start = snapshot + 12 * SamplesPerMs + 4_000;
    for (int channel = 0; channel < NumChannels; channel++) begin
      acq_result_t result = '0;
      real doppler = -4_000.0 + 170.0 * real'(channel);
      real rate = (ChipRateHz + doppler / CarrierCyclesPerChip) / SampleRateHz;
      real peak_sample = real'(start - snapshot) * rate + 1.25;
      peak_sample = peak_sample - $floor(peak_sample / real'(CodeLength)) * real'(CodeLength);
      result.named_channel = 1'b1;
      result.channel = channel_t'(channel);
      result.snapshot_time = rx_time_t'(snapshot);
      result.lag = LagWidth'(longint'($floor(peak_sample + 0.5)) % CodeLength);
      result.carrier_freq = carrier_word(doppler);
      result.peak_power = 32'd1;
      result.early_power = 32'd1;
      result.late_power = 32'd1;
      result.below_power = 32'd1;
      result.above_power = 32'd1;
      inject_result(result);
    end
    chp_report::info(test_name, $sformatf("%0d results placed to start near sample %0d", NumChannels, start));
    while (answers_seen.size() < NumChannels && now() < start) env.cycles(1_000);
    check(handoff_seen.size() == NumChannels, $sformatf("%0d handoff requests, expected %0d",
                                                        handoff_seen.size(), NumChannels));
    foreach (answers_seen[k]) begin
      longint distance = longint'(answers_seen[k].start_time) - start;
      check(distance >= -2 && distance <= 2, $sformatf("channel %0d starts at sample %0d, %0d from the others",
                                                       answers_seen[k].channel, answers_seen[k].start_time,
                                                       distance));
    end
    while (track.last_index < start + 8 * SamplesPerMs) env.cycles(1_000);

    chp_report::info(test_name, $sformatf(
                     "write-back latency: %0d rate writes, worst %0d cycles (%0.1f us), limit %0d cycles",
                     track.latency_count, track.latency_max, real'(track.latency_max) / 81.84,
                     track.latency_limit));
    check(track.latency_over == 0, $sformatf("%0d write-backs later than %0d cycles", track.latency_over,
                                             track.latency_limit));
    check(track.latency_count >= 7 * NumChannels, $sformatf("only %0d write-backs measured",
                                                           track.latency_count));
    for (int channel = 0; channel < NumChannels; channel++) begin
      logic [31:0] data;
      env.host.read_ok(WindowCorr + 16'('h200 + 4 * channel), data);
      check(data[15:0] == 16'd0, $sformatf("channel %0d: %0d overruns, %0d missed updates", channel,
                                           data[7:0], data[15:8]));
    end

    // Every transition offers one record, and a record the DMA drops is counted instead
    foreach (records_cache[k]) begin
      if (records_cache[k].cause == 2) named++;
      if (records_cache[k].cause == 3) pull_ins++;
    end
    chp_report::info(test_name, $sformatf("%0d named results and %0d handoffs done offered as records", named,
                                          pull_ins));
    check(named == NumChannels && pull_ins == NumChannels,
          $sformatf("%0d named-result and %0d handoff-done records offered, expected %0d each", named, pull_ins,
                    NumChannels));
    finish_tracking_model();
    finish_dma();
    read_seq(SeqTransitions, transitions);
    read_seq(SeqRecordDrops, drops);
    read_stage_records(records);
    foreach (records[k]) in_memory++;
    chp_report::info(test_name, $sformatf("%0d records offered, %0d in memory, %0d dropped", transitions,
                                          in_memory, drops));
    check(int'(transitions) == records_offered, $sformatf("SeqTransitions %0d, %0d records offered", transitions,
                                                          records_offered));
    check(int'(drops) == records_dropped, $sformatf("SeqRecordDrops %0d, %0d drops seen", drops, records_dropped));
    check(in_memory + int'(drops) == int'(transitions), $sformatf(
          "%0d records in memory and %0d dropped, %0d offered", in_memory, drops, transitions));
  endtask

  `include "chp_cascade_satellite_off.svh"

  // Tests of this testbench, which the harness leaves to it
  function automatic bit owns(string name);
    return name inside {"cascade_track", "cascade_loss", "cascade_nh20_timeout", "cascade_load48",
                        "cascade_satellite_off"};
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if (owns(test_name)) run_test();
  end

  task automatic run_test();
    void'($value$plusargs("max_errors=%d", chp_report::max_errors));
    void'($value$plusargs("trace_channel=%d", trace_channel));

    // Fewer 20 ms packets of the last tracking step on request, at least two so that a lock is checked
    void'($value$plusargs("long_packets=%d", track_long_packets));
    if (track_long_packets < 2) chp_report::fatal("harness", "+long_packets must be at least 2");

    env = new(antenna0, null, lite, master, control, NumChannels);
    dma = new(env);
    env.subscribe(dma);
    $assertoff;
    env.start();
    dma.start();
    env.hardware_reset(chp_random::range(4, 40));
    $asserton;
    env.wait_init_done();
    env.wait_alignment(offset);
    chp_report::info(test_name, $sformatf("%0d channels, design sample 0 is model sample %0d", NumChannels,
                                          offset));
    // Run each test in a fork of its own, because Verilator would otherwise inline every test into one
    // coroutine, which the C++ compiler takes minutes to build
    case (test_name)
      "cascade_track": begin
        fork
          test_track();
        join
      end
      "cascade_loss": begin
        fork
          test_loss();
        join
      end
      "cascade_nh20_timeout": begin
        fork
          test_nh20_timeout();
        join
      end
      "cascade_load48": begin
        fork
          test_load();
        join
      end
      "cascade_satellite_off": begin
        fork
          test_satellite_off();
        join
      end
    endcase
    chp_report::finish();
  endtask

  initial begin
    longint limit = 25_000_000;
    string name;
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("watchdog_cycles=%d", limit));
    if (owns(name)) begin
      repeat (limit) @(posedge clk);
      chp_report::fatal("harness", "watchdog");
    end
  end

endmodule
