// Acquisition top-level tests

package chp_acq_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import ref_fe_pkg::*;

  localparam int unsigned FftPoints = 32_768;
  localparam logic [15:0] SnapCommand = WindowSnapshot + 16'h000;
  localparam logic [15:0] SnapStatus = WindowSnapshot + 16'h004;
  localparam logic [15:0] SnapError = WindowSnapshot + 16'h008;
  localparam logic [15:0] SnapEvents = WindowSnapshot + 16'h010;
  localparam logic [15:0] SnapCaptureControl = WindowSnapshot + 16'h014;
  localparam logic [15:0] SnapCaptureLength = WindowSnapshot + 16'h018;
  localparam logic [15:0] SnapLength = WindowSnapshot + 16'h01C;
  localparam logic [15:0] SnapBlanked = WindowSnapshot + 16'h020;
  localparam logic [15:0] SnapTimeLo = WindowSnapshot + 16'h024;
  localparam logic [15:0] SnapTimeHi = WindowSnapshot + 16'h028;
  localparam logic [15:0] SnapExportAddrLo = WindowSnapshot + 16'h02C;
  localparam logic [15:0] SnapExportAddrHi = WindowSnapshot + 16'h030;
  localparam logic [15:0] SnapExportFirst = WindowSnapshot + 16'h034;
  localparam logic [15:0] SnapExportWords = WindowSnapshot + 16'h038;
  localparam int unsigned SnapEventCaptureDone = 0;
  localparam int unsigned SnapEventExportDone = 1;
  localparam logic [39:0] ExportBase = 40'h20_0000_0000;
  localparam logic [39:0] AcqRingBase = 40'h10_0030_0000;
  localparam int unsigned AcqRing = 3;
  localparam int unsigned AcqRingSize = 16;

  function automatic logic [15:0] acq_address(logic [9:0] offset);
    return WindowAcq + 16'(offset);
  endfunction

  function automatic logic [15:0] ring_address(int ring, logic [4:0] offset);
    return WindowDma + 16'(DmaRingBlock) + 16'(ring * DmaRingStride) + 16'(offset);
  endfunction

  function automatic logic [31:0] frequency_word(real hertz);
    return 32'($rtoi(hertz / SampleRateHz * 4294967296.0 + (hertz >= 0.0 ? 0.5 : -0.5)));
  endfunction

  // Decimated stream of antenna 0 rebuilt from the published ticks
  class snapshot_model extends chp_subscriber;
    sample_t tick_i[longint];
    sample_t tick_q[longint];

    virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
      tick_i[longint'(index)] = i0;
      tick_q[longint'(index)] = q0;
    endfunction

    virtual function void hardware_reset();
      tick_i.delete();
      tick_q.delete();
    endfunction

    function int tap(longint index, bit quadrature, output bit missing);
      missing = 0;
      if (index < 0) return 0;
      if (!tick_i.exists(index)) begin
        missing = 1;
        return 0;
      end
      return quadrature ? int'(tick_q[index]) : int'(tick_i[index]);
    endfunction

    // Decimated sample formed at the tick of sample n, stored as one snapshot byte
    function logic [7:0] decimated(longint n, output bit missing);
      int component[2];
      bit gap[4];
      for (int part = 0; part < 2; part++) begin
        component[part] = tap(n - 3, part[0], gap[0]) + 3 * tap(n - 2, part[0], gap[1])
            + 3 * tap(n - 1, part[0], gap[2]) + tap(n, part[0], gap[3]) + 4;
        component[part] = component[part] >>> 3;
      end
      missing = gap[0] | gap[1] | gap[2] | gap[3];
      return {4'(component[1]), 4'(component[0])};
    endfunction
  endclass

  // Results of one search as the registers give them
  typedef struct {
    logic [31:0] lag[4];
    logic [31:0] power[4];
    logic [31:0] early[4];
    logic [31:0] late[4];
    logic [55:0] floor_sum;
    logic [31:0] floor_mean;
    logic [31:0] ratio;
    logic [31:0] below;
    logic [31:0] above;
    logic [31:0] frequency;
    logic [31:0] cycles;
    logic [63:0] start_time;
    logic [31:0] flags;
    logic [31:0] jobs;
  } acq_result_regs_t;

  // Float64 search results read back from the script
  typedef struct {
    int bin;
    int phase;
    real ratio_db;
    real below_db;
    real above_db;
  } float_result_t;

  class acq_bench;
    chp_env env;
    chp_top_tests::corr_bench corr;
    snapshot_model snapshot;
    string name;
    int blocks = 2;
    int bin_count = 3;
    int stride = CodeLength;
    int power_shift = 1;
    int product_shift = 14;
    logic [31:0] forward_scale = 32'h0F0;
    logic [31:0] inverse_scale = 32'h7F00;
    logic [31:0] code_scale = 32'h0F;
    int code_amplitude = 8;
    logic [31:0] freq_step = AcqFreqStepReset;
    logic [31:0] freq_first;
    int capture_length;
    logic [63:0] capture_time;
    int capture_blanked;
    int seen_records;
    int job_channel = -1;
    // The job checked next is a sequencer request, whose records carry flag bit 3
    bit job_from_request = 0;

    function new(chp_env env, string name);
      this.env = env;
      this.name = name;
      corr = new(env);
      snapshot = new();
      env.subscribe(snapshot);
    endfunction

    task automatic poll(logic [15:0] address, int bit_index, int limit_cycles, string what,
                        output logic [31:0] value);
      for (int waited = 0; ; waited += 2000) begin
        env.host.read_ok(address, value);
        if (value[bit_index]) return;
        if (waited >= limit_cycles) begin
          chp_report::error("acq", $sformatf("%s: bit %0d of 0x%04h never set, 0x%08h", what, bit_index, address,
                                             value));
          return;
        end
        env.cycles(2000);
      end
    endtask

    task automatic load_code(int prn, string label);
      logic [31:0] value;
      env.host.write_ok(acq_address(AcqXa), (32'(LfsrAllOnes) << AcqInitLsb) | 32'(XaTapsL5));
      env.host.write_ok(acq_address(AcqXbi), (32'(chp_l5_code::xb_init(0, prn)) << AcqInitLsb) | 32'(XbTapsL5));
      env.host.write_ok(acq_address(AcqXbq), (32'(chp_l5_code::xb_init(1, prn)) << AcqInitLsb) | 32'(XbTapsL5));
      env.host.write_ok(acq_address(AcqCodeControl), (code_scale << AcqCodeScaleLsb) | 32'(code_amplitude));
      env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
      env.host.write_ok(acq_address(AcqCommand), 32'd1 << AcqCommandCode);
      env.host.read_ok(acq_address(AcqError), value);
      if (value[AcqErrorBits-1:0] != 0) chp_report::error("acq", $sformatf("%s: code command refused, 0x%08h", label, value));
      for (int waited = 0; ; waited += 2000) begin
        env.host.read_ok(acq_address(AcqStatus), value);
        if (value[AcqStatusCodeReadyBit] && !value[AcqStatusBusyBit]) break;
        if (waited >= 400_000) begin
          chp_report::error("acq", $sformatf("%s: code spectrum not ready, status 0x%08h", label, value));
          break;
        end
        env.cycles(2000);
      end
      chp_report::info("acq", $sformatf("%s: code spectrum of PRN %0d ready", label, prn));
    endtask

    // Start a capture and return without waiting for it
    task automatic start_capture();
      capture_length = (blocks - 1) * stride + 2 * CodeLength;
      env.host.write_ok(SnapEvents, 32'hFFFF_FFFF);
      env.host.write_ok(SnapError, 32'hFFFF_FFFF);
      env.host.write_ok(SnapCaptureControl, 32'd0);
      env.host.write_ok(SnapCaptureLength, 32'(capture_length));
      env.host.write_ok(SnapCommand, 32'd1);
      chp_report::info("acq", $sformatf("capture of %0d samples started near sample %0d", capture_length,
                                        corr.now()));
    endtask

    task automatic finish_capture();
      logic [31:0] value;
      logic [31:0] high;
      poll(SnapEvents, SnapEventCaptureDone, 600_000, "capture", value);
      env.host.read_ok(SnapError, value);
      if (value != 0) chp_report::error("acq", $sformatf("SnapError 0x%08h after the capture", value));
      env.host.read_ok(SnapStatus, value);
      if (!value[4] || value[1:0] != 0) chp_report::error("acq", $sformatf("SnapStatus 0x%08h after the capture", value));
      env.host.read_ok(SnapLength, value);
      if (int'(value) != capture_length) begin
        chp_report::error("acq", $sformatf("SnapLength %0d, expected %0d", value, capture_length));
      end
      env.host.read_ok(SnapBlanked, value);
      capture_blanked = int'(value);
      env.host.read_ok(SnapTimeLo, value);
      env.host.read_ok(SnapTimeHi, high);
      capture_time = {high, value};
      if (capture_time[0] != 1'b1) begin
        chp_report::error("acq", $sformatf("capture starts at sample %0d, not a decimated sample", capture_time));
      end
      chp_report::info("acq", $sformatf("capture done: start sample %0d, %0d blanked", capture_time,
                                        capture_blanked));
    endtask

    task automatic setup_ring();
      env.host.write_ok(ring_address(AcqRing, DmaRingControl), 32'd0);
      env.host.write_ok(ring_address(AcqRing, DmaRingBaseLo), AcqRingBase[31:0]);
      env.host.write_ok(ring_address(AcqRing, DmaRingBaseHi), 32'(AcqRingBase[39:32]));
      env.host.write_ok(ring_address(AcqRing, DmaRingSize), 32'(AcqRingSize));
      env.host.write_ok(ring_address(AcqRing, DmaRingControl), 32'd1);
      seen_records = 0;
    endtask

    task automatic run_search(bit refine, string label, output acq_result_regs_t result);
      logic [31:0] value;
      env.host.write_ok(acq_address(AcqForwardScale), forward_scale);
      env.host.write_ok(acq_address(AcqInverseScale), inverse_scale);
      env.host.write_ok(acq_address(AcqJobControl), 32'(blocks) << AcqBlocksLsb | 32'(bin_count) << AcqBinsLsb
                        | 32'(power_shift) << AcqPowerShiftLsb | 32'(product_shift) << AcqProductShiftLsb
                        | 32'(refine) << AcqRefineBit | 32'd1 << AcqRecordBit);
      env.host.write_ok(acq_address(AcqJobChannel), job_channel < 0 ? 32'd0 : (32'd1 << 8) | 32'(job_channel));
      env.host.write_ok(acq_address(AcqFreqFirst), freq_first);
      env.host.write_ok(acq_address(AcqFreqStep), freq_step);
      env.host.write_ok(acq_address(AcqStride), 32'(stride));
      env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
      env.host.write_ok(acq_address(AcqCommand), 32'd1 << AcqCommandSearch);
      chp_report::info("acq", $sformatf("%s: search of %0d bins from word %0d, %0d blocks, refine %0d", label, bin_count,
                                        $signed(freq_first), blocks, refine));
      poll(acq_address(AcqError), AcqIrqDoneBit, (3 * bin_count * blocks + 8 + (refine ? 6 * blocks + 1 : 0)) * FftPoints,
           label, value);
      if (value[4:0] != 0) chp_report::error("acq", $sformatf("%s: job refused, AcqError 0x%08h", label, value));
      if (value[7:5] != 0) begin
        chp_report::error("acq", $sformatf("%s: overflow or saturation with these scalings, AcqError 0x%08h", label,
                                           value));
      end
      read_results(refine, label, result);
    endtask

    // Read every result register
    task automatic read_results(bit refine, string label, output acq_result_regs_t result);
      logic [31:0] value;
      logic [31:0] high;
      for (int n = 0; n < 4; n++) begin
        logic [9:0] base = AcqPeakBase + 10'(n * AcqPeakStride);
        env.host.read_ok(acq_address(base + 10'(AcqPeakLag)), result.lag[n]);
        env.host.read_ok(acq_address(base + 10'(AcqPeakPower)), result.power[n]);
        env.host.read_ok(acq_address(base + 10'(AcqPeakEarly)), result.early[n]);
        env.host.read_ok(acq_address(base + 10'(AcqPeakLate)), result.late[n]);
      end
      env.host.read_ok(acq_address(AcqFloorLo), value);
      env.host.read_ok(acq_address(AcqFloorHi), high);
      result.floor_sum = {high[23:0], value};
      env.host.read_ok(acq_address(AcqFloorMean), result.floor_mean);
      env.host.read_ok(acq_address(AcqRatio), result.ratio);
      env.host.read_ok(acq_address(AcqRefineBelow), result.below);
      env.host.read_ok(acq_address(AcqRefineAbove), result.above);
      env.host.read_ok(acq_address(AcqPeakFreq), result.frequency);
      env.host.read_ok(acq_address(AcqCycles), result.cycles);
      env.host.read_ok(acq_address(AcqTimeLo), value);
      env.host.read_ok(acq_address(AcqTimeHi), high);
      result.start_time = {high, value};
      env.host.read_ok(acq_address(AcqResultFlags), result.flags);
      env.host.read_ok(acq_address(AcqJobs), result.jobs);
      for (int n = 0; n < 4; n++) begin
        chp_report::info("acq", $sformatf("%s: peak %0d code phase %0d bin %0d power %0d early %0d late %0d", label,
                                          n, result.lag[n][13:0], result.lag[n][21:16], result.power[n],
                                          result.early[n], result.late[n]));
      end
      chp_report::info("acq", $sformatf("%s: floor mean %0d, ratio 0x%04h, refine %0d/%0d, %0d cycles, flags 0x%03h",
                                        label, result.floor_mean, result.ratio, result.below, result.above,
                                        result.cycles, result.flags));
      check_derived(result, refine, label);
    endtask

    // Floor mean, secondary ratio, peak frequency and flags from the other results
    function void check_derived(acq_result_regs_t result, bit refine, string label);
      longint unsigned mean = longint'(result.floor_sum) / longint'(bin_count * CodeLength);
      longint unsigned ratio;
      if (mean > 64'hFFFF_FFFF) mean = 64'hFFFF_FFFF;
      if (result.floor_mean != 32'(mean)) begin
        chp_report::error("acq", $sformatf("%s: floor mean %0d, floor sum gives %0d", label, result.floor_mean, mean));
      end
      ratio = result.power[1] == 0 ? 64'hFFFF : (256 * longint'(result.power[0])) / longint'(result.power[1]);
      if (ratio > 64'hFFFF) ratio = 64'hFFFF;
      if (result.ratio != 32'(ratio)) begin
        chp_report::error("acq", $sformatf("%s: ratio 0x%04h, peaks give 0x%04h", label, result.ratio, ratio));
      end
      if (result.frequency != freq_first + 32'(result.lag[0][21:16]) * freq_step) begin
        chp_report::error("acq", $sformatf("%s: peak frequency word %0d does not belong to bin %0d", label,
                                           $signed(result.frequency), result.lag[0][21:16]));
      end
      // The valid-peak field is read as a count or as one bit per peak, because its wording allows both
      if (result.flags[3] != refine || result.flags[4] != (job_channel >= 0)
          || !(result.flags[11:8] inside {4'd4, 4'hF})
          || result.flags[2:0] != 0) begin
        chp_report::error("acq", $sformatf("%s: result flags 0x%03h", label, result.flags));
      end
      if (result.start_time != capture_time) begin
        chp_report::error("acq", $sformatf("%s: search time %0d, capture started at %0d", label, result.start_time,
                                           capture_time));
      end
      for (int n = 1; n < 4; n++) begin
        if (result.power[n] > result.power[n-1]) begin
          chp_report::error("acq", $sformatf("%s: peak %0d stronger than peak %0d", label, n, n - 1));
        end
      end
    endfunction

    task automatic read_record(int slot, output record_t record);
      logic [63:0] words[8];
      for (int w = 0; w < 8; w++) words[w] = env.memory.read64(AcqRingBase + 40'(slot * 64 + 8 * w));
      record = {words[7], words[6], words[5], words[4], words[3], words[2], words[1], words[0]};
    endtask

    // Both acquisition records of the last job in the ring against the result registers
    task automatic check_records(acq_result_regs_t result, bit refine, string label);
      logic [31:0] write_index;
      record_t parts[2];
      bit have[2];
      int found = 0;
      for (int waited = 0; waited < 20_000; waited += 500) begin
        env.host.read_ok(ring_address(AcqRing, DmaRingWriteIndex), write_index);
        if (int'(write_index) >= seen_records + 2) break;
        env.cycles(500);
      end
      for (int slot = seen_records; slot < int'(write_index); slot++) begin
        record_t record;
        read_record(slot % AcqRingSize, record);
        if (record.header.record_type != RecordAcquisition) continue;
        if (have[record.header.flags[0]]) begin
          chp_report::error("acq", $sformatf("%s: two records of part %0d", label, record.header.flags[0]));
        end
        parts[record.header.flags[0]] = record;
        have[record.header.flags[0]] = 1;
        found++;
      end
      seen_records = int'(write_index);
      env.host.write_ok(ring_address(AcqRing, DmaRingReadIndex), write_index);
      if (found != 2) begin
        logic [31:0] drops;
        logic [31:0] errors;
        env.host.read_ok(WindowDma + 16'(DmaSourceDrops) + 16'(4 * DmaSourceAcquisition), drops);
        env.host.read_ok(acq_address(AcqError), errors);
        chp_report::error("acq", $sformatf("%s: %0d acquisition records in the ring, expected 2 (DMA source drops %0d, AcqError 0x%03h)",
                                           label, found, drops, errors));
      end

      // Check the headers and words of the parts that arrived
      for (int part = 0; part < 2; part++) begin
        record_header_t header = parts[part].header;
        if (!have[part]) continue;
        if (header.channel != (job_channel < 0 ? 8'hFF : 8'(job_channel)) || header.generation != 0
            || header.task_num != 0 || header.sequence_num != result.jobs[15:0]
            || header.flags != 16'({job_from_request, refine, job_channel >= 0, 1'(part)})) begin
          chp_report::error("acq", $sformatf("%s: part %0d header 0x%016h", label, part, header));
        end
        if (parts[part].time_stamp != result.start_time) begin
          chp_report::error("acq", $sformatf("%s: part %0d time %0d, expected %0d", label, part,
                                             parts[part].time_stamp, result.start_time));
        end
      end
      if (have[0]) begin
        check_word(label, 0, 2, parts[0].payload[0], {result.power[1], result.power[0]});
        check_word(label, 0, 3, parts[0].payload[1], {result.power[3], result.power[2]});
        check_word(label, 0, 4, parts[0].payload[2], {2'b0, result.lag[3][13:0], 2'b0, result.lag[2][13:0], 2'b0,
                                                      result.lag[1][13:0], 2'b0, result.lag[0][13:0]});
        check_word(label, 0, 5, parts[0].payload[3], {result.flags[15:0], result.ratio[15:0], 2'b0,
                                                      result.lag[3][21:16], 2'b0, result.lag[2][21:16], 2'b0,
                                                      result.lag[1][21:16], 2'b0, result.lag[0][21:16]});
        check_word(label, 0, 6, parts[0].payload[4], {result.frequency, result.floor_mean});
        check_word(label, 0, 7, parts[0].payload[5], {result.above, result.below});
      end
      if (have[1]) begin
        for (int n = 0; n < 4; n++) check_word(label, 1, 2 + n, parts[1].payload[n], {result.late[n], result.early[n]});
        check_word(label, 1, 6, parts[1].payload[4], {8'b0, result.floor_sum});
        check_word(label, 1, 7, parts[1].payload[5], {32'b0, result.cycles});
      end
      chp_report::info("acq", $sformatf("%s: %0d acquisition records checked against the result registers", label,
                                        found));
    endtask

    function void check_word(string label, int part, int word, logic [63:0] seen, logic [63:0] expected);
      if (seen !== expected) begin
        chp_report::error("acq", $sformatf("%s: record part %0d word %0d 0x%016h, expected 0x%016h", label, part,
                                           word, seen, expected));
      end
    endfunction

    // Export the capture to host memory and check every byte against the decimated ticks
    task automatic export_snapshot(output logic [7:0] bytes[$]);
      logic [31:0] value;
      int words = (capture_length + 7) / 8;
      int mismatches = 0;
      int unknown = 0;
      env.host.write_ok(SnapExportAddrLo, ExportBase[31:0]);
      env.host.write_ok(SnapExportAddrHi, 32'(ExportBase[39:32]));
      env.host.write_ok(SnapExportFirst, 32'd0);
      env.host.write_ok(SnapExportWords, 32'(words));
      env.host.write_ok(SnapCommand, 32'd2);
      poll(SnapEvents, SnapEventExportDone, 40 * words + 20_000, "export", value);
      env.host.read_ok(SnapError, value);
      if (value != 0) chp_report::error("acq", $sformatf("SnapError 0x%08h after the export", value));
      bytes.delete();
      for (int m = 0; m < 8 * words; m++) begin
        logic [7:0] expected;
        bit missing;
        logic [39:0] address = ExportBase + 40'(m);
        logic [7:0] seen = env.memory.written(address) ? env.memory.memory[address] : 8'hxx;
        expected = m < capture_length ? snapshot.decimated(longint'(capture_time) + 2 * longint'(m), missing) : 8'h00;
        if (m < capture_length && missing) unknown++;
        else if (seen !== expected) begin
          if (mismatches < 5) begin
            chp_report::error("acq", $sformatf("exported sample %0d is 0x%02h, decimated ticks give 0x%02h", m, seen,
                                               expected));
          end
          mismatches++;
        end
        if (m < capture_length) bytes.push_back(seen);
      end
      if (unknown > 0) chp_report::error("acq", $sformatf("%0d captured samples have no published ticks", unknown));
      if (mismatches > 0) chp_report::error("acq", $sformatf("%0d exported bytes differ from the model", mismatches));
      chp_report::info("acq", $sformatf("export of %0d words checked against the decimated ticks", words));
    endtask

    // Write the job, code and samples under build/ and run the float64 search on them
    task automatic float_search(int prn, logic [7:0] bytes[$], string label, output float_result_t result);
      string base = $sformatf("build/acqtop/%s_%s", name, label);
      string job_path = {base, "_job.txt"};
      string code_path = {base, "_code.txt"};
      string snapshot_path = {base, "_snapshot.txt"};
      string result_path = {base, "_result.txt"};
      bit chips_i[];
      bit chips_q[];
      int file;
      int status;
      string key;
      real value;
      bit seen[string];

      void'($system("mkdir -p build/acqtop"));
      void'($system({"rm -f ", result_path}));
      file = $fopen(job_path, "w");
      if (file == 0) chp_report::fatal("acq", {"cannot write ", job_path});
      $fdisplay(file, "length %0d\nblocks %0d\nbins %0d\nstride %0d", CodeLength, blocks, bin_count, stride);
      $fdisplay(file, "freq_first %0d\nfreq_step %0d\nfft_points %0d\nsamples %0d", freq_first, freq_step,
                FftPoints, bytes.size());
      $fclose(file);
      chp_l5_code::chips(0, prn, chips_i);
      chp_l5_code::chips(1, prn, chips_q);
      file = $fopen(code_path, "w");
      if (file == 0) chp_report::fatal("acq", {"cannot write ", code_path});
      for (int k = 0; k < CodeLength; k++) $fdisplay(file, "%0d %0d", chips_i[k], chips_q[k]);
      $fclose(file);
      file = $fopen(snapshot_path, "w");
      if (file == 0) chp_report::fatal("acq", {"cannot write ", snapshot_path});
      foreach (bytes[m]) begin
        logic [7:0] packed_sample = bytes[m];
        $fdisplay(file, "%0d %0d", int'(packed_sample[3:0]) - (packed_sample[3] ? 16 : 0),
                  int'(packed_sample[7:4]) - (packed_sample[7] ? 16 : 0));
      end
      $fclose(file);

      chp_report::info("acq", {label, ": running scripts/acq_search.py"});
      status = $system({"python3 scripts/acq_search.py ", job_path, " ", code_path, " ", snapshot_path, " ",
                        result_path});
      if (status != 0) chp_report::error("acq", $sformatf("%s: float64 search exited with status %0d", label, status));
      file = $fopen(result_path, "r");
      if (file == 0) begin
        chp_report::error("acq", {label, ": no result from the float64 search"});
        result = '{-1, -1, 0.0, 0.0, 0.0};
        return;
      end
      while (!$feof(file)) begin
        string line;
        if ($fgets(line, file) == 0) break;
        if (line == "\n" || line == "") continue;
        if ($sscanf(line, "%s %f", key, value) != 2) begin
          chp_report::error("acq", {label, ": unparsed line in the float64 result: ", line});
          continue;
        end
        seen[key] = 1;
        case (key)
          "bin": result.bin = $rtoi(value);
          "phase": result.phase = $rtoi(value);
          "ratio_db": result.ratio_db = value;
          "below_db": result.below_db = value;
          "above_db": result.above_db = value;
          default: chp_report::error("acq", {label, ": unknown key in the float64 result: ", key});
        endcase
      end
      $fclose(file);
      if (seen.size() != 5) chp_report::error("acq", $sformatf("%s: %0d of 5 float64 results found", label, seen.size()));
    endtask

    // Engine against float64 and against the satellite's own code phase and bin
    function void compare(string label, acq_result_regs_t result, float_result_t float_result, int true_bin,
                          int true_phase, bit refine);
      real floor = real'(result.floor_sum) / real'(bin_count * CodeLength);
      real ratio_db = 10.0 * $log10(real'(result.power[0]) / floor);
      int phase = int'(result.lag[0][13:0]);
      int bin = int'(result.lag[0][21:16]);
      chp_report::info("acq", $sformatf("%s: engine peak %0d/%0d at %.2f dB, float64 %0d/%0d at %.2f dB, satellite %0d/%0d",
                                        label, phase, bin, ratio_db, float_result.phase, float_result.bin,
                                        float_result.ratio_db, true_phase, true_bin));
      $display("FIGURE %s peak to floor: engine %.2f dB, float64 %.2f dB, difference %.2f dB, limit 1.0 dB", label,
               ratio_db, float_result.ratio_db, ratio_db - float_result.ratio_db);
      if (phase != float_result.phase || bin != float_result.bin) begin
        chp_report::error("acq", $sformatf("%s: engine peak at code phase %0d bin %0d, float64 at %0d bin %0d", label,
                                           phase, bin, float_result.phase, float_result.bin));
      end
      if (phase != true_phase || bin != true_bin) begin
        chp_report::error("acq", $sformatf("%s: engine peak at code phase %0d bin %0d, satellite at %0d bin %0d", label,
                                           phase, bin, true_phase, true_bin));
      end
      if (ratio_db - float_result.ratio_db > 1.0 || float_result.ratio_db - ratio_db > 1.0) begin
        chp_report::error("acq", $sformatf("%s: peak to floor %.2f dB, float64 %.2f dB", label, ratio_db,
                                           float_result.ratio_db));
      end
      if (refine) begin
        real below_db = 10.0 * $log10(real'(result.below) / floor);
        real above_db = 10.0 * $log10(real'(result.above) / floor);
        $display("FIGURE %s refine bins: engine %.2f/%.2f dB, float64 %.2f/%.2f dB over the floor, limit 1.0 dB", label,
                 below_db, above_db, float_result.below_db, float_result.above_db);
        if (below_db - float_result.below_db > 1.0 || float_result.below_db - below_db > 1.0
            || above_db - float_result.above_db > 1.0 || float_result.above_db - above_db > 1.0) begin
          chp_report::error("acq", $sformatf("%s: refine bins %.2f/%.2f dB, float64 %.2f/%.2f dB", label, below_db,
                                             above_db, float_result.below_db, float_result.above_db));
        end
        if ((result.below > result.above) != (float_result.below_db > float_result.above_db)) begin
          chp_report::error("acq", $sformatf("%s: stronger refine bin differs from float64", label));
        end
      end
    endfunction
  endclass

  // Code phase where the satellite's code epoch falls in a capture, with its decimated samples centred on chips
  function automatic int capture_phase(chp_satellite satellite, logic [63:0] capture_time, longint offset);
    real chips = satellite.code_phase_at(longint'(capture_time) + offset) - 0.75;
    real into = chips - real'(CodeLength) * $floor(chips / real'(CodeLength));
    return (CodeLength - int'($floor(into))) % CodeLength;
  endfunction

  // Snapshot position of the satellite's code epoch, where a filter centre meets the start of chip 0.
  // The search peaks at the sample nearest half a sample past it.
  function automatic real capture_lag(chp_satellite satellite, logic [63:0] capture_time, longint offset);
    real chips = satellite.code_phase_at(longint'(capture_time) + offset) - 0.75;
    real into = chips - real'(CodeLength) * $floor(chips / real'(CodeLength));
    return real'(CodeLength) - into;
  endfunction

  // Shift each satellite so that every decimated sample's filter centre sits mid-chip
  function automatic void centre_chips(chp_satellite satellite, longint offset);
    real chips = satellite.code_phase_at(offset);
    satellite.code_phase_chips += 0.75 - (chips - $floor(chips));
  endfunction

  // Cold acquisition while two channels track: capture, code spectrum, search, refine, export, float64 check
  task automatic test_cold(chp_env env, string name);
    acq_bench bench = new(env, name);
    chp_satellite satellites[3];
    int prns[3];
    int first_bin = chp_random::range(-8, 6);
    int channels[2];
    int dumps_before;
    acq_result_regs_t result;
    float_result_t float_result;
    logic [7:0] bytes[$];
    bit with_capture = 1;

    void'($value$plusargs("blocks=%d", bench.blocks));
    void'($value$plusargs("bins=%d", bench.bin_count));
    if ($test$plusargs("no_capture")) with_capture = 0;

    // Three satellites, two of them two bin_count apart inside the search
    for (int s = 0; s < 3; s++) begin
      do prns[s] = chp_l5_code::random_prn(); while (s > 0 && (prns[s] == prns[0] || prns[s] == prns[s-1]));
      satellites[s] = new(prns[s]);
      satellites[s].cn0_dbhz = 47.0 + 4.0 * chp_random::uniform();
      satellites[s].doppler_rate_hz_s = 0.0;
      satellites[s].code_phase_chips = real'(chp_random::range(0, 200_000)) + chp_random::uniform();
      satellites[s].carrier_phase_cycles = chp_random::uniform();
      env.fe.add_satellite(satellites[s]);
    end
    satellites[0].doppler_hz = 500.0 * real'(first_bin) + real'(chp_random::range(-120, 120));
    satellites[1].doppler_hz = 500.0 * real'(first_bin + 2) + real'(chp_random::range(-120, 120));
    satellites[2].doppler_hz = 500.0 * real'(first_bin + 8) + real'(chp_random::range(-200, 200));
    bench.freq_first = 32'(first_bin) * bench.freq_step;
    foreach (satellites[s]) begin
      chp_report::info("test", $sformatf("satellite PRN %0d at %.1f Hz, %.1f dB-Hz", prns[s], satellites[s].doppler_hz,
                                         satellites[s].cn0_dbhz));
    end

    bench.corr.begin_test();
    foreach (satellites[s]) centre_chips(satellites[s], bench.corr.offset);
    bench.setup_ring();

    // Track the two searched satellites
    channels[0] = chp_random::range(0, env.num_channels - 1);
    do channels[1] = chp_random::range(0, env.num_channels - 1); while (channels[1] == channels[0]);
    for (int c = 0; c < 2; c++) begin
      chp_channel_setup setup = new();
      setup.from_satellite(satellites[c], bench.corr.now() + 4000, bench.corr.offset);
      setup.spacing = chp_random::range(2, 16);
      bench.corr.start_channel(channels[c], setup);
    end
    bench.corr.wait_dumps(2);

    // Capture while the code spectrum of the first PRN is computed, with dumps checked throughout
    dumps_before = bench.corr.model.dumps_checked;
    if (with_capture) bench.start_capture();
    bench.load_code(prns[0], "first PRN");
    if (!with_capture) begin
      bench.corr.wait_dumps(6);
      bench.corr.end_test();
      return;
    end
    bench.finish_capture();
    if (bench.corr.model.dumps_checked - dumps_before < 4) begin
      chp_report::error("test", $sformatf("only %0d dumps checked across the capture",
                                          bench.corr.model.dumps_checked - dumps_before));
    end

    // Search and refine the first PRN, and compare with float64 on the exported snapshot
    bench.run_search(1, "first PRN", result);
    bench.check_records(result, 1, "first PRN");
    bench.export_snapshot(bytes);
    bench.float_search(prns[0], bytes, "first", float_result);
    bench.compare("first PRN", result, float_result, 0, capture_phase(satellites[0], bench.capture_time,
                                                                      bench.corr.offset), 1);

    // Search the second PRN on the same snapshot
    bench.load_code(prns[1], "second PRN");
    bench.run_search(0, "second PRN", result);
    bench.check_records(result, 0, "second PRN");
    bench.float_search(prns[1], bytes, "second", float_result);
    bench.compare("second PRN", result, float_result, 2, capture_phase(satellites[1], bench.capture_time,
                                                                       bench.corr.offset), 0);
    chp_report::info("test", $sformatf("%0d dumps checked while the engine ran",
                                       bench.corr.model.dumps_checked - dumps_before));
    bench.corr.end_test();
  endtask

  // Carrier word of the last start that the sequencer wrote for a channel
  class start_carrier_watch extends chp_subscriber;
    int channel;
    logic [31:0] carrier;
    int writes;

    function new(int channel);
      this.channel = channel;
    endfunction

    virtual function void cfg(cfg_access_t access);
      if (int'(access.channel) != channel || access.op != CfgWrite || access.word != PageCarrierFreq) return;
      carrier = access.data;
      writes++;
    endfunction
  endclass

  // A narrow search of the sequencer asks for a fresh capture while the host's own capture holds the
  // snapshot, is refused, waits, and captures through a pulse burst. The stored samples, the blanked
  // count and the search are checked against the front-end model and the float64 search.
  task automatic test_blank_capture(chp_env env, string name);
    ref_fe_model model = new(env.fe, env.num_antennas);
    acq_bench bench;
    start_carrier_watch watch;
    chp_dme_source dme = new();
    chp_satellite satellite;
    int prn = chp_l5_code::random_prn();
    int channel = chp_random::range(0, env.num_channels - 1);
    int hold_before = chp_random::range(0, 16);
    int hold_after = chp_random::range(8, 64);
    int long_length = 4 * CodeLength * 2;
    int jobs_before;
    int missing;
    int expected_blanked;
    int mismatches = 0;
    int true_bin;
    int true_phase;
    real true_lag;
    bit request_seen = 0;
    bit engine_seen = 0;
    logic [31:0] request_carrier = '0;
    int unmodelled;
    acq_result_regs_t result;
    float_result_t float_result;
    logic [7:0] bytes[$];
    logic [31:0] value;
    logic [31:0] high;

    // Restart from model sample 0 so that the front-end model sees every tick from reset
    env.fe.history = 1;
    env.fresh_start();
    env.subscribe(model);
    bench = new(env, name);

    // Take the commit model off the environment, because it follows host commands only and the
    // sequencer commits to the channel
    foreach (env.subscribers[s]) if (env.subscribers[s] == bench.corr.commits) unmodelled = s;
    env.subscribers.delete(unmodelled);
    watch = new(channel);
    env.subscribe(watch);
    bench.corr.begin_test(0);
    model.align(bench.corr.offset);

    // Blank pulses at threshold 7 with a low gain target, programmed with the samples stopped
    env.fe.stop();
    env.cycles(40);
    model.blank_window = 4_096;
    env.host.write_ok(WindowFe + 16'(FeGainTarget), 32'd60);
    model.gain_target = 60;
    env.host.write_ok(WindowFe + 16'(FeGainLoopShift), 32'd0);
    model.gain_shift = 0;
    env.host.write_ok(WindowFe + 16'(FeBlankThreshold), 32'd7);
    model.blank_threshold = 7;
    env.host.write_ok(WindowFe + 16'(FeBlankHold), (32'(hold_after) << FeHoldAfterLsb) | 32'(hold_before));
    model.hold_before = hold_before;
    model.hold_after = hold_after;
    env.host.write_ok(WindowFe + 16'(FeBlankWindow), 32'(model.blank_window));
    env.host.write_ok(WindowFe + 16'(FeBlankControl), 32'd1 << FeBlankEnable);
    model.blank_enable = 1;
    env.fe.resume();
    chp_report::info(name, $sformatf("blanking at threshold 7, hold-off %0d before and %0d after", hold_before,
                                     hold_after));

    // Add one satellite near a bin centre, and a pulse source that stays off until the burst
    satellite = new(prn);
    satellite.cn0_dbhz = 49.0 + 2.0 * chp_random::uniform();
    satellite.doppler_rate_hz_s = 0.0;
    satellite.doppler_hz = 500.0 * real'(chp_random::range(-6, 6)) + real'(chp_random::range(-60, 60));
    satellite.code_phase_chips = real'(chp_random::range(0, 200_000)) + chp_random::uniform();
    satellite.carrier_phase_cycles = chp_random::uniform();
    env.fe.add_satellite(satellite);
    centre_chips(satellite, bench.corr.offset);
    dme.enabled = 0;
    dme.amplitude = 30.0;
    dme.offset_hz = real'(chp_random::range(-900, 900)) * 1.0e3;
    dme.pairs_per_second = 12_000.0;
    env.fe.add_interferer(dme);
    chp_report::info(name, $sformatf("satellite PRN %0d at %.1f Hz, %.1f dB-Hz, sequencer channel %0d", prn,
                                     satellite.doppler_hz, satellite.cn0_dbhz, channel));
    bench.setup_ring();

    // Commit the channel's generator settings, which its narrow search will use
    env.host.write_ok(chp_host::page_address(channel, int'(PageXaTaps)), 32'(XaTapsL5));
    env.host.write_ok(chp_host::page_address(channel, int'(PageXaInit)), 32'(LfsrAllOnes));
    env.host.write_ok(chp_host::page_address(channel, int'(PageXbiTaps)), 32'(XbTapsL5));
    env.host.write_ok(chp_host::page_address(channel, int'(PageXbiInit)), 32'(chp_l5_code::xb_init(0, prn)));
    env.host.write_ok(chp_host::page_address(channel, int'(PageXbqTaps)), 32'(XbTapsL5));
    env.host.write_ok(chp_host::page_address(channel, int'(PageXbqInit)), 32'(chp_l5_code::xb_init(1, prn)));
    env.host.write_ok(chp_host::page_address(channel, int'(PageCodeLengths)),
                      (32'(XaShortCycle) << XaShortLsb) | 32'(CodeLength));
    env.host.commit(channel, 3'b111);

    // Hand off from a named result, time out in pull-in, then ask for a narrow search of three bins
    env.host.write_ok(WindowSeq + 16'(SeqHandoffTimeout), 32'd4);
    env.host.write_ok(WindowSeq + 16'(SeqPullInTimeout), 32'd4);
    env.host.write_ok(WindowSeq + 16'(SeqSearchTimeout), 32'd60);
    env.host.write_ok(WindowSeq + 16'(SeqStartLead), 32'(3 * SamplesPerMs));
    env.host.write_ok(WindowSeq + 16'(SeqSearchBins), 32'd3);
    env.host.write_ok(WindowSeq + 16'(SeqLimits), (32'd3 << SeqSearchShiftLsb) | 32'h0700_0003);
    env.host.write_ok(WindowSeq + 16'(SeqControl), 32'd1 << SeqAutoHandoffBit);

    // Capture and search three bins around the satellite in a job named to the channel
    bench.bin_count = 3;
    bench.freq_first = frequency_word(satellite.doppler_hz) - bench.freq_step;
    bench.start_capture();
    bench.load_code(prn, "host search");
    bench.finish_capture();
    bench.job_channel = channel;
    bench.run_search(1, "host search", result);
    bench.check_records(result, 1, "host search");

    // Take the snapshot for a long host capture before the narrow search asks for it
    jobs_before = int'(result.jobs);
    model.record_decimated = 1;
    env.host.write_ok(SnapEvents, 32'hFFFF_FFFF);
    env.host.write_ok(SnapCaptureLength, 32'(long_length));
    env.host.write_ok(SnapCommand, 32'd1);
    chp_report::info(name, $sformatf("host capture of %0d samples holds the snapshot", long_length));

    // Ask for a host search, which the snapshot must refuse on the engine port
    env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
    env.host.write_ok(acq_address(AcqCommand), 32'd1 << AcqCommandSearch);
    env.host.read_ok(acq_address(AcqError), value);
    if (value[AcqErrorBits-1:0] != (32'd1 << AcqErrorSnapshotBusy))
      chp_report::error(name, $sformatf("search during the host capture: AcqError 0x%03h, expected snapshot busy alone",
                                        value));
    env.host.write_ok(acq_address(AcqError), 32'hFFFF_FFFF);
    for (int waited = 0; ; waited += 1_000) begin
      env.host.read_ok(SnapEvents, value);
      if (value[SnapEventCaptureDone]) break;
      env.host.read_ok(acq_address(AcqStatus), high);
      if (high[AcqStatusRequestBit] && !request_seen && watch.writes < 2)
        chp_report::error(name, "narrow search request before the sequencer started the channel");
      if (high[AcqStatusRequestBit] && !request_seen) begin
        request_seen = 1;
        request_carrier = watch.carrier;
        chp_report::info(name, $sformatf("narrow search request running at sample %0d, AcqStatus 0x%02h, carrier word %0d of the handoff start",
                                         bench.corr.now(), high[7:0], $signed(request_carrier)));
        if (high[AcqStatusOwnerBit]) chp_report::error(name, "the engine owns the snapshot during the host capture");
      end
      if (waited >= 1_200_000) begin
        chp_report::error(name, "host capture never completed");
        break;
      end
      env.cycles(1_000);
    end

    // Run a pulse burst through the engine's own capture, which starts as the host capture ends, and
    // expect a host capture to be refused while the engine holds the snapshot
    dme.enabled = 1;
    chp_report::info(name, $sformatf("host capture done, pulse burst on from sample %0d", bench.corr.now()));
    if (!request_seen) chp_report::error(name, "no narrow search request ran during the host capture");
    env.host.read_ok(SnapError, value);
    if (value != 0) chp_report::error(name, $sformatf("SnapError 0x%08h, the host capture must not be refused", value));
    env.host.write_ok(SnapEvents, 32'hFFFF_FFFF);
    for (int waited = 0; ; waited += 2_000) begin
      env.host.read_ok(SnapStatus, value);
      if (value[1:0] == 2'd1 && !engine_seen) begin
        engine_seen = 1;
        env.host.write_ok(SnapCommand, 32'd1);
        env.host.read_ok(SnapError, value);
        if (value != 32'd1) chp_report::error(name, $sformatf("capture during the engine's: SnapError 0x%08h", value));
        env.host.write_ok(SnapError, 32'hFFFF_FFFF);
        continue;
      end
      if (value[1:0] == 2'd2) break;
      if (waited >= 1_200_000) begin
        chp_report::error(name, $sformatf("the engine's capture never passed to its search, SnapStatus 0x%02h",
                                          value[7:0]));
        break;
      end
      env.cycles(2_000);
    end
    if (!engine_seen) chp_report::error(name, "the engine's capture was never seen owning the snapshot");
    dme.enabled = 0;
    chp_report::info(name, $sformatf("engine capture done at sample %0d, %0d pulse pairs sent", bench.corr.now(),
                                     dme.pairs_sent));

    // Wait for the narrow search to finish
    for (int waited = 0; ; waited += 2_000) begin
      env.host.read_ok(acq_address(AcqJobs), value);
      env.host.read_ok(acq_address(AcqStatus), high);
      if (int'(value) > jobs_before && !high[AcqStatusRequestBit]) break;
      if (waited >= 2_000_000) begin
        chp_report::error(name, $sformatf("narrow search never finished, AcqStatus 0x%02h", high[7:0]));
        break;
      end
      env.cycles(2_000);
    end

    // Check the capture registers and the blanked count against the front-end model
    env.host.read_ok(SnapLength, value);
    if (int'(value) != long_length)
      chp_report::error(name, $sformatf("SnapLength %0d, expected %0d", value, long_length));
    bench.capture_length = long_length;
    env.host.read_ok(SnapTimeLo, value);
    env.host.read_ok(SnapTimeHi, high);
    bench.capture_time = {high, value};
    env.host.read_ok(SnapBlanked, value);
    bench.capture_blanked = int'(value);
    expected_blanked = model.capture_blanked(longint'(bench.capture_time), long_length, missing);
    chp_report::info(name, $sformatf("engine capture from sample %0d: SnapBlanked %0d, model %0d",
                                     bench.capture_time, bench.capture_blanked, expected_blanked));
    if (missing > 0) chp_report::error(name, $sformatf("%0d captured samples have no model sample", missing));
    if (bench.capture_blanked != expected_blanked)
      chp_report::error(name, "SnapBlanked differs from the front-end model");
    if (expected_blanked == 0) chp_report::error(name, "the burst blanked no captured sample");

    // Read the narrow search's results, its bins centred on the carrier word of the handoff start
    bench.freq_first = request_carrier - bench.freq_step;
    bench.read_results(1, "narrow search", result);
    bench.job_from_request = 1;
    bench.check_records(result, 1, "narrow search");
    bench.job_from_request = 0;

    // Export the capture and compare every byte, blanked samples stored as zero
    env.host.write_ok(SnapEvents, 32'hFFFF_FFFF);
    env.host.write_ok(SnapExportAddrLo, ExportBase[31:0]);
    env.host.write_ok(SnapExportAddrHi, 32'(ExportBase[39:32]));
    env.host.write_ok(SnapExportFirst, 32'd0);
    env.host.write_ok(SnapExportWords, 32'((long_length + 7) / 8));
    env.host.write_ok(SnapCommand, 32'd2);
    bench.poll(SnapEvents, SnapEventExportDone, 40 * long_length / 8 + 20_000, "export", value);
    for (int m = 0; m < 8 * ((long_length + 7) / 8); m++) begin
      longint tick = longint'(bench.capture_time) + 2 * longint'(m);
      logic [39:0] address = ExportBase + 40'(m);
      logic [7:0] seen = env.memory.written(address) ? env.memory.memory[address] : 8'hxx;
      logic [7:0] expected = 8'h00;
      if (m < long_length) expected = model.decimated_byte.exists(tick) ? model.decimated_byte[tick] : 8'hxx;
      if (seen !== expected) begin
        if (mismatches < 5)
          chp_report::error(name, $sformatf("exported sample %0d is 0x%02h, front-end model 0x%02h (blanked %0d)", m,
                                            seen, expected,
                                            model.decimated_blanked.exists(tick) && model.decimated_blanked[tick]));
        mismatches++;
      end
      if (m < long_length) bytes.push_back(seen);
    end
    chp_report::info(name, $sformatf("%0d exported samples checked, %0d blanked, %0d wrong", long_length,
                                     expected_blanked, mismatches));

    // Compare the search with float64 on the exported samples and with the satellite
    true_bin = int'($floor(real'($signed(frequency_word(satellite.doppler_hz) - bench.freq_first)) /
                           real'(bench.freq_step) + 0.5));
    bench.float_search(prn, bytes, "narrow", float_result);

    // Take either lag around the true code phase, because at a Doppler of 3 kHz the code Doppler moves
    // the chips by more than half a chip off the sample centres between the centring and the capture
    true_lag = capture_lag(satellite, bench.capture_time, bench.corr.offset);
    true_phase = int'($floor(true_lag)) % CodeLength;
    if (int'(result.lag[0][13:0]) == (true_phase + 1) % CodeLength) true_phase = (true_phase + 1) % CodeLength;
    bench.compare("narrow search", result, float_result, true_bin, true_phase, 1);
    chp_report::info(name, model.summary());
    if (model.errors > 0) chp_report::error(name, $sformatf("%0d front-end model mismatches", model.errors));
    env.fe.stop();
    env.cycles(8_000);
    bench.corr.model.final_check();
    bench.corr.check_dump_overruns();
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "acq_cold": test_cold(env, name);
      "acq_blank_capture": test_blank_capture(env, name);
      default: found = 0;
    endcase
  endtask
endpackage
