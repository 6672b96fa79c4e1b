// Narrow search withdrawal top-level tests

package chp_search_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import chp_acq_tests::acq_bench;
  import chp_acq_tests::acq_result_regs_t;
  import chp_acq_tests::float_result_t;
  import chp_acq_tests::start_carrier_watch;
  import chp_acq_tests::acq_address;
  import chp_acq_tests::ring_address;
  import chp_acq_tests::frequency_word;
  import chp_acq_tests::capture_lag;
  import chp_acq_tests::centre_chips;

  localparam int unsigned CancelCycles = 40_000;
  localparam int unsigned CyclesPerSample = 4;
  localparam int unsigned StartLeadCycles = SamplesPerMs * CyclesPerSample;
  localparam int unsigned CommitHoldCycles = 22 * SamplesPerMs * CyclesPerSample;
  localparam int unsigned SeqRecordSource = 6;
  localparam int unsigned SeqCommandHandoff = 1;
  localparam int unsigned SeqCommandRelease = 2;
  localparam int unsigned CauseHostHandoff = 1;
  localparam int unsigned CauseNamedResult = 2;
  localparam int unsigned CauseHandoffDone = 3;
  localparam int unsigned CausePullInTimeout = 11;
  localparam int unsigned CauseNarrowSearch = 14;
  localparam int unsigned CauseSearchResult = 15;
  localparam int unsigned CauseSearchFailed = 16;
  localparam int unsigned CauseAbort = 18;
  localparam int unsigned CauseHostRetask = 19;
  localparam int unsigned CauseRelease = 20;
  localparam int unsigned SnapOwnerSearch = 2;
  localparam logic [15:0] SnapStatusAddress = WindowSnapshot + 16'h004;
  localparam int unsigned EventRing = 2;
  localparam logic [39:0] EventRingBase = 40'h10_0020_0000;
  localparam int unsigned EventRingSize = 64;

  // One sequencer event record, as offered to the DMA
  typedef struct {
    int channel;
    int cause;
    int old_stage;
    int new_stage;
    bit search_pending;
    longint sample_index;
  } stage_change_t;

  class stage_watch extends chp_subscriber;
    stage_change_t changes[$];

    virtual function void record(int source, record_t item);
      stage_change_t change;
      if (source != SeqRecordSource || item.header.record_type != RecordEvent) return;
      change.channel = int'(item.header.channel);
      change.sample_index = longint'(item.time_stamp);
      change.new_stage = int'(item.payload[0][10:8]);
      change.old_stage = int'(item.payload[0][14:12]);
      change.search_pending = item.payload[0][15];
      change.cause = int'(item.payload[0][20:16]);
      changes.push_back(change);
      chp_report::info("seq", $sformatf("channel %0d cause %0d, stage %0d to %0d, search pending %0d, sample %0d",
                                        change.channel, change.cause, change.old_stage, change.new_stage,
                                        change.search_pending, change.sample_index));
    endfunction

    // Index of the first record of a channel and cause from an index on, or -1
    function int find(int channel, int cause, int from = 0);
      for (int k = from; k < changes.size(); k++) begin
        if (changes[k].channel == channel && changes[k].cause == cause) return k;
      end
      return -1;
    endfunction
  endclass

  // A channel taken by the sequencer from a named host job to its narrow search
  class search_bench;
    chp_env env;
    string name;
    acq_bench acq;
    stage_watch stages;
    start_carrier_watch starts;
    chp_satellite satellite;
    int channel;
    int second_channel;
    int channel_prn;
    int search_bin;
    int handoff_starts;

    function new(chp_env env, string name);
      int unmodelled = -1;
      this.env = env;
      this.name = name;
      acq = new(env, name);

      // Take the commit model off, because it follows host commands only and the sequencer commits
      foreach (env.subscribers[s]) if (env.subscribers[s] == acq.corr.commits) unmodelled = s;
      if (unmodelled >= 0) env.subscribers.delete(unmodelled);
      stages = new();
      env.subscribe(stages);
      channel = chp_random::range(0, env.num_channels - 1);
      do second_channel = chp_random::range(0, env.num_channels - 1); while (second_channel == channel);
      starts = new(channel);
      env.subscribe(starts);
    endfunction

    function void check(bit ok, string what);
      if (!ok) chp_report::error(name, what);
    endfunction

    task automatic write_seq(logic [9:0] offset, logic [31:0] data);
      env.host.write_ok(WindowSeq + 16'(offset), data);
    endtask

    task automatic read_seq(logic [9:0] offset, output logic [31:0] data);
      env.host.read_ok(WindowSeq + 16'(offset), data);
    endtask

    // Wait for a record of the channel with a cause from an index on, and return its index or -1
    task automatic wait_cause(int cause, int from, int limit_cycles, output int index);
      wait_channel_cause(channel, cause, from, limit_cycles, index);
    endtask

    task automatic wait_channel_cause(int which, int cause, int from, int limit_cycles, output int index);
      for (int waited = 0; ; waited += 1_000) begin
        index = stages.find(which, cause, from);
        if (index >= 0) return;
        if (waited >= limit_cycles) begin
          chp_report::error(name, $sformatf("channel %0d: no record of cause %0d within %0d cycles", which, cause,
                                            limit_cycles));
          return;
        end
        env.cycles(1_000);
      end
    endtask

    // Acquisition records written to ring 3 between two write indices
    task automatic count_acq_records(int from, int to, output int count);
      count = 0;
      for (int slot = from; slot < to; slot++) begin
        record_t record;
        acq.read_record(slot % chp_acq_tests::AcqRingSize, record);
        if (record.header.record_type == RecordAcquisition) count++;
      end
    endtask

    task automatic ring_write_index(output int index);
      logic [31:0] value;
      env.host.read_ok(ring_address(chp_acq_tests::AcqRing, DmaRingWriteIndex), value);
      index = int'(value);
    endtask

    // Place one satellite near a bin centre and hand the channel off from a host job named to it. The
    // channel's own PRN is not sent, so its pull-in times out and its narrow search finds only noise.
    // The second channel, on request, is handed off from the held result 1 ms later, so that its
    // narrow search waits behind the first one's.
    task automatic start(int memory_ready_percent, bit with_second_channel);
      acq_result_regs_t result;
      int index;
      int satellite_prn = chp_l5_code::random_prn();

      do channel_prn = chp_l5_code::random_prn(); while (channel_prn == satellite_prn);
      env.memory.awready_percent = memory_ready_percent;
      env.memory.wready_percent = memory_ready_percent;
      satellite = new(satellite_prn);
      satellite.cn0_dbhz = 49.0 + 2.0 * chp_random::uniform();
      satellite.doppler_rate_hz_s = 0.0;
      search_bin = chp_random::range(-2, 2);
      satellite.doppler_hz = 500.0 * real'(search_bin) + real'(chp_random::range(-120, 120));
      satellite.code_phase_chips = real'(chp_random::range(0, 200_000)) + chp_random::uniform();
      satellite.carrier_phase_cycles = chp_random::uniform();
      env.fe.add_satellite(satellite);
      acq.corr.begin_test();
      centre_chips(satellite, acq.corr.offset);
      acq.setup_ring();

      // Send the sequencer's records to ring 2, so that ring 3 holds acquisition records alone and
      // never wraps, which the record checks of the acquisition bench assume
      env.host.write_ok(ring_address(EventRing, DmaRingControl), 32'd0);
      env.host.write_ok(ring_address(EventRing, DmaRingBaseLo), EventRingBase[31:0]);
      env.host.write_ok(ring_address(EventRing, DmaRingBaseHi), 32'(EventRingBase[39:32]));
      env.host.write_ok(ring_address(EventRing, DmaRingSize), 32'(EventRingSize));
      env.host.write_ok(ring_address(EventRing, DmaRingControl), 32'd1);
      env.host.write_ok(WindowDma + 16'(DmaRingMap), (32'(DmaRingMapReset) & ~(32'h3 << (2 * SeqRecordSource)))
                        | (32'(EventRing) << (2 * SeqRecordSource)));
      chp_report::info(name, $sformatf(
                       "satellite PRN %0d at %.1f Hz, %.1f dB-Hz, channel %0d on PRN %0d, memory ready %0d %%",
                       satellite_prn, satellite.doppler_hz, satellite.cn0_dbhz, channel, channel_prn,
                       memory_ready_percent));

      // Commit the generator settings, which the narrow searches use
      write_generator_page(channel);
      if (with_second_channel) write_generator_page(second_channel);

      // Set short stage timers, a narrow search of one bin, no reacquisition and a threshold that
      // every result passes
      write_seq(SeqHandoffTimeout, 32'd4);
      write_seq(SeqPullInTimeout, 32'd2);
      write_seq(SeqSearchTimeout, 32'd60);
      write_seq(SeqStartLead, 32'(SamplesPerMs));
      write_seq(SeqSearchBins, 32'd1);
      write_seq(SeqLimits, (32'd7 << SeqLossMaskLsb) | (32'd3 << SeqNh20RetriesLsb));
      write_seq(SeqControl, 32'd1 << SeqAutoHandoffBit);
      write_seq(SeqStatus, 32'hFFFF_FFFF);

      // Search one bin of one block in a job named to the channel, while the capture fills
      acq.blocks = 1;
      acq.bin_count = 1;
      acq.freq_first = frequency_word(satellite.doppler_hz);
      acq.start_capture();
      acq.load_code(satellite_prn, "named search");
      acq.finish_capture();
      handoff_starts = starts.writes + 1;
      acq.job_channel = channel;
      acq.run_search(0, "named search", result);
      acq.check_records(result, 0, "named search");

      // Follow the channel from the handoff through the pull-in timeout to its narrow search
      wait_cause(CauseNamedResult, 0, 100_000, index);
      wait_cause(CauseHandoffDone, 0, 200_000, index);
      if (with_second_channel) begin
        env.cycles(81_840);
        chp_report::info(name, $sformatf("host handoff of channel %0d from the held result", second_channel));
        write_seq(SeqCommand, (32'(SeqCommandHandoff) << SeqCommandOpLsb) | 32'(second_channel));
        wait_channel_cause(second_channel, CauseHostHandoff, 0, 20_000, index);
      end
      wait_cause(CausePullInTimeout, 0, 800_000, index);
      wait_cause(CauseNarrowSearch, 0, 200_000, index);
      check(starts.writes == handoff_starts, $sformatf("channel %0d: %0d carrier writes, expected %0d", channel,
                                                        starts.writes, handoff_starts));
    endtask

    task automatic write_generator_page(int which);
      env.host.write_ok(chp_host::page_address(which, int'(PageXaTaps)), 32'(XaTapsL5));
      env.host.write_ok(chp_host::page_address(which, int'(PageXaInit)), 32'(LfsrAllOnes));
      env.host.write_ok(chp_host::page_address(which, int'(PageXbiTaps)), 32'(XbTapsL5));
      env.host.write_ok(chp_host::page_address(which, int'(PageXbiInit)), 32'(chp_l5_code::xb_init(0, channel_prn)));
      env.host.write_ok(chp_host::page_address(which, int'(PageXbqTaps)), 32'(XbTapsL5));
      env.host.write_ok(chp_host::page_address(which, int'(PageXbqInit)), 32'(chp_l5_code::xb_init(1, channel_prn)));
      env.host.write_ok(chp_host::page_address(which, int'(PageCodeLengths)),
                        (32'(XaShortCycle) << XaShortLsb) | 32'(CodeLength));
      env.host.commit(which, 3'b111);
    endtask

    // Wait until the engine runs the request's search, after its own capture
    task automatic wait_request_search(int limit_cycles);
      logic [31:0] status;
      logic [31:0] owner;
      for (int waited = 0; ; waited += 500) begin
        env.host.read_ok(acq_address(AcqStatus), status);
        env.host.read_ok(SnapStatusAddress, owner);
        if (status[AcqStatusRequestBit] && owner[1:0] == 2'(SnapOwnerSearch)) break;
        if (waited >= limit_cycles) begin
          chp_report::error(name, $sformatf(
                            "narrow search never reached its search, AcqStatus 0x%02h, SnapStatus 0x%02h",
                            status[7:0], owner[7:0]));
          return;
        end
        env.cycles(500);
      end
      chp_report::info(name, $sformatf("narrow search of channel %0d searching at sample %0d, AcqStatus 0x%02h",
                                       channel, acq.corr.now(), status[7:0]));
    endtask

    // Wait until the engine runs nothing
    task automatic wait_engine_idle(int limit_cycles);
      logic [31:0] status;
      for (int waited = 0; ; waited += 2_000) begin
        env.host.read_ok(acq_address(AcqStatus), status);
        if (!status[AcqStatusBusyBit] && !status[AcqStatusRequestBit]) return;
        if (waited >= limit_cycles) begin
          chp_report::error(name, $sformatf("engine still busy, AcqStatus 0x%02h", status[7:0]));
          return;
        end
        env.cycles(2_000);
      end
    endtask

    task automatic wait_code_ready(string label);
      logic [31:0] status;
      for (int waited = 0; ; waited += 2_000) begin
        env.host.read_ok(acq_address(AcqStatus), status);
        if (status[AcqStatusCodeReadyBit] && !status[AcqStatusBusyBit]) return;
        if (waited >= 400_000) begin
          chp_report::error(name, $sformatf("%s: code spectrum not ready, AcqStatus 0x%02h", label, status[7:0]));
          return;
        end
        env.cycles(2_000);
      end
    endtask

    // Write the generator registers of the satellite's PRN, for a code command issued later
    task automatic write_generators();
      env.host.write_ok(acq_address(AcqXa), (32'(LfsrAllOnes) << AcqInitLsb) | 32'(XaTapsL5));
      env.host.write_ok(acq_address(AcqXbi), (32'(chp_l5_code::xb_init(0, satellite.prn)) << AcqInitLsb)
                        | 32'(XbTapsL5));
      env.host.write_ok(acq_address(AcqXbq), (32'(chp_l5_code::xb_init(1, satellite.prn)) << AcqInitLsb)
                        | 32'(XbTapsL5));
      env.host.write_ok(acq_address(AcqCodeControl), (acq.code_scale << AcqCodeScaleLsb) | 32'(acq.code_amplitude));
      env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
    endtask

    // Search the satellite's bin in one block, and check the result against the registers, the records, the
    // satellite and, on request, the float64 search of the exported capture
    task automatic host_search(string label, int job_channel, bit with_float, output acq_result_regs_t result);
      float_result_t float_result;
      logic [7:0] bytes[$];
      real true_lag;
      real middle;
      int true_phase;
      int phase;
      int bin;

      acq.bin_count = 1;
      acq.freq_first = 32'(search_bin) * acq.freq_step;
      acq.job_channel = job_channel;
      acq.run_search(0, label, result);
      acq.check_records(result, 0, label);

      // Expect the sample whose filter centre lies nearest the middle of chip 0. Take its neighbour
      // too when the middle is more than 0.2 sample off, because the two tie on the front-end model's
      // half-chip steps from 0.25 sample on.
      true_lag = capture_lag(satellite, acq.capture_time, acq.corr.offset);
      middle = true_lag + 0.5;
      true_phase = int'($floor(middle + 0.5));
      if (middle - real'(true_phase) > 0.2 && int'(result.lag[0][13:0]) == (true_phase + 1) % CodeLength)
        true_phase++;
      if (real'(true_phase) - middle > 0.2 && int'(result.lag[0][13:0]) == (true_phase + CodeLength - 1) % CodeLength)
        true_phase--;
      true_phase = (true_phase + CodeLength) % CodeLength;
      if (with_float) begin
        acq.export_snapshot(bytes);
        acq.float_search(satellite.prn, bytes, "host", float_result);
        acq.compare(label, result, float_result, 0, true_phase, 0);
        return;
      end
      phase = int'(result.lag[0][13:0]);
      bin = int'(result.lag[0][21:16]);
      chp_report::info(name, $sformatf("%s: peak at code phase %0d bin %0d, satellite at %0d bin 0", label, phase,
                                       bin, true_phase));
      check(phase == true_phase && bin == 0, $sformatf("%s: peak at code phase %0d bin %0d, satellite at %0d bin 0",
                                                       label, phase, bin, true_phase));
    endtask

    task automatic finish();
      env.fe.stop();
      env.cycles(8_000);
      acq.corr.model.final_check();
      acq.corr.check_dump_overruns();
    endtask
  endclass

  // Retask a channel whose narrow search waits behind another's, then abort the channel whose search
  // runs. A host code command 40,000 cycles after the abort must be accepted, and neither withdrawn
  // request may leave a result, record or handoff.
  task automatic test_search_cancel(chp_env env, string name);
    search_bench bench = new(env, name);
    chp_channel_setup retask;
    acq_result_regs_t result;
    int memory_ready_percent = 70;
    int delay = chp_random::range(1_000, 40_000);
    int mark;
    int abort_index;
    int index;
    int ring_before;
    int ring_after;
    int records;
    longint deadline;
    logic [31:0] status;
    logic [31:0] errors;
    logic [31:0] jobs_before;
    logic [31:0] value;
    logic [63:0] time_before;

    void'($value$plusargs("memory_ready_percent=%d", memory_ready_percent));
    bench.start(memory_ready_percent, 1);
    bench.wait_request_search(800_000);

    // Retask the second channel while its request waits behind the running one
    bench.wait_channel_cause(bench.second_channel, CauseNarrowSearch, 0, 200_000, index);
    env.cycles(chp_random::range(1_000, 40_000));
    retask = new(bench.channel_prn);
    retask.start_sample = bench.acq.corr.now() + rx_time_t'(SamplesPerMs);
    mark = bench.stages.changes.size();
    chp_report::info(name, $sformatf("retask channel %0d while its request waits", bench.second_channel));
    retask.write_page(env.host, bench.second_channel);
    env.host.start(bench.second_channel);
    bench.wait_channel_cause(bench.second_channel, CauseHostRetask, mark, 200_000, index);
    if (index >= 0) bench.check(!bench.stages.changes[index].search_pending, "retask record keeps the search pending");

    // Abort the channel some way into the request's search
    env.cycles(delay);
    env.host.read_ok(acq_address(AcqStatus), status);
    bench.check(status[AcqStatusRequestBit], $sformatf("request no longer running %0d cycles into its search", delay));
    env.host.read_ok(acq_address(AcqJobs), jobs_before);
    env.host.read_ok(acq_address(AcqTimeLo), time_before[31:0]);
    env.host.read_ok(acq_address(AcqTimeHi), time_before[63:32]);
    bench.ring_write_index(ring_before);
    abort_index = bench.stages.changes.size();
    chp_report::info(name, $sformatf("abort channel %0d, %0d cycles after the retask", bench.channel, delay));
    env.host.abort(bench.channel);
    bench.wait_cause(CauseAbort, abort_index, 200_000, index);
    if (index < 0) return;
    bench.check(!bench.stages.changes[index].search_pending, "abort record keeps the search pending");

    // Issue a code command once 40,000 cycles have passed since the withdrawal
    bench.write_generators();
    deadline = bench.stages.changes[index].sample_index + CancelCycles / CyclesPerSample;
    chp_report::info(name, $sformatf("withdrawn at sample %0d, code command due at sample %0d, now %0d",
                                     bench.stages.changes[index].sample_index, deadline, bench.acq.corr.now()));
    while (longint'(bench.acq.corr.now()) < deadline) env.cycles(16);
    env.host.read_ok(acq_address(AcqStatus), status);
    env.host.read_ok(acq_address(AcqJobs), value);
    env.host.write_ok(acq_address(AcqCommand), 32'd1 << AcqCommandCode);
    env.host.read_ok(acq_address(AcqError), errors);
    chp_report::info(name, $sformatf("code command at sample %0d: AcqStatus before 0x%02h, AcqError 0x%03h",
                                     bench.acq.corr.now(), status[7:0], errors[9:0]));
    bench.check(!status[AcqStatusRequestBit] && !status[AcqStatusBusyBit], $sformatf(
                "engine still runs the withdrawn request 40,000 cycles after the withdrawal, AcqStatus 0x%02h",
                status[7:0]));
    bench.check(!errors[AcqErrorBusy], $sformatf(
                "code command 40,000 cycles after the withdrawal refused, AcqError 0x%03h", errors[9:0]));
    bench.check(value == jobs_before, $sformatf("AcqJobs went from %0d to %0d after the withdrawal", jobs_before,
                                                value));

    // Retry after the engine has gone idle, so that the rest of the test still runs
    if (errors[AcqErrorBusy]) begin
      bench.wait_engine_idle(1_200_000);
      env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
      env.host.write_ok(acq_address(AcqCommand), 32'd1 << AcqCommandCode);
      env.host.read_ok(acq_address(AcqError), errors);
      bench.check(errors[AcqErrorBits-1:0] == 0, $sformatf("code command refused when idle, AcqError 0x%03h",
                                                           errors[9:0]));
    end

    // Capture while the code spectrum is computed, then search in an unnamed job
    bench.acq.start_capture();
    bench.wait_code_ready("host search");
    bench.acq.finish_capture();
    bench.ring_write_index(ring_after);
    bench.count_acq_records(ring_before, ring_after, records);
    bench.check(records == 0, $sformatf("%0d acquisition records written after the withdrawal", records));
    env.host.read_ok(acq_address(AcqTimeLo), value);
    bench.check(value == time_before[31:0], "result registers changed after the withdrawal");
    bench.acq.seen_records = ring_after;
    env.host.write_ok(ring_address(chp_acq_tests::AcqRing, DmaRingReadIndex), 32'(ring_after));
    bench.host_search("host search", -1, 1, result);
    bench.check(result.jobs == jobs_before + 1, $sformatf("AcqJobs %0d after the host search, %0d before the abort",
                                                          result.jobs, jobs_before));
    env.host.read_ok(acq_address(AcqStatus), status);
    bench.check(!status[AcqStatusRequestBit], "the retasked channel's request runs after the host search");

    // Expect nothing of the withdrawn request at the sequencer
    env.cycles(2_000);
    for (int k = abort_index; k < bench.stages.changes.size(); k++) begin
      stage_change_t change = bench.stages.changes[k];
      bench.check(change.cause == CauseAbort, $sformatf(
                  "channel %0d record of cause %0d after the abort", change.channel, change.cause));
    end
    bench.check(bench.starts.writes == bench.handoff_starts, $sformatf(
                "%0d carrier writes to the channel after the abort", bench.starts.writes - bench.handoff_starts));
    bench.read_seq(SeqStatus, value);
    bench.check(!value[SeqStatusResultDropped], $sformatf("SeqStatus 0x%01h, a result of the withdrawn request arrived",
                                                          value[2:0]));
    bench.finish();
  endtask

  // Soft-reset the engine during a narrow search of channel X, release X, then search in a job named
  // to X. The result must reach the host and hand X off under the stage table's named-result row.
  task automatic test_search_tag(chp_env env, string name);
    search_bench bench = new(env, name);
    acq_result_regs_t result;
    int memory_ready_percent = 70;
    int delay = chp_random::range(1_000, 100_000);
    int hold = chp_random::range(2, 64);
    int mark;
    int index;
    int starts_before;
    int waited;
    logic [31:0] status;
    logic [31:0] control;
    logic [31:0] value;
    logic [1:0] response;

    void'($value$plusargs("memory_ready_percent=%d", memory_ready_percent));
    bench.start(memory_ready_percent, 0);
    bench.wait_request_search(800_000);

    // Soft-reset the engine some way into the request's search
    env.cycles(delay);
    env.host.read_ok(acq_address(AcqStatus), status);
    bench.check(status[AcqStatusRequestBit], $sformatf("request no longer running %0d cycles into its search", delay));
    env.host.read_ok(RegControl, control);
    chp_report::info(name, $sformatf("acquisition soft reset %0d cycles into the search, held %0d cycles", delay,
                                     hold));
    env.host.write_ok(RegControl, control | (32'd1 << ControlResetAcq));
    env.cycles(hold);
    env.host.read(acq_address(AcqStatus), value, response);
    bench.check(response == 2'b10, $sformatf("AcqStatus read during the soft reset answered %0d", response));
    env.host.write_ok(RegControl, control & ~(32'd1 << ControlResetAcq));
    env.host.read_ok(acq_address(AcqStatus), status);
    bench.check(!status[AcqStatusRequestBit] && !status[AcqStatusBusyBit], $sformatf(
                "AcqStatus 0x%02h after the soft reset", status[7:0]));

    // Release the channel, which still waits for its dropped request
    env.cycles(20_000);
    mark = bench.stages.changes.size();
    bench.check(bench.stages.find(bench.channel, CauseSearchResult) < 0
                && bench.stages.find(bench.channel, CauseSearchFailed) < 0,
                "the dropped request was answered");
    bench.write_seq(SeqCommand, (32'(SeqCommandRelease) << SeqCommandOpLsb) | 32'(bench.channel));
    bench.wait_cause(CauseRelease, mark, 20_000, index);
    if (index >= 0) begin
      bench.check(bench.stages.changes[index].new_stage == int'(StageManual)
                  && !bench.stages.changes[index].search_pending, "release does not make the channel manual");
    end

    // Wait for the release's manual word to complete. It changes the coherent lengths, so it is held
    // for an NH20 boundary, and a start queued behind it would miss its start sample.
    for (waited = 0; waited < CommitHoldCycles; waited += 1_000) begin
      env.host.read_ok(RegChannelStatusBase + 16'(bench.channel * 4), value);
      if (!value[ChannelCommitBit]) break;
      env.cycles(1_000);
    end
    chp_report::info(name, $sformatf("manual word completed %0d cycles after the release", waited));
    bench.check(waited < CommitHoldCycles, "manual word of the release still in progress");

    // Search in a job named to the channel, while the capture fills
    mark = bench.stages.changes.size();
    starts_before = bench.starts.writes;
    bench.acq.start_capture();
    bench.acq.load_code(bench.satellite.prn, "named host search");
    bench.acq.finish_capture();
    bench.host_search("named host search", bench.channel, 0, result);
    bench.check(result.flags[4], "named flag clear in AcqResultFlags");

    // Expect the named-result row: a handoff of the manual channel, then its start
    bench.wait_cause(CauseNamedResult, mark, 100_000, index);
    if (index >= 0) begin
      bench.check(bench.stages.changes[index].old_stage == int'(StageManual)
                  && bench.stages.changes[index].new_stage == int'(StageHandoff),
                  "named-result record does not go from manual to handoff");
      bench.wait_cause(CauseHandoffDone, index, 200_000, index);

      // Wait for the start's carrier write, which must come before the start sample, one
      // SeqStartLead after the handoff request
      for (waited = 0; waited < StartLeadCycles && bench.starts.writes == starts_before; waited += 1_000) begin
        env.cycles(1_000);
      end
      chp_report::info(name, $sformatf("waited %0d cycles for the start carrier write after the handoff record", waited));
      env.cycles(1_000);
      bench.check(bench.starts.writes == starts_before + 1, $sformatf("%0d starts after the named host search",
                                                                      bench.starts.writes - starts_before));
      chp_report::info(name, $sformatf("start carrier word %0d, peak frequency word %0d", $signed(bench.starts.carrier),
                                       $signed(result.frequency)));
      bench.check($signed(bench.starts.carrier - result.frequency) <= 4
                  && $signed(bench.starts.carrier - result.frequency) >= -4,
                  "start carrier word does not follow the host job's peak frequency");
    end
    bench.read_seq(SeqStatus, value);
    bench.check(!value[SeqStatusResultDropped], $sformatf("SeqStatus 0x%01h, the host job's result was dropped",
                                                          value[2:0]));

    // Abort the channel to end its pull-in
    env.host.abort(bench.channel);
    env.cycles(5_000);
    bench.finish();
  endtask

  // Start words that the configuration bus writes for one channel
  class start_words_watch extends chp_subscriber;
    int channel;
    logic [31:0] words[PageWords];
    int rate_writes;

    function new(int channel);
      this.channel = channel;
    endfunction

    virtual function void cfg(cfg_access_t access);
      if (int'(access.channel) != channel || access.op != CfgWrite) return;
      if (int'(access.word) < PageWords) words[int'(access.word)] = access.data;
      if (access.word == PageCodeRate) rate_writes++;
    endfunction
  endclass

  // Capture, search one bin and one block, and hand a manual channel off from the result with
  // SeqCommand. The satellite lies 0.45 to 0.55 chip off the snapshot's chip grid, so that the start
  // must come closer to the signal than the peak's own chip, which only an interpolation pulling
  // toward the signal achieves. The front-end model samples the chips at two points a chip, so the
  // search's powers stay the same over half a chip of code phase, and half a chip off the grid is
  // the middle of such a step.
  task automatic test_search_handoff(chp_env env, string name);
    search_bench bench = new(env, name);
    start_words_watch words = new(bench.channel);
    acq_result_regs_t result;
    real off_grid = 0.45 + 0.1 * chp_random::uniform();
    real grid_distance;
    real true_lag;
    real placed;
    longint centre;
    longint start_sample;
    real chips;
    real replica;
    real error;
    int rate_writes;
    int mark;
    int index;

    env.subscribe(words);
    bench.channel_prn = chp_l5_code::random_prn();
    bench.satellite = new(bench.channel_prn);
    bench.satellite.cn0_dbhz = 50.0;
    bench.satellite.doppler_rate_hz_s = 0.0;
    bench.search_bin = 0;
    bench.satellite.doppler_hz = real'(chp_random::range(-300, 300));
    bench.satellite.code_phase_chips = real'(chp_random::range(0, 200_000)) + chp_random::uniform();
    bench.satellite.carrier_phase_cycles = chp_random::uniform();
    env.fe.add_satellite(bench.satellite);
    bench.acq.corr.begin_test();
    bench.acq.setup_ring();

    // Send the sequencer's records to ring 2, so that ring 3 holds acquisition records alone
    env.host.write_ok(ring_address(EventRing, DmaRingControl), 32'd0);
    env.host.write_ok(ring_address(EventRing, DmaRingBaseLo), EventRingBase[31:0]);
    env.host.write_ok(ring_address(EventRing, DmaRingBaseHi), 32'(EventRingBase[39:32]));
    env.host.write_ok(ring_address(EventRing, DmaRingSize), 32'(EventRingSize));
    env.host.write_ok(ring_address(EventRing, DmaRingControl), 32'd1);
    env.host.write_ok(WindowDma + 16'(DmaRingMap), (32'(DmaRingMapReset) & ~(32'h3 << (2 * SeqRecordSource)))
                      | (32'(EventRing) << (2 * SeqRecordSource)));

    // Keep the channel manual until the host hands it off, with a pull-in that outlasts the test
    bench.write_generator_page(bench.channel);
    bench.write_seq(SeqHandoffTimeout, 32'd4);
    bench.write_seq(SeqPullInTimeout, 32'd200);
    bench.write_seq(SeqStartLead, 32'(SamplesPerMs));
    bench.write_seq(SeqControl, 32'd0);
    bench.write_seq(SeqStatus, 32'hFFFF_FFFF);

    // Place the decimation filter centres off_grid into a chip just before the capture. A capture
    // starts on an odd receiver sample, and each centre lies 1.5 samples before its sample.
    centre = (longint'(bench.acq.corr.now()) + 2_000) | longint'(1);
    chips = bench.satellite.code_phase_at(centre + bench.acq.corr.offset);
    bench.satellite.code_phase_chips += 0.75 + off_grid - (chips - $floor(chips));
    chp_report::info(name, $sformatf(
                     "satellite PRN %0d at %.1f Hz, %.1f dB-Hz, %.3f chip off the snapshot grid, channel %0d manual",
                     bench.satellite.prn, bench.satellite.doppler_hz, bench.satellite.cn0_dbhz, off_grid,
                     bench.channel));

    // Capture, load the code and search one bin of one block in an unnamed job
    bench.acq.blocks = 1;
    bench.acq.start_capture();
    bench.acq.load_code(bench.satellite.prn, "host search");
    bench.acq.finish_capture();
    bench.host_search("host search", -1, 0, result);
    true_lag = capture_lag(bench.satellite, bench.acq.capture_time, bench.acq.corr.offset);
    chp_report::info(name, $sformatf("result: lag word 0x%08h, power %0d, early %0d, late %0d, true lag %.3f",
                                     result.lag[0], result.power[0], result.early[0], result.late[0], true_lag));

    // Check that the capture kept the placement, and take the grid distance from its code epoch
    placed = $ceil(true_lag) - true_lag;
    grid_distance = placed < 0.5 ? placed : 1.0 - placed;
    bench.check(placed - off_grid < 0.01 && off_grid - placed < 0.01, $sformatf(
                "capture at sample %0d has its filter centres %.3f chip into a chip, placed at %.3f",
                bench.acq.capture_time, placed, off_grid));

    // Hand the channel off from the held result
    mark = bench.stages.changes.size();
    rate_writes = words.rate_writes;
    bench.write_seq(SeqCommand, (32'(SeqCommandHandoff) << SeqCommandOpLsb) | 32'(bench.channel));
    bench.wait_cause(CauseHostHandoff, mark, 20_000, index);
    bench.wait_cause(CauseHandoffDone, mark, 200_000, index);
    for (int waited = 0; waited < 200_000 && words.rate_writes == rate_writes; waited += 100) env.cycles(100);
    if (words.rate_writes == rate_writes) begin
      chp_report::error(name, "no start words written after the handoff");
      bench.finish();
      return;
    end

    // Compare the start code phase with the satellite's at the start sample
    start_sample = longint'({words.words[PageStartHi], words.words[PageStartLo]});
    chips = bench.satellite.code_phase_at(start_sample + bench.acq.corr.offset);
    chips -= real'(CodeLength) * $floor(chips / real'(CodeLength));
    replica = real'(words.words[13]) + real'(words.words[PageCodeFraction]) / 4294967296.0;
    error = chips - replica;
    error -= real'(CodeLength) * $floor(error / real'(CodeLength) + 0.5);
    chp_report::info(name, $sformatf(
                     "start at sample %0d: replica at chip %.3f, satellite at chip %.3f, error %.3f chip",
                     start_sample, replica, chips, error));
    bench.check(error <= 0.25 && error >= -0.25, $sformatf(
                "handoff start %.3f chip from the satellite's code phase, budget 0.25 chip (snapshot %.3f chip off grid)",
                error, off_grid));
    bench.check((error < 0.0 ? -error : error) < grid_distance, $sformatf(
                "handoff start %.3f chip from the satellite, no closer than the nearest chip of the grid at %.3f chip",
                error, grid_distance));

    // Let the channel run under the correlator model, then end its pull-in
    bench.acq.corr.wait_dumps(3, 600_000);
    env.host.abort(bench.channel);
    env.cycles(5_000);
    bench.finish();
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "search_cancel": test_search_cancel(env, name);
      "search_tag": test_search_tag(env, name);
      "search_handoff": test_search_handoff(env, name);
      default: found = 0;
    endcase
  endtask
endpackage
