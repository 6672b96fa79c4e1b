// Corner-case top-level tests

package chp_corner_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import chp_top_tests::*;

  localparam logic [15:0] FeControl = WindowFe + 16'h000;
  // One chip every eight samples, so a 10,230-chip code period lasts 81,840 samples (4 ms)
  localparam logic [31:0] SlowCodeRate = 32'h2000_0000;
  localparam int SlowPeriodSamples = 81_840;
  localparam logic [39:0] ExportBase = 40'h20_0000_0000;
  localparam int RingSlots = 32;
  localparam int ServicePeriod = 3_000;

  // Count dump components of one channel that sit at either accumulator limit
  class saturation_monitor extends chp_subscriber;
    int channel;
    int dumps;
    int at_maximum;
    int at_minimum;

    function void count(acc_t value);
      if (longint'(value) == ref_sample_pkg::AccMax) at_maximum++;
      if (longint'(value) == ref_sample_pkg::AccMin) at_minimum++;
    endfunction

    virtual function void dump(dump_t item);
      cacc_t values[7] = '{item.sums.data_early, item.sums.data_prompt, item.sums.data_late,
                           item.sums.pilot_early, item.sums.pilot_prompt, item.sums.pilot_late,
                           item.sums.noise};
      if (int'(item.channel) != channel) return;
      dumps++;
      foreach (values[t]) begin
        count(values[t].re);
        count(values[t].im);
      end
    endfunction
  endclass

  // Flag any configuration-bus write of a sequencer word
  class sequencer_word_watch extends chp_subscriber;
    int writes;

    virtual function void cfg(cfg_access_t access);
      if (access.op != CfgCopy && access.word >= SeqFirst) begin
        writes++;
        chp_report::error("nh_phase_host", $sformatf("configuration write of word %0d = 0x%08h to channel %0d",
                                                     access.word, access.data, access.channel));
      end
    endfunction
  endclass

  // Traffic conditions that a corner test can add from its plusargs: AXI write backpressure,
  // injected error responses and a hardware reset in mid-traffic
  class traffic_options;
    int ready_percent = -1;
    int errors;
    bit reset;
    bit enabled;

    function new();
      if ($value$plusargs("memory_ready_percent=%d", ready_percent)) enabled = 1;
      if ($value$plusargs("memory_errors=%d", errors)) enabled = 1;
      if ($test$plusargs("reset_midtraffic")) begin
        reset = 1;
        enabled = 1;
      end
    endfunction

    function void apply(chp_env env);
      if (ready_percent < 0) return;
      env.memory.awready_percent = ready_percent;
      env.memory.wready_percent = ready_percent;
      env.memory.max_latency = 40;
    endfunction

    function string image();
      return $sformatf("write ready %0d %%, %0d error responses, reset in mid-traffic %0d",
                       ready_percent < 0 ? 70 : ready_percent, errors, reset);
    endfunction
  endclass

  // DMA register write, its response checked against the model
  task automatic dma_write(chp_env env, chp_track_tests::chp_dma_scoreboard dma, string name, int offset,
                           logic [31:0] data);
    logic [1:0] response;
    bit allowed = dma.model.write_allowed(offset, data);
    env.host.write(WindowDma + 16'(offset), data, response);
    if ((response == 2'b00) != allowed)
      chp_report::error(name, $sformatf("DMA write 0x%03h = %h answered %0d, expected %s", offset, data, response,
                                        allowed ? "OKAY" : "SLVERR"));
    if (response == 2'b00) dma.model.write_register(offset, data);
  endtask

  // Restart every ring that an error response stopped: disable it, wait until it is not busy, enable it
  task automatic restart_rings(chp_env env, chp_track_tests::chp_dma_scoreboard dma, string name);
    logic [31:0] status;
    logic [1:0] response;
    for (int ring = 0; ring < ref_dma_pkg::NumRings; ring++) begin
      int offset = ref_dma_pkg::RingRegisters + ring * ref_dma_pkg::RingStride + ref_dma_pkg::RingControl;
      if (!dma.model.rings[ring].stopped) continue;
      dma_write(env, dma, name, offset, 32'd0);
      for (int poll = 0; ; poll++) begin
        env.host.read(WindowDma + 16'(ref_dma_pkg::DmaStatus), status, response);
        if (response == 2'b00 && !status[4+ring]) break;
        if (poll == 400) begin
          chp_report::error(name, $sformatf("ring %0d still busy after it was disabled, DMA_STATUS %h", ring, status));
          break;
        end
        env.cycles(20);
      end
      dma_write(env, dma, name, offset, 32'd1);
      chp_report::info(name, $sformatf("ring %0d stopped by an error response and restarted", ring));
    end
  endtask

  // Record rings under the DMA scoreboard, for a bench without the tracking model
  class ring_traffic;
    chp_env env;
    chp_track_tests::chp_dma_scoreboard dma;
    string name;
    bit service;
    bit service_busy;

    function new(chp_env env, string name);
      this.env = env;
      this.name = name;
      dma = new(env);
      env.subscribe(dma);
      dma.start();
    endfunction

    task automatic write(int offset, logic [31:0] data);
      dma_write(env, dma, name, offset, data);
    endtask

    task automatic check_register(int offset, string what);
      logic [31:0] data;
      logic [31:0] expected;
      logic [1:0] response;
      env.host.read(WindowDma + 16'(offset), data, response);
      if (!dma.model.read_expected(offset, expected)) return;
      if (response != 2'b00 || data != expected)
        chp_report::error(name, $sformatf("%s: read %h resp %0d, expected %h", what, data, response, expected));
    endtask

    task automatic setup(int size);
      for (int ring = 0; ring < ref_dma_pkg::NumRings; ring++) begin
        int offset = ref_dma_pkg::RingRegisters + ring * ref_dma_pkg::RingStride;
        write(offset + ref_dma_pkg::RingBaseLo, chp_track_tests::RingBase[ring][31:0]);
        write(offset + ref_dma_pkg::RingBaseHi, 32'(chp_track_tests::RingBase[ring][39:32]));
        write(offset + ref_dma_pkg::RingSize, 32'(size));
        write(offset + ref_dma_pkg::RingControl, 32'd1);
      end
    endtask

    // Consume the complete records of a ring, comparing each slot with the model
    task automatic service_ring(int ring);
      logic [31:0] write_index;
      logic [1:0] response;
      ref_dma_pkg::ref_dma_ring target = dma.model.rings[ring];
      int offset = ref_dma_pkg::RingRegisters + ring * ref_dma_pkg::RingStride;
      env.host.read(WindowDma + 16'(offset + ref_dma_pkg::RingWriteIndex), write_index, response);
      if (response != 2'b00 || !target.enabled || target.size < 2) return;
      for (int slot = target.read_index; slot != int'(write_index); slot = (slot + 1) % target.size) begin
        record_t stored;
        logic [39:0] address = target.base + 40'(slot * ref_dma_pkg::SlotBytes);
        for (int beat = 0; beat < ref_dma_pkg::BeatsPerRecord; beat++)
          stored[64*beat+:64] = env.memory.read64(address + 40'(8 * beat));
        if (!target.slots.exists(slot) || stored != target.slots[slot])
          chp_report::error(name, $sformatf("ring %0d slot %0d holds %s, not the record the model placed there",
                                            ring, slot, ref_dma_pkg::record_image(stored)));
      end
      write(offset + ref_dma_pkg::RingReadIndex, write_index);
    endtask

    task automatic start_service(int period_cycles);
      service = 1;
      fork
        while (service) begin
          env.cycles(period_cycles);
          service_busy = 1;
          for (int ring = 0; ring < ref_dma_pkg::NumRings && service; ring++) service_ring(ring);
          service_busy = 0;
        end
      join_none
    endtask

    task automatic stop_service();
      service = 0;
      while (service_busy) env.cycles(8);
    endtask

    // Counters, status and ring contents once the records have stopped
    task automatic check();
      logic [31:0] status;
      logic [1:0] response;
      for (int poll = 0; poll < 400; poll++) begin
        env.host.read(WindowDma + 16'(ref_dma_pkg::DmaStatus), status, response);
        if (response == 2'b00 && status[DmaStatusIdleBit]) break;
        env.cycles(50);
      end
      if (!status[DmaStatusIdleBit]) chp_report::error(name, $sformatf("DMA not idle, status %h", status));
      dma.model.settle();
      check_register(ref_dma_pkg::DmaStatus, "DMA_STATUS");
      check_register(ref_dma_pkg::DmaIrqStatus, "DMA_IRQ_STATUS");
      check_register(ref_dma_pkg::DmaAbortDrops, "DMA_ABORT_DROPS");
      for (int source = 0; source < ref_dma_pkg::NumSources; source++)
        check_register(ref_dma_pkg::DmaSourceDrops + 4 * source, $sformatf("source %0d drops", source));
      for (int ring = 0; ring < ref_dma_pkg::NumRings; ring++) begin
        int offset = ref_dma_pkg::RingRegisters + ring * ref_dma_pkg::RingStride;
        check_register(offset + ref_dma_pkg::RingWriteIndex, $sformatf("ring %0d write index", ring));
        check_register(offset + ref_dma_pkg::RingDrops, $sformatf("ring %0d drops", ring));
        service_ring(ring);
      end
      chp_report::info(name, $sformatf("DMA: %0d bursts, %0d records written, %0d error responses, %0d mismatches",
                                        dma.bursts, dma.records_written, env.memory.errors_injected, dma.errors()));
      if (dma.errors() > 0) chp_report::error(name, $sformatf("%0d DMA mismatches", dma.errors()));
      if (dma.records_written == 0) chp_report::error(name, "no record reached a ring");
    endtask
  endclass

  // Wait for a record burst on the write master, then a few cycles more, so that a reset cuts it off
  task automatic wait_for_burst(chp_env env, chp_track_tests::chp_dma_scoreboard dma);
    for (int waited = 0; dma.outstanding == 0; waited++) begin
      if (waited == 20_000) begin
        chp_report::error("test", "no burst on the write master to reset in");
        return;
      end
      env.cycles(1);
    end
    env.cycles(chp_random::range(0, 24));
  endtask

  // Open-loop neighbours of a channel with dump records, all dumping on one sample
  task automatic start_neighbours(corr_bench bench, int skip, rx_time_t start);
    for (int c = 0; c < bench.env.num_channels; c++) begin
      chp_channel_setup neighbour = new(chp_random::range(1, 10));
      if (c == skip) continue;
      neighbour.start_sample = start;
      neighbour.carrier_freq = 32'($rtoi(real'(chp_random::range(-4000, 4000)) / SampleRateHz * 4294967296.0));
      neighbour.epoch_init = 32'(chp_random::range(0, 999));
      neighbour.integ_ctrl = page_reset_value(PageIntegCtrl) | (32'd1 << DumpRecordBit);
      neighbour.write_page(bench.env.host, c);
      bench.env.host.start(c);
    end
    chp_report::info("test", $sformatf("%0d neighbours with dump records start at sample %0d",
                                       bench.env.num_channels - 1, start));
  endtask

  // Accumulators of every tap driven into both saturation limits, dumps bit-exact
  task automatic test_corr_saturation(chp_env env);
    corr_bench bench = new(env);
    saturation_monitor monitor = new();
    traffic_options traffic = new();
    ring_traffic rings;
    chp_satellite tone = new(1);
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    page_word_t generator_words[6] = '{PageXaTaps, PageXaInit, PageXbiTaps, PageXbiInit, PageXbqTaps, PageXbqInit};
    longint start;
    real phase;
    logic [31:0] data;
    logic [1:0] response;

    // Clear the satellite's chips and data, leaving a full-scale carrier signed by NH20 alone
    tone.i5_chips = new[CodeLength];
    tone.q5_chips = new[CodeLength];
    tone.data_enable = 0;
    tone.enabled = 0;
    tone.cn0_dbhz = 110.0;
    tone.doppler_hz = (chp_random::chance(50) ? -1.0 : 1.0) * real'(chp_random::range(1_000, 4_000));
    tone.doppler_rate_hz_s = 0.0;
    tone.carrier_phase_cycles = chp_random::uniform();
    env.fe.add_satellite(tone);
    monitor.channel = channel;
    env.subscribe(monitor);
    if (traffic.enabled) begin
      rings = new(env, "test");
      traffic.apply(env);
      chp_report::info("test", traffic.image());
    end

    // Records in flight under backpressure when a hardware reset cuts them off
    if (traffic.reset) begin
      bench.begin_test();
      rings.setup(RingSlots);
      rings.start_service(ServicePeriod);
      start = longint'(bench.now()) + 6_000;
      start_neighbours(bench, channel, rx_time_t'(start));
      bench.wait_sample(rx_time_t'(start + 2 * SamplesPerMs));
      rings.stop_service();
      wait_for_burst(env, rings.dma);
      chp_report::info("test", $sformatf("hardware reset at sample %0d with %0d bursts outstanding", bench.now(),
                                         rings.dma.outstanding));
      env.hardware_reset();
      env.host.read(RegId, data, response, 1);
      chp_report::info("test", $sformatf("first access after the reset answered %0d with 0x%08h", response, data));
      if (response != 2'b00 || data != BlockId) chp_report::error("test", "RegId read wrong after the reset");
      monitor.dumps = 0;
    end

    bench.begin_test();
    if (traffic.enabled) begin
      rings.setup(RingSlots);
      rings.start_service(ServicePeriod);
    end

    // Turn DC removal off, because it would follow a slow carrier
    env.host.write_ok(FeControl, 32'd0);

    // Begin an NH20 period at the start sample, whose first five pilot chips are all +1
    start = longint'(bench.now()) + 6_000;
    tone.code_phase_chips = 0.0;
    tone.code_phase_chips = 200.0 * real'(CodeLength) - tone.code_phase_at(start + bench.offset);
    tone.enabled = 1;
    chp_report::info("test", $sformatf("carrier at %0.0f Hz, NH20 period from sample %0d", tone.doppler_hz, start));

    // Set the replica 1/8 cycle behind the pilot, so both mixed components stay positive
    phase = tone.carrier_cycles_at(start + bench.offset) + 0.25 - 0.125;
    setup.start_sample = rx_time_t'(start);
    setup.carrier_phase = 32'(longint'((phase - $floor(phase)) * 4294967296.0));
    setup.carrier_freq = 32'($rtoi(tone.doppler_hz / SampleRateHz * 4294967296.0));
    setup.code_fraction = 32'd0;
    setup.code_rate = SlowCodeRate;
    setup.epoch_init = $urandom;
    setup.spacing = chp_random::range(1, 17);
    setup.noise_delay = chp_random::range(0, 15);
    if (traffic.enabled) setup.integ_ctrl |= 32'd1 << DumpRecordBit;
    setup.write_page(env.host, channel);

    // Load all-zero generators and taps, so every chip and every weight is +32
    foreach (generator_words[w]) env.host.write_ok(chp_host::page_address(channel, int'(generator_words[w])), 32'd0);
    env.host.start(channel);
    chp_report::info("test", $sformatf("channel %0d started with constant chips, %0d samples a dump", channel,
                                       SlowPeriodSamples));
    if (traffic.enabled) start_neighbours(bench, channel, rx_time_t'(start));
    if (traffic.errors > 0) begin
      bench.wait_sample(rx_time_t'(start + SamplesPerMs + 100));
      chp_report::info("test", $sformatf("%0d error responses from sample %0d", traffic.errors, bench.now()));
      env.memory.inject_errors(traffic.errors);
      bench.wait_sample(rx_time_t'(start + 2 * SamplesPerMs + 100));
      rings.stop_service();
      restart_rings(env, rings.dma, "test");
      rings.start_service(ServicePeriod);
    end

    // Count the saturated channel's own dumps, since neighbours dump every millisecond
    for (int waited = 0; monitor.dumps < 2; waited += 100) begin
      if (waited >= 3 * SlowPeriodSamples * CyclesPerSample) begin
        chp_report::error("test", $sformatf("only %0d dumps of channel %0d", monitor.dumps, channel));
        break;
      end
      env.cycles(100);
    end
    if (traffic.enabled) begin
      rings.stop_service();
      env.memory.awready_percent = 100;
      env.memory.wready_percent = 100;
    end
    bench.end_test();
    if (traffic.enabled) rings.check();

    // Both limits must have been reached
    chp_report::info("test", $sformatf("%0d dumps of channel %0d, %0d components at %0d, %0d at %0d", monitor.dumps,
                                       channel, monitor.at_maximum, ref_sample_pkg::AccMax, monitor.at_minimum,
                                       ref_sample_pkg::AccMin));
    if (monitor.at_maximum == 0 || monitor.at_minimum == 0) begin
      chp_report::error("test", "the accumulators did not reach both saturation limits");
    end
  endtask

  // Start a channel and its neighbours in 1 ms FLL tracking, with dump and loop records under traffic
  task automatic start_tracking(chp_track_tests::track_bench bench, int channel, int neighbours[$], int prn,
                                real doppler, longint start, int epoch, chp_track_tests::loop_gains_t gains,
                                bit records);
    logic [31:0] integ = chp_track_tests::IntegPilot1ms | (32'(records) << DumpRecordBit);
    bench.program_channel(channel, prn, doppler, start, epoch, 32'd0, integ, gains, records);
    foreach (neighbours[n])
      bench.program_channel(neighbours[n], neighbours[n] % 10 + 1, -3_000.0 + 500.0 * n, start, epoch, 32'd0, integ,
                            gains, records);
    bench.env.host.start(channel);
    foreach (neighbours[n]) bench.env.host.start(neighbours[n]);
    bench.info($sformatf("channel %0d on PRN %0d and %0d neighbours start at sample %0d, epoch %0d", channel, prn,
                         neighbours.size(), start, epoch));
  endtask

  // Host writes of an NH phase of 20 to 31 are refused and never reach a running channel
  task automatic test_nh_phase_host(chp_env env);
    string name = "nh_phase_host";
    chp_track_tests::track_bench bench = new(env, name);
    sequencer_word_watch watch = new();
    traffic_options traffic = new();
    chp_track_tests::loop_gains_t gains = chp_track_tests::fll_gains(10.0, 1.0e-3, 1, 20.0,
                                                                   chp_track_tests::CarrierAid);
    int channel = chp_random::range(0, env.num_channels - 1);
    int prn = chp_random::range(1, 10);
    int epoch = chp_random::range(100, 900);
    real doppler = real'(chp_random::range(-3_000, 3_000));
    int neighbours[$];
    longint start;
    logic [1:0] response;
    logic [31:0] data;
    logic [31:0] errors;

    bench.prepare();
    if (traffic.enabled) begin
      traffic.apply(env);
      bench.info(traffic.image());
      bench.setup_rings(RingSlots);
      bench.ring_service_loop(ServicePeriod);
      while (neighbours.size() < 3) begin
        int other = chp_random::range(0, env.num_channels - 1);
        if (other != channel && !(other inside {neighbours})) neighbours.push_back(other);
      end
    end
    if (!traffic.reset) env.subscribe(watch);
    start = bench.now() + 10_000;
    void'(bench.satellite(prn, doppler, start, epoch, 0.1, 50.0));
    start_tracking(bench, channel, neighbours, prn, doppler, start, epoch, gains, traffic.enabled);

    // Hardware reset while records are in flight, then restart every channel
    if (traffic.reset) begin
      bench.wait_sample(start + 2 * SamplesPerMs);
      bench.stop_ring_service();
      wait_for_burst(env, bench.dma);
      bench.info($sformatf("hardware reset at sample %0d with %0d bursts outstanding", bench.now(),
                           bench.dma.outstanding));
      env.hardware_reset();
      env.host.read(RegId, data, response, 1);
      bench.info($sformatf("first access after the reset answered %0d with 0x%08h", response, data));
      if (response != 2'b00 || data != BlockId) chp_report::error(name, "RegId read wrong after the reset");
      env.wait_init_done();
      bench.setup_rings(RingSlots);
      bench.ring_service_loop(ServicePeriod);
      start = bench.now() + 12_000;
      start_tracking(bench, channel, neighbours, prn, doppler, start, epoch, gains, 1);
    end
    if (traffic.reset) env.subscribe(watch);
    if (traffic.errors > 0) begin
      bench.wait_sample(start + SamplesPerMs + 100);
      bench.info($sformatf("%0d error responses from sample %0d", traffic.errors, bench.now()));
      env.memory.inject_errors(traffic.errors);
      bench.wait_sample(start + 2 * SamplesPerMs + 100);
      bench.stop_ring_service();
      restart_rings(env, bench.dma, name);
      bench.ring_service_loop(ServicePeriod);
    end
    bench.wait_sample(start + 3 * SamplesPerMs);

    // Write phases of 20 to 31 to the running channel and to another one
    for (int n = 0; n < 6; n++) begin
      int target = n % 2 == 0 ? channel : chp_random::range(0, env.num_channels - 1);
      logic [31:0] value = 32'(chp_random::range(20, 31)) | ({$urandom} & 32'hFFFF_FFE0);
      env.host.write_page(target, int'(PageSeqNhPhase), value, response);
      if (response != 2'b10) begin
        chp_report::error(name, $sformatf("write of 0x%08h to word 57 of channel %0d answered %0d, expected SLVERR",
                                          value, target, response));
      end
      env.host.error_status(errors);
      if (!errors[ErrorAccess]) chp_report::error(name, $sformatf("RegError 0x%08h lacks ErrorAccess", errors));
      env.host.write_ok(RegError, 32'd1 << ErrorAccess);
      env.host.read_page(target, int'(PageSeqNhPhase), data);
      if (data != 32'd0) chp_report::error(name, $sformatf("word 57 of channel %0d reads 0x%08h", target, data));
      bench.info($sformatf("word 57 of channel %0d: 0x%08h refused, reads 0x%08h", target, value, data));
    end

    // Publish the loop group again, so a copy runs after the refused writes
    bench.program_loop(channel, gains, traffic.enabled);
    env.host.commit(channel, 3'b100);
    bench.wait_sample(bench.now() + 4 * SamplesPerMs);

    if (traffic.enabled) begin
      bench.stop_ring_service();
      env.memory.awready_percent = 100;
      env.memory.wready_percent = 100;
      bench.check_dma_counters();
      if (bench.dma.records_written == 0) chp_report::error(name, "no record reached a ring");
    end
    bench.finish_tracking();
    bench.info($sformatf("%0d packets checked, %0d sequencer words on the configuration bus",
                         bench.track.checked_packets, watch.writes));
    if (bench.track.checked_packets < 5) chp_report::error(name, "too few packets checked");
  endtask

  task automatic poll_snapshot(chp_env env, string name, int bit_index, int limit_cycles, string what);
    logic [31:0] value;
    for (int waited = 0; ; waited += 500) begin
      env.host.read_ok(WindowSnapshot + 16'(SnapEvents), value);
      if (value[bit_index]) return;
      if (waited >= limit_cycles) begin
        chp_report::error(name, $sformatf("%s never completed, SnapEvents 0x%08h", what, value));
        return;
      end
      env.cycles(500);
    end
  endtask

  // Snapshot export while every channel tracks and writes records, both predicted by the DMA model
  task automatic test_export_records(chp_env env);
    string name = "export_records";
    chp_track_tests::track_bench bench = new(env, name);
    ref_fe_pkg::ref_fe_model model = new(env.fe, env.num_antennas);
    traffic_options traffic = new();
    int capture_length = 8 * chp_random::range(1_000, 1_400) - chp_random::range(0, 7);
    int words = (capture_length + 7) / 8;
    logic [39:0] address = ExportBase + 40'(4096 - 8 * chp_random::range(1, 40));
    longint start;
    longint boundary;
    longint capture_time;
    logic [31:0] value;
    logic [31:0] high;
    int mismatches = 0;
    int beats_wrong = 0;

    // Restart from model sample 0 so that the front-end model predicts every decimated sample
    env.fe.history = 1;
    env.fresh_start();
    env.subscribe(model);
    bench.prepare();
    model.align(bench.offset);
    if (traffic.ready_percent < 0) traffic.ready_percent = 50;
    traffic.apply(env);
    bench.info(traffic.image());
    bench.setup_rings(64);
    bench.ring_service_loop(5_000);

    // Every channel dumps on one sample, so dump and loop records arrive in bunches each millisecond
    start = bench.now() + 12_000;
    void'(bench.satellite(3, -2_300.0, start, 40, 0.1, 48.0));
    void'(bench.satellite(7, 1_700.0, start, 40, 0.4, 45.0));
    chp_track_tests::start_load(bench, env.num_channels, start, 40, 1, 1);
    bench.wait_sample(start + SamplesPerMs);

    // Capture a stretch of the decimated stream
    model.record_decimated = 1;
    env.host.write_ok(WindowSnapshot + 16'(SnapEvents), 32'hFFFF_FFFF);
    env.host.write_ok(WindowSnapshot + 16'(SnapError), 32'hFFFF_FFFF);
    env.host.write_ok(WindowSnapshot + 16'(SnapCaptureControl), 32'd0);
    env.host.write_ok(WindowSnapshot + 16'(SnapCaptureLength), 32'(capture_length));
    env.host.write_ok(WindowSnapshot + 16'(SnapCommand), 32'd1 << SnapCommandCapture);
    poll_snapshot(env, name, SnapEventCaptureDone, 8 * capture_length + 20_000, "capture");
    env.host.read_ok(WindowSnapshot + 16'(SnapLength), value);
    if (int'(value) != capture_length) chp_report::error(name, $sformatf("SnapLength %0d", value));
    env.host.read_ok(WindowSnapshot + 16'(SnapTimeLo), value);
    env.host.read_ok(WindowSnapshot + 16'(SnapTimeHi), high);
    capture_time = longint'({high, value});

    // Start the export just after a dump boundary, ahead of that millisecond's records
    boundary = start + SamplesPerMs * ((bench.now() - start) / SamplesPerMs + 1);
    bench.wait_sample(boundary + chp_random::range(0, 40));
    bench.dma.model.start_export(address, words);
    env.host.write_ok(WindowSnapshot + 16'(SnapExportAddrLo), address[31:0]);
    env.host.write_ok(WindowSnapshot + 16'(SnapExportAddrHi), 32'(address[39:32]));
    env.host.write_ok(WindowSnapshot + 16'(SnapExportFirst), 32'd0);
    env.host.write_ok(WindowSnapshot + 16'(SnapExportWords), 32'(words));
    env.host.write_ok(WindowSnapshot + 16'(SnapCommand), 32'd1 << SnapCommandExport);
    bench.info($sformatf("export of %0d words to %h from sample %0d", words, address, bench.now()));
    if (traffic.errors > 0) begin
      int after = chp_random::range(2, 30);
      for (int waited = 0; bench.dma.model.export_bursts < after && waited < 100_000; waited++) env.cycles(1);
      env.memory.inject_errors(traffic.errors);
      bench.info($sformatf("%0d error responses from export burst %0d on", traffic.errors, after));
    end

    // Wait for the end of the export, which an error response reports in SnapError alone
    for (int waited = 0; ; waited += 500) begin
      env.host.read_ok(WindowSnapshot + 16'(SnapEvents), value);
      env.host.read_ok(WindowSnapshot + 16'(SnapError), high);
      if (value[SnapEventExportDone] || high != 0) break;
      if (waited >= 60 * words + 40_000) begin
        chp_report::error(name, $sformatf("export never ended, SnapEvents 0x%08h", value));
        break;
      end
      env.cycles(500);
    end
    if (high != (bench.dma.model.export_error ? 32'd1 << SnapErrorExport : 32'd0))
      chp_report::error(name, $sformatf("SnapError 0x%08h after the export, DMA model error %0d", high,
                                        bench.dma.model.export_error));
    if (value[SnapEventExportDone] == bench.dma.model.export_error)
      chp_report::error(name, $sformatf("SnapEvents 0x%08h after the export, DMA model error %0d", value,
                                        bench.dma.model.export_error));
    bench.info($sformatf("export: %0d bursts, %0d beats, %0d record bursts between its first and last burst, error %0d",
                         bench.dma.model.export_bursts, bench.dma.model.export_beats.size(),
                         bench.dma.model.records_in_export, bench.dma.model.export_error));
    if (!bench.dma.model.export_done())
      chp_report::error(name, $sformatf("the DMA model holds the export open: %0d beats left, %0d bursts in flight",
                                        bench.dma.model.export_left, bench.dma.model.export_in_flight));
    if (bench.dma.model.records_in_export == 0) chp_report::error(name, "no record burst met the export");

    // Compare every exported byte with the model's decimated samples, only those written after an error
    for (int m = 0; m < 8 * words; m++) begin
      logic [39:0] byte_address = address + 40'(m);
      logic [7:0] seen = env.memory.written(byte_address) ? env.memory.memory[byte_address] : 8'hxx;
      logic [7:0] expected = 8'h00;
      if (bench.dma.model.export_error && !env.memory.written(byte_address)) continue;
      if (m < capture_length) begin
        longint tick = capture_time + 2 * longint'(m);
        expected = model.decimated_byte.exists(tick) ? model.decimated_byte[tick] : 8'hxx;
      end
      if (m / 8 >= bench.dma.model.export_beats.size() || bench.dma.model.export_beats[m/8][8*(m%8)+:8] !== seen)
        beats_wrong++;
      if (seen !== expected) begin
        if (mismatches < 5)
          chp_report::error(name, $sformatf("exported byte %0d is 0x%02h, model 0x%02h", m, seen, expected));
        mismatches++;
      end
    end
    bench.info($sformatf("%0d exported samples checked, %0d wrong, %0d bytes in memory differ from the beats seen",
                         capture_length, mismatches, beats_wrong));
    if (mismatches > 0) chp_report::error(name, $sformatf("%0d exported bytes wrong", mismatches));
    if (beats_wrong > 0) chp_report::error(name, "host memory differs from the export beats on the master");

    // After an export error the memory is free, so a new capture must be accepted
    if (bench.dma.model.export_error) begin
      env.host.write_ok(WindowSnapshot + 16'(SnapEvents), 32'hFFFF_FFFF);
      env.host.write_ok(WindowSnapshot + 16'(SnapError), 32'hFFFF_FFFF);
      env.host.write_ok(WindowSnapshot + 16'(SnapCaptureLength), 32'd800);
      env.host.write_ok(WindowSnapshot + 16'(SnapCommand), 32'd1 << SnapCommandCapture);
      poll_snapshot(env, name, SnapEventCaptureDone, 20_000, "capture after the export error");
      env.host.read_ok(WindowSnapshot + 16'(SnapError), value);
      if (value != 0) chp_report::error(name, $sformatf("SnapError 0x%08h after the second capture", value));
      bench.info($sformatf("capture after the failed export ended with SnapError 0x%08h", value));
    end
    if (traffic.errors > 0) begin
      bench.stop_ring_service();
      restart_rings(env, bench.dma, name);
      bench.ring_service_loop(5_000);
    end

    // Settle the records with the samples stopped
    bench.wait_sample(bench.now() + SamplesPerMs);
    bench.drain();
    bench.finish_tracking();
    bench.info(model.summary());
    if (model.errors > 0) chp_report::error(name, $sformatf("%0d front-end model mismatches", model.errors));
  endtask

  // Interrupt cause of the snapshot window, kept from its events, errors and enables
  class snapshot_irq_model;
    logic [SnapEventBits-1:0] events = '0;
    logic [SnapErrorBits-1:0] errors = '0;
    logic [SnapIrqErrorBit:0] enable = '0;
    bit status;
    int raised;

    function void raise();
      if (!status) raised++;
      status = 1;
    endfunction

    // A bit that goes from clear to set while its enable is set pulses the cause
    function void set_event(int index);
      if (!events[index] && enable[index]) raise();
      events[index] = 1;
    endfunction

    function void set_error(int index);
      if (!errors[index] && enable[SnapIrqErrorBit]) raise();
      errors[index] = 1;
    endfunction
  endclass

  // Snapshot window steps with IrqSnapshot and the irq pin checked against the model
  class snapshot_irq_bench;
    chp_env env;
    string name;
    snapshot_irq_model model;
    int rises;
    int checks;
    // Samples of the last completed capture, 0 while none is held
    int capture_length;

    function new(chp_env env, string name);
      this.env = env;
      this.name = name;
      model = new();
    endfunction

    static function logic [15:0] address(logic [9:0] offset);
      return WindowSnapshot + 16'(offset);
    endfunction

    // Random non-zero enable mix, with one bit forced to a value when index is given
    static function logic [SnapIrqErrorBit:0] enable_mix(int index = -1, bit set = 1);
      logic [SnapIrqErrorBit:0] value;
      do value = 3'(chp_random::range(1, 7));
      while (index >= 0 && value[index] != set);
      return value;
    endfunction

    // Count rising edges of the irq pin at every cycle
    task automatic start_monitor();
      fork
        begin
          bit level = 0;
          forever begin
            env.cycles(1);
            if ($isunknown(env.control.irq)) begin
              chp_report::error(name, "irq pin unknown");
            end else begin
              if (env.control.irq && !level) rises++;
              level = env.control.irq;
            end
          end
        end
      join_none
    endtask

    // Compare IrqSnapshot, the pin, its rising edges and the window's sticky bits with the model
    task automatic check(string what);
      logic [31:0] status;
      logic [31:0] events;
      logic [31:0] errors;
      env.cycles(8);
      env.host.read_ok(RegIrqStatus, status);
      env.cycles(3);
      if (status[IrqSnapshot] !== model.status)
        chp_report::error(name, $sformatf("%s: RegIrqStatus 0x%03h, expected IrqSnapshot %0d", what, status,
                                          model.status));
      if (env.control.irq !== model.status)
        chp_report::error(name, $sformatf("%s: irq %b, expected %0d with only IrqSnapshot enabled", what,
                                          env.control.irq, model.status));
      if (rises != model.raised) begin
        chp_report::error(name, $sformatf("%s: %0d rising edges of irq so far, expected %0d", what, rises,
                                          model.raised));
        model.raised = rises;
      end
      env.host.read_ok(address(SnapEvents), events);
      env.host.read_ok(address(SnapError), errors);
      if (events != 32'(model.events) || errors != 32'(model.errors))
        chp_report::error(name, $sformatf("%s: SnapEvents 0x%08h SnapError 0x%08h, expected 0x%0h and 0x%0h", what,
                                          events, errors, model.events, model.errors));
      checks++;
      chp_report::info(name, $sformatf("%s: IrqSnapshot %0d, irq %b, SnapEvents 0x%0h, SnapError 0x%0h", what,
                                       status[IrqSnapshot], env.control.irq, events, errors));
    endtask

    // Clear IrqSnapshot, which a cause held high would set again at once because the set wins
    task automatic clear_irq(string what);
      env.host.write_ok(RegIrqStatus, 32'd1 << IrqSnapshot);
      model.status = 0;
      check({what, ", RegIrqStatus cleared"});
    endtask

    task automatic acknowledge(string what);
      if (model.status) clear_irq(what);
    endtask

    task automatic clear_events(logic [SnapEventBits-1:0] mask);
      env.host.write_ok(address(SnapEvents), 32'(mask));
      model.events &= ~mask;
    endtask

    task automatic clear_errors();
      env.host.write_ok(address(SnapError), 32'hFFFF_FFFF);
      model.errors = '0;
    endtask

    task automatic clear_window(string what);
      clear_events('1);
      clear_errors();
      clear_irq(what);
    endtask

    // Write an enable mix with random unlisted bits, which must read back as zero
    task automatic write_enable(logic [SnapIrqErrorBit:0] mix, string what);
      logic [31:0] value = ($urandom & ~32'h7) | 32'(mix);
      logic [31:0] readback;
      env.host.write_ok(address(SnapIrqEnable), value);
      model.enable = mix;
      env.host.read_ok(address(SnapIrqEnable), readback);
      if (readback != 32'(mix))
        chp_report::error(name, $sformatf("%s: SnapIrqEnable written 0x%08h reads 0x%08h", what, value, readback));
      check($sformatf("%s, SnapIrqEnable 0x%0h", what, mix));
    endtask

    task automatic wait_free(int limit_cycles, string what, output logic [31:0] status);
      for (int waited = 0; ; waited += 100) begin
        env.host.read_ok(address(SnapStatus), status);
        if (status[SnapStatusOwnerLsb+:2] == 2'(SnapOwnerFree)) return;
        if (waited >= limit_cycles) begin
          chp_report::error(name, $sformatf("%s: memory still owned, SnapStatus 0x%08h", what, status));
          return;
        end
        env.cycles(100);
      end
    endtask

    task automatic start_capture(int length);
      env.host.write_ok(address(SnapCaptureControl), 32'd0);
      env.host.write_ok(address(SnapCaptureLength), 32'(length));
      env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandCapture);
    endtask

    task automatic finish_capture(int length, string what);
      logic [31:0] status;
      logic [31:0] value;
      wait_free(8 * length + 4_000, what, status);
      env.host.read_ok(address(SnapLength), value);
      if (!status[SnapStatusValidBit] || int'(value) != length)
        chp_report::error(name, $sformatf("%s: SnapStatus 0x%08h, SnapLength %0d, expected a valid capture of %0d",
                                          what, status, value, length));
      capture_length = length;
      model.set_event(SnapEventCaptureDone);
      check(what);
    endtask

    task automatic capture(string what);
      int length = chp_random::range(400, 1_200);
      start_capture(length);
      finish_capture(length, $sformatf("%s (%0d samples)", what, length));
    endtask

    // Export a short range of the last capture, with an error response for its first burst on request
    task automatic export_range(bit error_response, string what);
      int available = (capture_length + 7) / 8;
      int words = chp_random::range(8, 40);
      int first = chp_random::range(0, available - words);
      logic [39:0] target = ExportBase + 40'(8 * chp_random::range(0, 1_000));
      int injected = env.memory.errors_injected;
      logic [31:0] status;
      if (available < words) chp_report::fatal(name, $sformatf("%s: no capture of %0d words to export", what, words));
      env.host.write_ok(address(SnapExportAddrLo), target[31:0]);
      env.host.write_ok(address(SnapExportAddrHi), 32'(target[39:32]));
      env.host.write_ok(address(SnapExportFirst), 32'(first));
      env.host.write_ok(address(SnapExportWords), 32'(words));
      if (error_response) env.memory.inject_errors(1);
      env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandExport);
      wait_free(80 * words + 6_000, what, status);
      if (env.memory.errors_injected - injected != int'(error_response))
        chp_report::error(name, $sformatf("%s: %0d error responses given to the export, expected %0d", what,
                                          env.memory.errors_injected - injected, error_response));
      if (error_response) model.set_error(SnapErrorExport);
      else model.set_event(SnapEventExportDone);
      check($sformatf("%s (%0d words from word %0d)", what, words, first));
    endtask

    // Refuse a command with the given error bit, in one of the forms the snapshot document lists
    task automatic refuse(int error_bit, string what);
      int form = chp_random::range(0, error_bit == SnapErrorBusy ? 1 : 3);
      int available = (capture_length + 7) / 8;
      string how;
      if (error_bit == SnapErrorBusy && form == 1) begin
        int length = chp_random::range(400, 800);
        start_capture(length);
        env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandCapture);
        model.set_error(SnapErrorBusy);
        check({what, ", capture command during a capture"});
        acknowledge(what);
        finish_capture(length, {what, ", capture under the refused command done"});
        acknowledge(what);
        return;
      end
      case (error_bit == SnapErrorBusy ? 4 : form)
        0: begin
          env.host.write_ok(address(SnapCaptureLength), 32'd0);
          env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandCapture);
          how = "capture of zero samples";
        end
        1: begin
          env.host.write_ok(address(SnapCaptureLength), 32'(chp_random::range(SnapFullSamples + 1, 131_071)));
          env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandCapture);
          how = "capture past 112,530 samples";
        end
        2: begin
          env.host.write_ok(address(SnapExportWords), 32'd0);
          env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandExport);
          how = "export of zero words";
        end
        3: begin
          env.host.write_ok(address(SnapExportFirst), 32'(chp_random::range(available < 4 ? 0 : available - 4,
                                                                          available)));
          env.host.write_ok(address(SnapExportWords), 32'(chp_random::range(5, 40)));
          env.host.write_ok(address(SnapCommand), 32'd1 << SnapCommandExport);
          how = "export past the capture";
        end
        default: begin
          env.host.write_ok(address(SnapCommand), (32'd1 << SnapCommandCapture) | (32'd1 << SnapCommandExport));
          how = "both command bits";
        end
      endcase
      model.set_error(error_bit);
      check($sformatf("%s, %s", what, how));
    endtask

    // Enable writes with the window idle and nothing held
    task automatic case_enable_idle();
      int idle = chp_random::range(3_000, 8_000);
      clear_window("idle window");
      for (int n = 1; n <= 3; n++) write_enable(enable_mix(), $sformatf("idle window, enable write %0d", n));
      env.cycles(idle);
      check($sformatf("idle window after %0d cycles", idle));
      clear_irq("idle window");
      write_enable(3'b000, "idle window, enables off");
    endtask

    // Enable writes while every event and error is held
    task automatic case_enable_held();
      int idle = chp_random::range(3_000, 8_000);
      clear_window("held bits");
      write_enable(3'b000, "held bits, enables off");
      capture("held bits, capture");
      export_range(0, "held bits, export");
      refuse(SnapErrorBusy, "held bits, busy");
      refuse(SnapErrorRange, "held bits, range");
      export_range(1, "held bits, export error");
      write_enable(3'b111, "held bits, every enable");
      for (int n = 1; n <= 2; n++) write_enable(enable_mix(), $sformatf("held bits, enable write %0d", n));
      env.cycles(idle);
      check($sformatf("held bits after %0d idle cycles", idle));
      clear_irq("held bits");
    endtask

    task automatic complete(int index, string what);
      if (index == SnapEventCaptureDone) capture(what);
      else export_range(0, what);
    endtask

    // Raise an event while enabled, never while disabled or still held, and again once cleared
    task automatic check_event(int index, string label);
      write_enable(enable_mix(index, 1), {label, ", enabled"});
      complete(index, {label, ", enabled"});
      acknowledge({label, ", enabled"});
      write_enable(enable_mix(index, 0), {label, ", disabled"});
      clear_events(1 << index);
      complete(index, {label, ", disabled"});
      write_enable(enable_mix(index, 1), {label, ", enabled while held"});
      complete(index, {label, ", event still held"});
      clear_events(1 << index);
      complete(index, {label, ", event cleared"});
      acknowledge({label, ", event cleared"});
    endtask

    task automatic case_capture_done();
      clear_window("capture done");
      check_event(SnapEventCaptureDone, "capture done");
    endtask

    task automatic case_export_done();
      clear_window("export done");
      write_enable(enable_mix(SnapEventCaptureDone, 0), "export done, capture to export");
      capture("export done, capture to export");
      check_event(SnapEventExportDone, "export done");
    endtask

    // Refused commands: a new error bit raises the cause, a held one does not
    task automatic case_refused();
      int first = chp_random::chance(50) ? SnapErrorBusy : SnapErrorRange;
      int second = first == SnapErrorBusy ? SnapErrorRange : SnapErrorBusy;
      clear_window("refused");
      write_enable(enable_mix(SnapIrqErrorBit, 1), "refused, enabled");
      refuse(first, "refused, enabled");
      acknowledge("refused, enabled");
      refuse(first, "refused, error still held");
      refuse(second, "refused, other error bit");
      acknowledge("refused, other error bit");
      clear_errors();
      write_enable(enable_mix(SnapIrqErrorBit, 0), "refused, disabled");
      refuse(chp_random::chance(50) ? SnapErrorBusy : SnapErrorRange, "refused, disabled");
      acknowledge("refused, disabled");
      clear_errors();
      write_enable(enable_mix(SnapIrqErrorBit, 1), "refused, errors cleared");
      refuse(chp_random::chance(50) ? SnapErrorBusy : SnapErrorRange, "refused, errors cleared");
      acknowledge("refused, errors cleared");
    endtask

    // An error response ends the export with SnapErrorExport alone, and a capture is accepted after it
    task automatic case_export_error();
      clear_window("export error");
      write_enable(enable_mix(SnapEventCaptureDone, 0), "export error, capture to export");
      capture("export error, capture to export");
      write_enable(enable_mix(SnapIrqErrorBit, 1), "export error, enabled");
      export_range(1, "export error, enabled");
      acknowledge("export error, enabled");
      clear_errors();
      write_enable(enable_mix(SnapIrqErrorBit, 0), "export error, disabled");
      export_range(1, "export error, disabled");
      acknowledge("export error, disabled");
      clear_events('1);
      write_enable(enable_mix(SnapEventCaptureDone, 1), "export error, capture after it");
      capture("export error, capture after it");
      acknowledge("export error, capture after it");
    endtask

    // Snapshot soft reset in mid-capture: no interrupt follows, the enables read back as reset, and
    // the window captures again
    task automatic case_soft_reset();
      int length = chp_random::range(1_500, 2_000);
      int cut_after = chp_random::range(1_000, 8 * length - 4_000);
      int held = chp_random::range(1, 20);
      logic [31:0] value;
      logic [1:0] response;
      clear_window("soft reset");
      write_enable(enable_mix(SnapEventCaptureDone, 1), "soft reset, enabled");
      start_capture(length);
      env.cycles(cut_after);
      env.host.read_ok(address(SnapStatus), value);
      if (value[SnapStatusOwnerLsb+:2] != 2'(SnapOwnerCapture))
        chp_report::error(name, $sformatf("soft reset: SnapStatus 0x%08h, the capture should still run", value));
      env.host.write_ok(RegControl, 32'd1 << ControlResetSnapshot);
      chp_report::info(name, $sformatf("soft reset set %0d cycles into a capture of %0d samples", cut_after, length));
      env.host.read(address(SnapStatus), value, response);
      if (response != 2'b10)
        chp_report::error(name, $sformatf("soft reset: SnapStatus read answered %0d while set, expected SLVERR",
                                          response));
      env.cycles(held);
      env.host.write_ok(RegControl, 32'd0);

      // Read in the first cycle after the soft reset ends
      env.host.read(address(SnapIrqEnable), value, response, 1);
      if (response != 2'b00 || value != 32'd0)
        chp_report::error(name, $sformatf("soft reset: SnapIrqEnable 0x%08h resp %0d, expected 0 OKAY", value,
                                          response));
      model.enable = '0;
      capture_length = 0;
      env.host.read_ok(address(SnapStatus), value);
      if (value[SnapStatusOwnerLsb+:2] != 2'(SnapOwnerFree) || value[SnapStatusValidBit])
        chp_report::error(name, $sformatf("soft reset: SnapStatus 0x%08h, expected free without a valid capture",
                                          value));
      env.host.read_ok(address(SnapCaptureLength), value);
      if (value != SnapFullSamples)
        chp_report::error(name, $sformatf("soft reset: SnapCaptureLength %0d, expected %0d", value, SnapFullSamples));
      check("soft reset cleared");

      // Enable everything and wait past the end of the cut capture
      write_enable(3'b111, "soft reset, every enable after it");
      env.cycles(8 * length - cut_after + 2_000);
      check("soft reset, past the end of the cut capture");
      capture("soft reset, capture after it");
      acknowledge("soft reset, capture after it");
    endtask
  endclass

  // Interrupt cause of the snapshot window at the host port and the irq pin, with only IrqSnapshot enabled
  task automatic test_snapshot_irq(chp_env env);
    string name = "snapshot_irq";
    snapshot_irq_bench bench = new(env, name);
    traffic_options traffic = new();
    string cases[$] = '{"enable_idle", "enable_held", "capture_done", "export_done", "refused", "export_error",
                        "soft_reset"};
    logic [31:0] value;

    cases.shuffle();
    if (traffic.ready_percent < 0) traffic.ready_percent = chp_random::range(20, 80);
    traffic.apply(env);
    chp_report::info(name, $sformatf("write channel ready in %0d %% of cycles, cases in the order %p",
                                     traffic.ready_percent, cases));

    // Mask every cause but the snapshot's
    env.wait_init_done();
    env.host.write_ok(RegIrqEnable, 32'd1 << IrqSnapshot);
    env.host.read_ok(RegIrqEnable, value);
    if (value != 32'd1 << IrqSnapshot) chp_report::error(name, $sformatf("RegIrqEnable reads 0x%08h", value));
    env.host.write_ok(RegIrqStatus, 32'hFFFF_FFFF);
    bench.start_monitor();
    bench.check("after reset");

    foreach (cases[c]) begin
      chp_report::info(name, $sformatf("case %s", cases[c]));
      case (cases[c])
        "enable_idle": bench.case_enable_idle();
        "enable_held": bench.case_enable_held();
        "capture_done": bench.case_capture_done();
        "export_done": bench.case_export_done();
        "refused": bench.case_refused();
        "export_error": bench.case_export_error();
        default: bench.case_soft_reset();
      endcase
    end
    chp_report::info(name, $sformatf("%0d checks, %0d interrupts expected, %0d rising edges of irq", bench.checks,
                                     bench.model.raised, bench.rises));
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "corr_saturation": test_corr_saturation(env);
      "nh_phase_host": test_nh_phase_host(env);
      "export_records": test_export_records(env);
      "snapshot_irq": test_snapshot_irq(env);
      default: found = 0;
    endcase
  endtask
endpackage
