// Pulse blanking top-level tests

package chp_blanking_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import ref_fe_pkg::*;
  import ref_track_fp32_pkg::*;
  import chp_track_tests::*;

  localparam logic [39:0] ExportBase = 40'h20_0000_0000;
  localparam real BaseRate = 1_000.0;
  localparam real BurstRate = 12_000.0;

  function automatic logic [15:0] fe_register(logic [9:0] offset);
    return WindowFe + 16'(offset);
  endfunction

  function automatic logic [15:0] snap_register(logic [9:0] offset);
    return WindowSnapshot + 16'(offset);
  endfunction

  // Lock flags of the tracked channel's packets, newest last
  class lock_watch extends chp_subscriber;
    int channel;
    lock_flags_t locks[$];
    longint times[$];

    function new(int channel);
      this.channel = channel;
    endfunction

    virtual function void packet(packet_t item);
      if (int'(item.channel) != channel) return;
      locks.push_back(item.locks);
      times.push_back(longint'(item.sample_time));
    endfunction
  endclass

  class blanking_bench;
    chp_env env;
    ref_fe_model model;
    string name;

    function new(chp_env env, ref_fe_model model, string name);
      this.env = env;
      this.model = model;
      this.name = name;
    endfunction

    // Stop the samples so that a setting applies from a tick the model knows
    task automatic pause();
      env.fe.stop();
      env.cycles(40);
    endtask

    task automatic check_duty(string label);
      logic [31:0] value;
      for (int a = 0; a < env.num_antennas; a++) begin
        env.host.read_ok(fe_register(FeBlankDutyBase + 10'(4 * a)), value);
        if (int'(value[15:0]) != model.duty[a] || value[31:16] != 0)
          chp_report::error(name, $sformatf("%s: FeBlankDuty of antenna %0d is %0d, model %0d", label, a, value,
                                            model.duty[a]));
      end
      chp_report::info(name, $sformatf("%s: blanking duty %0d of %0d ticks", label, model.duty[0], model.blank_window));
    endtask

    task automatic check_histogram(string label);
      logic [31:0] value;
      int wrong = 0;
      for (int a = 0; a < env.num_antennas; a++) begin
        for (int b = 0; b < int'(FeHistogramBins); b++) begin
          env.host.read_ok(fe_register(FeHistogramBase + 10'(FeHistogramStride * a + 4 * b)), value);
          if (value != model.histogram_bin(a, b)) begin
            wrong++;
            chp_report::error(name, $sformatf("%s: histogram antenna %0d bin %0d is %0d, model %0d", label, a, b, value,
                                              model.histogram_bin(a, b)));
          end
        end
      end
      chp_report::info(name, $sformatf("%s: histogram of antenna 0 %p, %0d bins wrong", label, model.histogram[0],
                                        wrong));
    endtask

    task automatic poll_snapshot(int bit_index, int limit_cycles, string what);
      logic [31:0] value;
      for (int waited = 0; ; waited += 1000) begin
        env.host.read_ok(snap_register(SnapEvents), value);
        if (value[bit_index]) return;
        if (waited >= limit_cycles) begin
          chp_report::error(name, $sformatf("%s never completed, SnapEvents 0x%08h", what, value));
          return;
        end
        env.cycles(1000);
      end
    endtask
  endclass

  // Closed-loop channel through a pulse burst with blanking on, a capture during the burst, and the
  // duty, histogram and capture counts against the front-end model
  task automatic test_dme(chp_env env, string name);
    track_bench bench = new(env, name);
    ref_fe_model model = new(env.fe, env.num_antennas);
    blanking_bench blanking = new(env, model, name);
    lock_watch watch = new(0);
    chp_dme_source dme = new();
    loop_gains_t pull_in = fll_gains(40.0, 1.0e-3, 1, 20.0, CarrierAid);
    loop_gains_t track_gains = pll2_gains(25.0, 2.0e-3, 0.05, 10.0);
    logic [31:0] integ_track = (int'(CombinePilot) << CombineLsb) | (2 << PilotMsLsb) | 1;
    real doppler = real'(chp_random::range(-3000, 3000));
    int hold_before = chp_random::range(0, 16);
    int hold_after = chp_random::range(8, 64);
    int capture_length = 2 * CodeLength;
    longint start;
    longint burst;
    logic [31:0] value;
    logic [31:0] high;
    longint capture_time;
    int expected_blanked;
    int missing;
    lock_flags_t held = '0;
    int kept = 0;
    int after_burst = 0;
    string flags;
    int mismatches = 0;
    real w_hz;

    // Restart from model sample 0 so that the model sees every tick from reset
    env.fe.history = 1;
    env.fresh_start();
    env.subscribe(model);
    env.subscribe(watch);
    bench.prepare();
    model.align(bench.offset);

    // Program the gain loop and the blanker with the samples stopped
    blanking.pause();
    model.blank_window = chp_random::range(2_000, 8_000);
    env.host.write_ok(fe_register(FeGainTarget), 32'd60);
    model.gain_target = 60;
    env.host.write_ok(fe_register(FeGainLoopShift), 32'd0);
    model.gain_shift = 0;
    env.host.write_ok(fe_register(FeBlankThreshold), 32'd7);
    model.blank_threshold = 7;
    env.host.write_ok(fe_register(FeBlankHold), (32'(hold_after) << FeHoldAfterLsb) | 32'(hold_before));
    model.hold_before = hold_before;
    model.hold_after = hold_after;
    env.host.write_ok(fe_register(FeBlankWindow), 32'(model.blank_window));
    env.host.write_ok(fe_register(FeBlankControl), 32'd1 << FeBlankEnable);
    model.blank_enable = 1;
    env.fe.resume();
    bench.info($sformatf("blanking at threshold 7, hold-off %0d before and %0d after, window %0d ticks", hold_before,
                         hold_after, model.blank_window));

    // Satellite under a steady pulse rate
    start = bench.now() + 20_000;
    void'(bench.satellite(1, doppler, start, 200, 0.2, 50.0));
    dme.amplitude = 30.0;
    dme.offset_hz = real'(chp_random::range(-900, 900)) * 1.0e3;
    dme.pairs_per_second = BaseRate;
    env.fe.add_interferer(dme);
    bench.setup_rings(256);
    bench.ring_service_loop(20_000);

    // Pull in with the FLL, then switch to the PLL with DLL
    bench.program_channel(0, 1, doppler + 20.0, start, 200, 32'd0, IntegPilot1ms, pull_in, 0);
    env.host.start(0);
    bench.info($sformatf("channel 0 starts at sample %0d at %0.0f Hz, 20 Hz off", start, doppler));
    bench.wait_sample(start + 20 * SamplesPerMs);
    bench.program_loop(0, track_gains, 0);
    bench.write_page(0, PageIntegCtrl, integ_track);
    env.host.commit(0, 3'b110);
    bench.wait_sample(start + 26 * SamplesPerMs);

    // Burst of pulse pairs with a capture inside it
    burst = bench.now();
    dme.pairs_per_second = BurstRate;
    bench.info($sformatf("burst of %0.0f pulse pairs a second from sample %0d", BurstRate, burst));
    bench.wait_sample(burst + SamplesPerMs / 2);
    model.record_decimated = 1;
    env.host.write_ok(snap_register(SnapEvents), 32'hFFFF_FFFF);
    env.host.write_ok(snap_register(SnapError), 32'hFFFF_FFFF);
    env.host.write_ok(snap_register(SnapCaptureControl), 32'd0);
    env.host.write_ok(snap_register(SnapCaptureLength), 32'(capture_length));
    env.host.write_ok(snap_register(SnapCommand), 32'd1 << SnapCommandCapture);
    blanking.poll_snapshot(SnapEventCaptureDone, 400_000, "capture");
    bench.wait_sample(burst + 4 * SamplesPerMs);
    dme.pairs_per_second = BaseRate;
    bench.info($sformatf("burst over at sample %0d, %0d pulse pairs sent so far", bench.now(), dme.pairs_sent));

    // Capture counts against the model
    env.host.read_ok(snap_register(SnapError), value);
    if (value != 0) chp_report::error(name, $sformatf("SnapError 0x%08h after the capture", value));
    env.host.read_ok(snap_register(SnapLength), value);
    if (int'(value) != capture_length) chp_report::error(name, $sformatf("SnapLength %0d", value));
    env.host.read_ok(snap_register(SnapTimeLo), value);
    env.host.read_ok(snap_register(SnapTimeHi), high);
    capture_time = longint'({high, value});
    expected_blanked = model.capture_blanked(capture_time, capture_length, missing);
    env.host.read_ok(snap_register(SnapBlanked), value);
    bench.info($sformatf("capture from sample %0d: SnapBlanked %0d, model %0d", capture_time, value,
                         expected_blanked));
    if (missing > 0) chp_report::error(name, $sformatf("%0d captured samples have no model sample", missing));
    if (int'(value) != expected_blanked) chp_report::error(name, "SnapBlanked differs from the model");
    if (expected_blanked == 0) chp_report::error(name, "the burst blanked no captured sample");

    // Track on past the burst
    bench.wait_sample(start + 40 * SamplesPerMs);
    w_hz = fp32_to_real(bench.track.loop.channels[0].w);
    bench.info($sformatf("after the burst: loop frequency %0.2f Hz, truth %0.2f Hz", w_hz, doppler));
    if (w_hz < doppler - 10.0 || w_hz > doppler + 10.0)
      chp_report::error(name, $sformatf("loop frequency %0.2f Hz, truth %0.2f Hz", w_hz, doppler));
    foreach (watch.locks[n]) begin
      flags = {flags, watch.times[n] >= burst ? " " : "", $sformatf("%03b", watch.locks[n])};
      if (watch.times[n] < burst) begin
        held = watch.locks[n];
        continue;
      end
      after_burst++;
      if ((watch.locks[n] & held) == held) kept++;
    end
    bench.info($sformatf("lock flags (code, phase, frequency) of every packet, from the burst on spaced: %s", flags));
    bench.info($sformatf("%0d of %0d packets from the burst on keep the flags %03b set before it", kept, after_burst,
                         held));
    if (!held.code || !held.frequency) chp_report::error(name, "no code and frequency lock before the burst");
    if (after_burst == 0 || kept != after_burst) chp_report::error(name, "lock lost in the burst");

    // Duty and histogram, then freeze, clear while frozen and release
    blanking.pause();
    blanking.check_duty("after the burst");
    blanking.check_histogram("after the burst");
    env.host.write_ok(fe_register(FeBlankControl), (32'd1 << FeBlankEnable) | (32'd1 << FeHistogramFreeze));
    model.histogram_freeze = 1;
    env.fe.resume();
    bench.wait_samples(longint'(model.blank_window) + 3_000);
    blanking.pause();
    blanking.check_duty("frozen");
    blanking.check_histogram("frozen");
    env.host.write_ok(fe_register(FeHistogramClear), 32'd1);
    model.clear_histogram();
    blanking.check_histogram("cleared while frozen");
    env.host.write_ok(fe_register(FeBlankControl), 32'd1 << FeBlankEnable);
    model.histogram_freeze = 0;
    env.fe.resume();
    bench.wait_samples(longint'(model.blank_window) + 3_000);
    blanking.pause();
    blanking.check_duty("released");
    blanking.check_histogram("released");

    // Settle the tracking and record checks with the samples stopped
    env.cycles(6_000);
    bench.stop_ring_service();
    bench.check_dma_counters();
    bench.finish_tracking();
    bench.info(model.summary());
    if (model.errors > 0) chp_report::error(name, $sformatf("%0d front-end model mismatches", model.errors));

    // Export the capture and compare every byte, blanked samples stored as zero
    bench.dma.model.start_export(ExportBase, (capture_length + 7) / 8);
    env.host.write_ok(snap_register(SnapExportAddrLo), ExportBase[31:0]);
    env.host.write_ok(snap_register(SnapExportAddrHi), 32'(ExportBase[39:32]));
    env.host.write_ok(snap_register(SnapExportFirst), 32'd0);
    env.host.write_ok(snap_register(SnapExportWords), 32'((capture_length + 7) / 8));
    env.host.write_ok(snap_register(SnapCommand), 32'd1 << SnapCommandExport);
    blanking.poll_snapshot(SnapEventExportDone, 40 * capture_length + 20_000, "export");
    for (int m = 0; m < 8 * ((capture_length + 7) / 8); m++) begin
      longint tick = capture_time + 2 * longint'(m);
      logic [39:0] address = ExportBase + 40'(m);
      logic [7:0] seen = env.memory.written(address) ? env.memory.memory[address] : 8'hxx;
      logic [7:0] expected = 8'h00;
      bit blanked = 0;
      if (m < capture_length) begin
        expected = model.decimated_byte.exists(tick) ? model.decimated_byte[tick] : 8'hxx;
        blanked = model.decimated_blanked.exists(tick) && model.decimated_blanked[tick];
      end
      if (seen !== expected) begin
        if (mismatches < 5)
          chp_report::error(name, $sformatf("exported byte %0d is 0x%02h, model 0x%02h (blanked %0d)", m, seen,
                                            expected, blanked));
        mismatches++;
      end
    end
    bench.info($sformatf("%0d exported samples checked, %0d blanked, %0d wrong", capture_length, expected_blanked,
                         mismatches));
    bench.info($sformatf("export: %0d bursts and %0d beats on the master, %0d DMA model mismatches",
                         bench.dma.model.export_bursts, bench.dma.model.export_beats.size(), bench.dma.errors()));
    if (!bench.dma.model.export_done() || bench.dma.model.export_error)
      chp_report::error(name, $sformatf("the DMA model holds the export open: %0d beats left, %0d bursts in flight",
                                        bench.dma.model.export_left, bench.dma.model.export_in_flight));
    if (bench.dma.errors() > 0) chp_report::error(name, $sformatf("%0d DMA mismatches", bench.dma.errors()));
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "fe_conditioning_dme": test_dme(env, name);
      default: found = 0;
    endcase
  endtask
endpackage
