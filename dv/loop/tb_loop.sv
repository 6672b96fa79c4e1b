// Loop engine testbench

module tb_loop;
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import loop_fp_ref_pkg::*;
  import loop_model_pkg::*;

  localparam int unsigned NumChannels = 48;
  localparam real SampleRate = 20.46e6;
  localparam real TwoPi = 6.283185307179586;
  localparam int unsigned WatchdogCycles = 20_000_000;
  localparam int unsigned MaxErrors = 30;

  logic clk = 1'b0;
  logic rst;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  always_comb chp_ram_check_pkg::hardware_reset = rst;

  chp_stream_if #(.payload_t(packet_t)) packets ();
  chp_rate_if rates ();
  chp_cfg_if cfg ();
  chp_unit_ctrl_if ctrl ();
  chp_record_if loop_records ();
  chp_stream_if #(.payload_t(event_t)) events ();
  chp_csr_if csr ();
  chp_stream_if #(.payload_t(handoff_request_t)) handoff_requests ();
  chp_stream_if #(.payload_t(handoff_result_t)) handoff_results ();

  chp_loop #(
    .NumChannels(NumChannels)
  ) dut (
    .clk(clk),
    .rst(rst),
    .packets(packets),
    .rates(rates),
    .cfg(cfg),
    .ctrl(ctrl),
    .loop_records(loop_records),
    .events(events),
    .csr(csr),
    .handoff_requests(handoff_requests),
    .handoff_results(handoff_results)
  );

  // Scoreboard of the channels
  typedef struct {
    bit started;
    generation_t generation;
    task_num_t task_num;
    bit filled[2];
    slot_t slots[2];
    loop_state_t state;
    word_t words[32];
    bit kalman_active;
    int spacing[2];
    int override[2];
    int gain_set[2];
    logic [31:0] stage_word[2];
    logic [31:0] integ_ctrl[2];
    // Slot of the last switch event sent, which names the slot of the next interval
    bit switch_slot;
    epoch_t epoch;
  } channel_model_t;

  typedef struct {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    word_t carrier_freq;
    word_t code_rate;
    bit optional;
  } expected_rate_t;

  typedef struct {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    logic [15:0] flags;
    outcome_t outcome;
    bit optional;
  } expected_record_t;

  channel_model_t channels[NumChannels];
  word_t globals[9] = GlobalReset;
  // Global gain sets 1 to 3, indexed by slot word 1 to 10 like the page's gains
  word_t gain_sets[3][11];
  expected_rate_t expected_rates[$];
  expected_record_t expected_records[$];
  rate_write_t seen_rates[$];
  int unsigned done_reports[NumChannels];
  int unsigned done_needed[NumChannels];
  int unsigned outstanding[NumChannels];
  int unsigned errors = 0;
  int unsigned rate_writes = 0;
  int unsigned records_seen = 0;
  int unsigned interrupts = 0;
  logic [15:0] next_record_sequence = 0;
  // Fewest cycles between two loop records, and the cycle of the last one since reset
  localparam int unsigned RecordSpacingCycles = 64;
  bit record_since_reset = 0;
  longint unsigned last_record_cycle = 0;
  longint unsigned closest_records = '1;
  int unsigned records_dropped_by_tb = 0;
  int unsigned events_seen = 0;
  int unsigned events_expected = 0;
  int unsigned expect_jobs = 0;
  int unsigned expect_faults = 0;
  int unsigned expect_stale = 0;
  int unsigned expect_superseded = 0;
  int unsigned late_packets = 0;
  int unsigned aborts_in_job = 0;
  int unsigned event_ready_percent = 60;
  int unsigned drop_percent = 10;
  bit closed_loop = 0;
  bit random_stage_writes = 1;
  bit trace = 0;
  string mode = "function";

  // Job timing seen inside the engine
  longint unsigned job_start_cycle;
  int unsigned max_job_cycles = 0;
  int unsigned max_tracking_job_cycles = 0;

  // Configuration accesses, each run by the configuration driver process
  typedef struct {
    cfg_op_e op;
    channel_t channel;
    logic slot;
    page_word_t word;
    logic [31:0] data;
  } cfg_request_t;

  cfg_request_t cfg_requests[$];
  int unsigned cfg_issued = 0;
  int unsigned cfg_completed = 0;

  // Packets with their prediction, each run by the packet driver process
  typedef struct {
    packet_t packet;
    bit stale;
    bit optional;
    int unsigned gap;
  } packet_request_t;

  packet_request_t packet_requests[$];
  int unsigned packets_issued = 0;
  int unsigned packets_completed = 0;

  // Handoff requests sent and answers checked
  handoff_request_t handoff_sent[$];
  int unsigned handoff_ready_percent = 100;
  int unsigned handoff_answers = 0;
  int unsigned handoff_faults = 0;
  bit handoff_check = 1;
  longint unsigned handoff_start_cycle;
  int unsigned max_handoff_cycles = 0;

  // Cycles of the last job take, decode and switch, and of every configuration access taken
  longint unsigned window_take_cycle;
  longint unsigned window_decode_cycle;
  longint unsigned window_switch_cycle;
  longint unsigned window_access_cycles[$];
  int unsigned window_switched_first = 0;
  int window_earliest = 1000;
  int window_latest = -1000;

  // Task of each channel's last start, and whether an abort has closed the channel since
  bit take_check = 0;
  bit channel_open[NumChannels];
  task_num_t open_task[NumChannels];
  int unsigned takes_checked = 0;

  // Keep the tasks and functions in a class, because Verilator inlines a module task into every
  // caller, which turned the whole testbench into one coroutine that took most of the build
  typedef class loop_bench;
  loop_bench bench = new;

  // Drive the inputs idle
  initial begin
    packets.valid = 1'b0;
    packets.payload = '0;
    cfg.valid = 1'b0;
    cfg.access = '0;
    ctrl.switch_valid = 1'b0;
    ctrl.switch_event = '0;
    ctrl.abort_valid = 1'b0;
    ctrl.abort_channel = '0;
    loop_records.dropped = 1'b0;
    events.ready = 1'b1;
    csr.request = 1'b0;
    csr.write = 1'b0;
    csr.address = '0;
    csr.write_data = '0;
    csr.write_strobe = 4'hF;
    csr.soft_reset = 1'b0;
    handoff_requests.valid = 1'b0;
    handoff_requests.payload = '0;
    handoff_results.ready = 1'b1;
  end

  // Watch the job timing of the sequencer
  always @(posedge clk) begin
    if (!rst && dut.sequencer.job_valid && dut.sequencer.job_ready) begin
      job_start_cycle <= cycle;
    end
    // Write the longest job at once, because the load test clears it from a class task, and a
    // nonblocking write beside that is refused by the simulator. Every reader waits for a falling
    // edge first.
    if (!rst && rates.valid && cycle - job_start_cycle > max_job_cycles) begin
      max_job_cycles = int'(cycle - job_start_cycle);
    end
    if (!rst && rates.valid && !dut.sequencer.long_job
        && cycle - job_start_cycle > max_tracking_job_cycles) begin
      max_tracking_job_cycles <= int'(cycle - job_start_cycle);
    end
  end

  longint unsigned trace_from = '1;
  longint unsigned trace_to = 0;
  always @(negedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      if (dut.sequencer.issue)
        $display("issue %0d: pc %0d op %s d %0d a %08h b %08h", cycle, dut.sequencer.fetch_address - 1,
                 dut.sequencer.instruction.opcode.name(), dut.sequencer.instruction.destination,
                 dut.sequencer.value_a, dut.sequencer.value_b);
      if (dut.sequencer.datapath.stage_3_valid)
        $display("wb %0d: r%0d = %08h", cycle, dut.sequencer.datapath.stage_3_destination,
                 dut.sequencer.datapath.write_back_data);
      if (dut.sequencer.datapath.rcp_done)
        $display("rcp %0d: r%0d = %08h", cycle, dut.sequencer.datapath.rcp_destination,
                 dut.sequencer.datapath.rcp_result);
    end
  end

  // Collect rate writes
  always @(negedge clk) begin
    if (!rst && rates.valid) begin
      seen_rates.push_back(rates.write);
      if (trace) $display("trace %0d: rate channel %0d epoch %0d", cycle, rates.write.channel, rates.write.epoch);
      rate_writes++;
      if (!closed_loop) bench.check_rate(rates.write);
    end
  end

  // Random backpressure on events, random drops of records
  always @(posedge clk) begin
    if (!rst && events.valid && events.ready) begin
      events_seen++;
      if (events.payload.kind != EventLoopFault) bench.fail("event of the wrong kind");
    end
  end

  always @(negedge clk) begin
    events.ready <= $urandom_range(0, 99) < event_ready_percent;
  end

  always @(negedge clk) begin
    loop_records.dropped <= 1'b0;
    if (!rst && loop_records.valid) begin
      if (loop_records.record.header.sequence_num != next_record_sequence) begin
        bench.fail($sformatf("record sequence number %0d, expected %0d", loop_records.record.header.sequence_num,
                       next_record_sequence));
      end
      next_record_sequence = loop_records.record.header.sequence_num + 1'b1;
      if (record_since_reset) begin
        if (cycle - last_record_cycle < RecordSpacingCycles) begin
          bench.fail($sformatf("loop record %0d cycles after the previous one, at least %0d expected",
                               cycle - last_record_cycle, RecordSpacingCycles));
        end
        if (cycle - last_record_cycle < closest_records) closest_records = cycle - last_record_cycle;
      end
      record_since_reset = 1;
      last_record_cycle = cycle;
      records_seen++;
      bench.check_record(loop_records.record);
      if ($urandom_range(0, 99) < drop_percent) begin
        loop_records.dropped <= 1'b1;
        records_dropped_by_tb++;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst && csr.interrupt) interrupts++;
    if (!rst && ctrl.done_valid) begin
      done_reports[ctrl.done_channel]++;
      if (trace) $display("trace %0d: done channel %0d", cycle, ctrl.done_channel);
    end
    if (!rst && dut.finish_valid && !dut.sequencer.current.seed && outstanding[dut.finish_channel] > 0) begin
      outstanding[dut.finish_channel]--;
    end
  end

  // Configuration bus driver
  initial begin : cfg_driver
    cfg_request_t request;
    forever begin
      wait (cfg_requests.size() > 0);
      request = cfg_requests.pop_front();
      bench.cfg_drive(request.op, request.channel, request.slot, request.word, request.data);
      cfg_completed++;
    end
  end

  // Packet driver
  initial begin : packet_driver
    packet_request_t request;
    forever begin
      wait (packet_requests.size() > 0);
      request = packet_requests.pop_front();
      bench.predict_and_send(request.packet, request.stale, request.optional, request.gap);
      packets_completed++;
    end
  end

  // Check that every job taken belongs to its channel's live task, then follow the starts and aborts
  always @(posedge clk) begin
    if (rst) begin
      foreach (channel_open[c]) channel_open[c] = 0;
    end else begin
      if (take_check && dut.queue.job_valid && dut.sequencer.job_ready) begin
        takes_checked++;
        if (!channel_open[dut.queue.job.packet.channel]
            || open_task[dut.queue.job.packet.channel] != dut.queue.job.packet.task_num) begin
          bench.fail($sformatf("%s job of channel %0d task %0d taken, live task %0d%s",
                               dut.queue.job.seed ? "seed" : "packet", dut.queue.job.packet.channel,
                               dut.queue.job.packet.task_num, open_task[dut.queue.job.packet.channel],
                               channel_open[dut.queue.job.packet.channel] ? "" : " (aborted)"));
        end
      end
      if (ctrl.abort_valid) channel_open[ctrl.abort_channel] = 0;
      if (ctrl.switch_valid && ctrl.switch_event.started) begin
        channel_open[ctrl.switch_event.channel] = 1;
        open_task[ctrl.switch_event.channel] = ctrl.switch_event.task_num;
      end
    end
  end

  // Length of every handoff job on the datapath
  always @(posedge clk) begin
    if (!rst && dut.sequencer.handoff_start) handoff_start_cycle <= cycle;
    if (!rst && dut.sequencer.handoff_finish && cycle - handoff_start_cycle > max_handoff_cycles) begin
      max_handoff_cycles <= int'(cycle - handoff_start_cycle);
    end
  end

  // Check every answer against the reference as it leaves
  always @(posedge clk) begin
    if (!rst && handoff_results.valid && handoff_results.ready && handoff_check) begin
      handoff_result_t expected;
      if (handoff_sent.size() == 0) begin
        bench.fail("handoff answer without a request");
      end else begin
        expected = handoff_reference(handoff_sent.pop_front());
        if (handoff_results.payload != expected) begin
          bench.fail($sformatf("handoff answer %p, reference %p", handoff_results.payload, expected));
        end
        handoff_answers++;
        if (expected.fault) handoff_faults++;
      end
    end
  end

  // Randomize the result stream's ready
  always @(negedge clk) begin
    handoff_results.ready <= $urandom_range(99) < handoff_ready_percent;
  end

  // The decode follows the take by the three slot reads, and by two more when the job reads the
  // next interval's slot
  always @(posedge clk) begin
    if (!rst && dut.sequencer.job_valid && dut.sequencer.job_ready) begin
      window_take_cycle <= cycle;
      window_decode_cycle <= cycle + (dut.sequencer.next_read_now ? 6 : 4);
    end
    if (!rst && ctrl.switch_valid) begin
      window_switch_cycle <= cycle;
    end
    if (!rst && cfg.valid && cfg.ready) begin
      window_access_cycles.push_back(cycle);
    end
  end

  class loop_bench;

  // Stop at the error limit, because a broken engine can keep a long random run going for minutes
  function automatic void fail(string message);
    errors++;
    if (errors <= MaxErrors) $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors == MaxErrors) begin
      $display("TEST FAILED (stopped at %0d errors)", errors);
      $fatal(1, "loop engine test failed");
    end
  endfunction

  // Wait for the channel's earlier job, or its commit to complete
  task automatic wait_channel(channel_t channel, bit commit = 1);
    int unsigned guard;
    guard = 0;
    while ((outstanding[channel] != 0 || (commit && done_reports[channel] < done_needed[channel]))
           && guard < 100_000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 100_000) fail($sformatf("channel %0d never finished its job or commit", channel));
  endtask

  function automatic void check_rate(rate_write_t write);
    expected_rate_t expected;
    while (expected_rates.size() > 0) begin
      expected = expected_rates.pop_front();
      if (expected.channel == write.channel && expected.epoch == write.epoch
          && expected.task_num == write.task_num) begin
        if (expected.generation != write.generation || expected.carrier_freq != word_t'(write.carrier_freq)
            || expected.code_rate != write.code_rate) begin
          fail($sformatf("channel %0d epoch %0d: rates %08h %08h generation %0d, expected %08h %08h generation %0d",
                         write.channel, write.epoch, write.carrier_freq, write.code_rate, write.generation,
                         expected.carrier_freq, expected.code_rate, expected.generation));
        end
        return;
      end
      if (!expected.optional) begin
        fail($sformatf("missing rate write of channel %0d epoch %0d", expected.channel, expected.epoch));
      end
    end
    fail($sformatf("unexpected rate write of channel %0d epoch %0d", write.channel, write.epoch));
  endfunction

  function automatic void check_record(record_t record);
    expected_record_t expected;
    while (expected_records.size() > 0) begin
      expected = expected_records.pop_front();
      if (expected.channel == record.header.channel[ChannelWidth-1:0]
          && expected.task_num == record.header.task_num && expected.generation == record.header.generation) begin
        if (record.header.record_type != RecordLoop || record.header.flags != expected.flags) begin
          fail($sformatf("record of channel %0d: type %0h flags %0h, expected flags %0h", expected.channel,
                         record.header.record_type, record.header.flags, expected.flags));
        end else if (expected.flags == 0 && (
            record.payload[0] != {expected.outcome.carrier_freq, expected.outcome.code_rate}
            || record.payload[3] != {expected.outcome.next.frequency, expected.outcome.next.rate}
            || record.payload[4] != {expected.outcome.next.bias, expected.outcome.code_doppler}
            || record.payload[5] != {expected.outcome.carrier, 32'd0})) begin
          fail($sformatf("record of channel %0d: payload differs from the model", expected.channel));
        end
        return;
      end
      if (!expected.optional) fail($sformatf("missing record of channel %0d", expected.channel));
    end
    fail($sformatf("unexpected record of channel %0d", record.header.channel));
  endfunction

  // Configuration bus
  task automatic cfg_send(cfg_op_e op, channel_t channel, logic slot, page_word_t word, logic [31:0] data);
    int unsigned ticket;
    cfg_requests.push_back('{op: op, channel: channel, slot: slot, word: word, data: data});
    cfg_issued++;
    ticket = cfg_issued;
    wait (cfg_completed >= ticket);
  endtask

  task automatic cfg_drive(cfg_op_e op, channel_t channel, logic slot, page_word_t word, logic [31:0] data);
    @(negedge clk);
    cfg.valid = 1'b1;
    cfg.access = '{op: op, channel: channel, slot: slot, word: word, data: data};
    #1;
    while (!cfg.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    cfg.valid = 1'b0;
    if (op == CfgCopy && channels[channel].filled[!slot]) begin
      channels[channel].slots[slot] = channels[channel].slots[!slot];
      channels[channel].spacing[slot] = channels[channel].spacing[!slot];
      channels[channel].override[slot] = channels[channel].override[!slot];
      channels[channel].gain_set[slot] = channels[channel].gain_set[!slot];
      channels[channel].stage_word[slot] = channels[channel].stage_word[!slot];
      channels[channel].integ_ctrl[slot] = channels[channel].integ_ctrl[!slot];
      channels[channel].filled[slot] = 1;
    end else if (op == CfgCopy) begin
      fill_from_reset(channel, slot);
    end else begin
      // Fill a never-filled slot with reset values before the first kept word lands
      if (!channels[channel].filled[slot] && (slot_index(int'(word)) >= 0 || word == PageCorrCtrl
                                              || word == PageSeqStage || word == PageIntegCtrl)) begin
        fill_from_reset(channel, slot);
      end
      write_kept(channel, slot, word, data);
    end
  endtask

  function automatic void fill_from_reset(channel_t channel, logic slot);
    foreach (channels[channel].slots[slot][k]) begin
      channels[channel].slots[slot][k] = page_reset_value(k == SlotCarrierFreqIndex ? PageCarrierFreq
                                                          : k == SlotCodeRateIndex ? PageCodeRate
                                                          : page_word_t'(40 + k));
    end
    channels[channel].spacing[slot] = 8;
    channels[channel].override[slot] = 0;
    channels[channel].gain_set[slot] = 0;
    channels[channel].stage_word[slot] = page_reset_value(PageSeqStage);
    channels[channel].integ_ctrl[slot] = page_reset_value(PageIntegCtrl);
    channels[channel].filled[slot] = 1;
  endfunction

  function automatic void write_kept(channel_t channel, logic slot, page_word_t word, logic [31:0] data);
    if (slot_index(int'(word)) >= 0) begin
      channels[channel].slots[slot][slot_index(int'(word))] = data;
    end else if (word == PageCorrCtrl) begin
      channels[channel].spacing[slot] = int'(data[SpacingLsb+:SpacingWidth]);
    end else if (word == PageSeqStage) begin
      channels[channel].override[slot] = int'({data[StageLoopOverrideBit], data[StageLoopTypeLsb+:LoopTypeWidth]});
      channels[channel].gain_set[slot] = int'(data[StageGainSetLsb+:StageGainSetWidth]);
      channels[channel].stage_word[slot] = data;
    end else if (word == PageIntegCtrl) begin
      channels[channel].integ_ctrl[slot] = data;
    end
  endfunction

  // Interval length of a slot as the integration unit derives it
  function automatic int slot_length(channel_model_t model, logic slot);
    int data_ms;
    int pilot_ms;
    int combine;
    int lengths[$];
    data_ms = model.stage_word[slot][StageDataMsLsb+:DataMsWidth] != 0
              ? int'(model.stage_word[slot][StageDataMsLsb+:DataMsWidth])
              : int'(model.integ_ctrl[slot][DataMsLsb+:DataMsWidth]);
    pilot_ms = model.stage_word[slot][StagePilotMsLsb+:PilotMsWidth] != 0
               ? int'(model.stage_word[slot][StagePilotMsLsb+:PilotMsWidth])
               : int'(model.integ_ctrl[slot][PilotMsLsb+:PilotMsWidth]);
    combine = model.stage_word[slot][StageCombineLsb+:StageCombineWidth] != 0
              ? int'(model.stage_word[slot][StageCombineLsb+:StageCombineWidth])
              : int'(model.integ_ctrl[slot][CombineLsb+:2]);
    if (combine == int'(CombinePilot)) lengths = '{100, 80, 60, 40, 20, 10, 5, 4, 2};
    else lengths = '{20, 10, 5, 2};
    foreach (lengths[i]) begin
      if ((combine == int'(CombinePilot) ? pilot_ms : data_ms) >= lengths[i]) return lengths[i];
    end
    return 1;
  endfunction

  // Length of the interval after a packet's: the slot of the channel's last switch when that is
  // not the packet's own and has been filled, else the packet's length
  function automatic int next_length(channel_model_t model, packet_t packet);
    logic slot = packet.generation[0];
    if (model.switch_slot != slot && model.filled[!slot]) return slot_length(model, !slot);
    return int'(packet.length_ms);
  endfunction

  // NH phase of the slot after a packet when it is not the packet's own, else -1. No test writes
  // word 57, so the phase is its reset value.
  function automatic int next_nh_phase(channel_model_t model, packet_t packet);
    logic slot = packet.generation[0];
    if (model.switch_slot != slot && model.filled[!slot]) return int'(page_reset_value(PageSeqNhPhase));
    return -1;
  endfunction

  task automatic switch_channel(channel_t channel, generation_t generation, task_num_t task_num, bit started,
                                bit wait_first = 1);
    if (wait_first) wait_channel(channel);
    done_needed[channel]++;
    if (trace) $display("trace %0d: switch channel %0d generation %0d task %0d started %0b", cycle, channel,
                        generation, task_num, started);
    @(negedge clk);
    ctrl.switch_valid = 1'b1;
    ctrl.switch_event = '{channel: channel, generation: generation, task_num: task_num, started: started};
    channels[channel].switch_slot = generation[0];
    @(negedge clk);
    ctrl.switch_valid = 1'b0;
  endtask

  task automatic abort_channel(channel_t channel);
    @(negedge clk);
    ctrl.abort_valid = 1'b1;
    ctrl.abort_channel = channel;
    @(negedge clk);
    ctrl.abort_valid = 1'b0;
    #1;
    if (!(ctrl.abort_ack_valid && ctrl.abort_ack_channel == channel)) fail("abort not acknowledged");
    done_needed[channel] = done_reports[channel];
    outstanding[channel] = 0;
  endtask

  task automatic send_packet(packet_t packet, int unsigned gap);
    repeat (gap) @(negedge clk);
    @(negedge clk);
    packets.valid = 1'b1;
    packets.payload = packet;
    #1;
    while (!packets.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    packets.valid = 1'b0;
  endtask

  task automatic csr_access(bit write, logic [9:0] offset, logic [31:0] data, output logic [31:0] value,
                            output bit error);
    @(negedge clk);
    csr.request = 1'b1;
    csr.write = write;
    csr.address = offset[9:2];
    csr.write_data = data;
    @(negedge clk);
    csr.request = 1'b0;
    #1;
    if (!csr.response) fail("register access without a response");
    value = csr.read_data;
    error = csr.error;
  endtask

  task automatic hardware_reset(int unsigned cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    #1;
    if (packets.ready || cfg.ready) fail("a port is ready during reset");
    rst = 1'b0;
    foreach (channels[c]) begin
      channels[c].started = 0;
      channels[c].filled[0] = 0;
      channels[c].filled[1] = 0;
      channels[c].switch_slot = 0;
    end
    expected_rates.delete();
    expected_records.delete();
    globals = GlobalReset;
    foreach (gain_sets[set, k]) gain_sets[set][k] = k == 0 ? 32'd0 : page_reset_value(page_word_t'(40 + k));
    next_record_sequence = 0;
    record_since_reset = 0;
    events_expected = events_seen;
    foreach (outstanding[c]) begin
      outstanding[c] = 0;
      done_needed[c] = done_reports[c];
    end
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    do begin
      @(negedge clk);
      guard++;
    end while ((dut.busy || dut.waiting != 0 || dut.queue.job_valid || events.valid) && guard < 100_000);
    repeat (4) @(negedge clk);
    if (guard >= 100_000) fail("engine did not go idle");
  endtask

  // Loop page of a channel with the given loop type and gains
  task automatic program_loop(channel_t channel, logic slot, int loop_type, word_t gains[11], bit record);
    cfg_send(CfgWrite, channel, slot, PageLoopCtrl,
             32'(loop_type) | (32'(1) << DllEnableBit) | (32'(record) << LoopRecordBit));
    for (int k = 1; k <= 10; k++) cfg_send(CfgWrite, channel, slot, page_word_t'(40 + k), gains[k]);
    for (int k = 0; k < 3; k++) cfg_send(CfgWrite, channel, slot, page_word_t'(51 + k), kalman_words[k]);
  endtask

  // Doppler-rate noise, phase and code measurement noise of the Kalman filter
  word_t kalman_words[3] = '{32'h3DCC_CCCD, 32'h3A83_126F, 32'h3C23_D70A};

  function automatic void random_kalman_words();
    kalman_words[0] = to_word(0.01 * $urandom_range(1, 1000));
    kalman_words[1] = to_word(1.0e-5 * $urandom_range(1, 1000));
    kalman_words[2] = to_word(1.0e-4 * $urandom_range(1, 1000));
  endfunction

  // Effective loop type of a slot: the stage override when its bit is set
  function automatic int effective_type(channel_model_t model, logic slot);
    if (model.override[slot] >= 8) return model.override[slot] - 8;
    return int'(model.slots[slot][0][2:0]);
  endfunction

  // Start a task: fill the pending slot, switch, and check the seed. With idle_commit set the loop
  // page goes into the active slot first, as a commit to an idle channel writes it, and the start
  // copies it forward with only its own words after the copy, as a sequencer start does.
  task automatic start_task(channel_t channel, int loop_type, word_t gains[11], bit record, int start_hz,
                            bit idle_commit = 0, logic [31:0] stage_word = '0);
    generation_t generation;
    logic slot;
    bit fault;
    int unsigned reports;
    wait_channel(channel);
    generation = channels[channel].generation + 1;
    slot = generation[0];
    if (idle_commit) begin
      program_loop(channel, !slot, loop_type, gains, record);
      cfg_send(CfgCopy, channel, slot, '0, '0);
    end else begin
      cfg_send(CfgCopy, channel, slot, '0, '0);
      program_loop(channel, slot, loop_type, gains, record);
    end
    if (stage_word != '0) cfg_send(CfgWrite, channel, slot, PageSeqStage, stage_word);
    cfg_send(CfgWrite, channel, slot, PageCarrierFreq, 32'($rtoi(real'(start_hz) * 4294967296.0 / SampleRate)));
    cfg_send(CfgWrite, channel, slot, PageCodeRate,
             32'h8000_0000 + 32'($rtoi(real'(start_hz) / 115.0 * 4294967296.0 / SampleRate)));
    reports = done_reports[channel];
    channels[channel].generation = generation;
    channels[channel].task_num = channels[channel].task_num + 1;
    switch_channel(channel, generation, channels[channel].task_num, 1);
    channels[channel].state = run_seed(job_slot(channels[channel], slot), fault);
    if (!fault) begin
      foreach (channels[channel].words[k]) channels[channel].words[k] = 32'd0;
      channels[channel].words[0] = channels[channel].state.frequency;
      channels[channel].words[1] = channels[channel].state.rate;
      channels[channel].words[2] = channels[channel].state.bias;
      channels[channel].kalman_active = 0;
    end
    channels[channel].started = !fault;
    if (fault) events_expected++;
    wait_idle();
    if (done_reports[channel] != reports + 1) fail($sformatf("no done report after the seed of channel %0d", channel));
  endtask

  // Commit a loop-group change: copy, write, switch
  task automatic commit_loop(channel_t channel, int loop_type, word_t gains[11], bit record);
    generation_t generation;
    logic slot;
    // A packet of the new generation completes the channel's previous commit
    if (done_reports[channel] < done_needed[channel] && channels[channel].started) begin
      send_predicted(random_packet(channel, 1), 0, 0, 0);
    end
    wait_channel(channel);
    generation = channels[channel].generation + 1;
    slot = generation[0];
    cfg_send(CfgCopy, channel, slot, '0, '0);
    program_loop(channel, slot, loop_type, gains, record);
    // Let the stage word override the loop type now and then, or clear the override
    case (random_stage_writes ? $urandom_range(0, 4) : 4)
      0: cfg_send(CfgWrite, channel, slot, PageSeqStage, (32'(1) << StageLoopOverrideBit)
                  | (32'($urandom_range(0, 3)) << StageLoopTypeLsb) | 32'(StageTrack) | random_length_fields());
      1: cfg_send(CfgWrite, channel, slot, PageSeqStage, 32'(StageTrack) | random_length_fields());
      default: ;
    endcase
    // Give the new slot a random integration word now and then, which sets the next interval's length
    if (random_stage_writes && $urandom_range(0, 1) == 0) cfg_send(CfgWrite, channel, slot, PageIntegCtrl, $urandom());
    if (random_stage_writes && $urandom_range(0, 3) == 0) cfg_send(CfgWrite, channel, slot, PageCorrCtrl, 32'($urandom_range(2, 16)));
    channels[channel].generation = generation;
    switch_channel(channel, generation, channels[channel].task_num, 0);
  endtask

  // Coherent-length overrides of a stage word, none in a quarter of the draws
  function automatic logic [31:0] random_length_fields();
    if ($urandom_range(0, 3) == 0) return '0;
    return (32'($urandom_range(0, 31)) << StageDataMsLsb) | (32'($urandom_range(0, 127)) << StagePilotMsLsb)
           | (32'($urandom_range(0, 3)) << StageCombineLsb);
  endfunction

  function automatic packet_t random_packet(channel_t channel, int length_ms);
    packet_t packet;
    packet = '0;
    packet.channel = channel;
    packet.generation = channels[channel].generation;
    packet.task_num = channels[channel].task_num;
    channels[channel].epoch += epoch_t'(length_ms);
    packet.epoch = channels[channel].epoch;
    packet.sample_time = {32'($urandom()), 32'($urandom())};
    packet.length_ms = 7'(length_ms);
    packet.disc_valid = 3'($urandom());
    packet.disc_valid.pll = 1'b1;
    packet.pll_error = disc_t'($signed($urandom_range(0, 8000)) - 4000);
    packet.fll_error = disc_t'($signed($urandom_range(0, 2000)) - 1000);
    packet.dll_error = disc_t'($signed($urandom_range(0, 6000)) - 3000);
    packet.cn0 = 16'($urandom());
    packet.locks = 3'($urandom());
    packet.prompt.re = $signed($urandom_range(0, 2_000_000)) + 100_000;
    packet.prompt.im = $signed($urandom_range(0, 400_000)) - 200_000;
    packet.early.re = packet.prompt.re / 2 + $signed($urandom_range(0, 200_000)) - 100_000;
    packet.early.im = $signed($urandom_range(0, 400_000)) - 200_000;
    packet.late.re = packet.prompt.re / 2 + $signed($urandom_range(0, 200_000)) - 100_000;
    packet.late.im = $signed($urandom_range(0, 400_000)) - 200_000;
    if ($urandom_range(0, 19) == 0) packet.prompt = '0;
    return packet;
  endfunction

  // Predict a packet's job and send it
  task automatic send_predicted(packet_t packet, bit stale, bit optional, int unsigned gap);
    int unsigned ticket;
    packet_requests.push_back('{packet: packet, stale: stale, optional: optional, gap: gap});
    packets_issued++;
    ticket = packets_issued;
    wait (packets_completed >= ticket);
  endtask

  // Send a packet of an aborted channel, which is dropped and counted as stale. A job or record
  // of it shows in LoopJobs and as an unexpected record.
  task automatic send_dropped(packet_t packet);
    wait (packet_requests.size() == 0 && packets_completed == packets_issued);
    expect_stale++;
    send_packet(packet, 0);
  endtask

  // Whether a packet's job faults, leaving the channel's model as it is
  function automatic bit job_faults(packet_t packet);
    channel_model_t model = channels[packet.channel];
    logic slot = packet.generation[0];
    outcome_t outcome;
    if (!model.started) return 0;
    outcome = loop_reference::run_job(job_slot(model, slot), globals,
                                      model.filled[slot] ? effective_type(model, slot) : 0,
                                      model.filled[slot] ? model.spacing[slot] : 8, model.words,
                                      model.kalman_active, packet, next_length(model, packet),
                                      next_nh_phase(model, packet));
    return outcome.fault;
  endfunction

  task automatic predict_and_send(packet_t packet, bit stale, bit optional, int unsigned gap);
    channel_model_t model;
    outcome_t outcome;
    logic slot;
    bit record;
    logic [15:0] flags;
    wait_channel(packet.channel, 0);
    model = channels[packet.channel];
    slot = packet.generation[0];
    record = model.filled[slot] && model.slots[slot][0][LoopRecordBit];
    if (stale || !model.started) begin
      flags = 16'h0002;
      outcome = '{default: 0};
      if (!optional) expect_stale++;
    end else begin
      outcome = loop_reference::run_job(job_slot(model, slot), globals,
                        model.filled[slot] ? effective_type(model, slot) : 0,
                        model.filled[slot] ? model.spacing[slot] : 8, channels[packet.channel].words,
                        channels[packet.channel].kalman_active, packet, next_length(model, packet),
                        next_nh_phase(model, packet));
      flags = {13'd0, outcome.unsupported, 1'b0, outcome.fault};
      if (outcome.fault) begin
        if (!optional) begin
          expect_faults++;
          events_expected++;
        end
      end else if (!outcome.unsupported) begin
        expected_rates.push_back('{packet.channel, packet.generation, packet.task_num, packet.epoch,
                                   outcome.carrier_freq, outcome.code_rate, optional});
      end
    end
    if (record) begin
      expected_records.push_back('{packet.channel, packet.generation, packet.task_num, flags, outcome,
                                   optional});
    end
    if (!optional) expect_jobs++;
    outstanding[packet.channel]++;
    if (trace) $display("trace %0d: packet channel %0d epoch %0d type %0d stale %0b state %08h %08h %08h fll %0b %04h",
                        cycle, packet.channel, packet.epoch, model.slots[slot][0][2:0], stale,
                        model.state.frequency, model.state.rate, model.state.bias, packet.disc_valid.fll,
                        packet.fll_error);
    send_packet(packet, gap);
  endtask

  function automatic slot_t reset_slot();
    slot_t slot;
    foreach (slot[k]) begin
      slot[k] = page_reset_value(k == SlotCarrierFreqIndex ? PageCarrierFreq : k == SlotCodeRateIndex ? PageCodeRate
                                 : page_word_t'(40 + k));
    end
    return slot;
  endfunction

  // Slot words a job reads: the gain words come from the global set that the stage word names
  function automatic slot_t job_slot(channel_model_t model, logic slot);
    slot_t words;
    int set;
    words = model.filled[slot] ? model.slots[slot] : reset_slot();
    set = model.filled[slot] ? model.gain_set[slot] : 0;
    if (set != 0) begin
      for (int k = 1; k <= 10; k++) words[k] = gain_sets[set-1][k];
    end
    return words;
  endfunction

  function automatic word_t to_word(real value);
    return round_real(value);
  endfunction

  function automatic void typical_gains(output word_t gains[11]);
    gains[0] = '0;
    gains[1] = to_word(0.2 + 0.1 * $urandom_range(0, 9));
    gains[2] = to_word(20.0 + $urandom_range(0, 40));
    gains[3] = to_word(21.04);
    gains[4] = to_word(1.691);
    gains[5] = to_word(13.48);
    gains[6] = to_word(0.05 * $urandom_range(0, 4));
    gains[7] = to_word(2.0 + $urandom_range(0, 8));
    gains[8] = to_word(1.0 / 115.0);
    gains[9] = to_word(0.5 * $urandom_range(0, 4));
    gains[10] = to_word(0.01 * $urandom_range(0, 10));
  endfunction

  function automatic bit listed(channel_t list[$], channel_t channel);
    foreach (list[i]) if (list[i] == channel) return 1;
    return 0;
  endfunction

  // Keep the engine busy with other channels' jobs
  task automatic send_others(channel_t active[$], channel_t channel, int unsigned count);
    channel_t other;
    channel_t used[$];
    int unsigned tries;
    tries = 0;
    while (used.size() < count && tries < 100) begin
      tries++;
      other = active[$urandom_range(0, active.size() - 1)];
      if (other == channel || listed(used, other)) continue;
      used.push_back(other);
      send_predicted(random_packet(other, 1), 0, 0, 0);
    end
    if (used.size() == 0) fail("no other channel to keep the engine busy");
  endtask

  // Random traffic with commits, stale tasks, faults, aborts and resets
  task automatic run_function();
    word_t gains[11];
    channel_t active[$];
    channel_t channel;
    packet_t packet;
    logic [31:0] value;
    bit error;
    int unsigned rounds;
    rounds = 400;
    void'($value$plusargs("rounds=%d", rounds));

    for (int c = 0; c < NumChannels; c++) begin
      channels[c].generation = 8'($urandom());
      channels[c].task_num = 8'($urandom());
      channels[c].epoch = $urandom();
    end
    hardware_reset(5);

    // Check an access in the first cycle after reset, then every register's reset value
    csr_access(0, LoopStatus, '0, value, error);
    if (error || value != 0) fail("status after reset");
    for (int offset = 0; offset <= int'(LoopRecordDrops); offset += 4) begin
      csr_access(0, 10'(offset), '0, value, error);
      if (error || value != 0) fail($sformatf("register at 0x%02h is %08h after reset", offset, value));
    end
    for (int k = 0; k < 9; k++) begin
      csr_access(0, 10'(int'(LoopClockH0) + 4 * k), '0, value, error);
      if (error || value != GlobalReset[k]) fail($sformatf("Kalman parameter %0d is %08h after reset", k, value));
    end
    for (int k = 0; k < 9; k++) begin
      if (k >= 5 || $urandom_range(0, 1)) begin
        globals[k] = k == 0 ? to_word(1.0e-19 * $urandom_range(1, 40)) : k == 1 ? to_word(1.0e-21 * $urandom_range(1, 40))
            : k >= 5 ? to_word(0.001 * $urandom_range(1, 1000)) : GlobalReset[k];
        csr_access(1, 10'(int'(LoopClockH0) + 4 * k), globals[k], value, error);
        if (error) fail("write to a Kalman parameter refused");
      end
    end
    csr.write_strobe = 4'h3;
    csr_access(1, LoopIrqEnable, 32'h1F, value, error);
    csr.write_strobe = 4'hF;
    csr_access(0, LoopIrqEnable, '0, value, error);
    if (value != 0) fail("write with byte strobes low changed a register");

    for (int i = 0; i < 12; i++) begin
      channel = i < 2 ? channel_t'(i * (NumChannels - 1)) : channel_t'($urandom_range(1, NumChannels - 2));
      typical_gains(gains);
      random_kalman_words();
      start_task(channel, $urandom_range(0, 3), gains, 1, $signed($urandom_range(0, 8000)) - 4000, i % 3 == 1);
      active.push_back(channel);
    end
    $display("tb_loop: %0d channels started", active.size());

    for (int round = 0; round < rounds; round++) begin
      int unsigned action;
      channel = active[$urandom_range(0, active.size() - 1)];
      action = $urandom_range(0, 99);
      if (action < 60) begin
        // A burst of packets on different channels
        channel_t used[$];
        for (int k = 0; k < $urandom_range(1, 6); k++) begin
          channel = active[$urandom_range(0, active.size() - 1)];
          if (listed(used, channel)) continue;
          used.push_back(channel);
          send_predicted(random_packet(channel, $urandom_range(0, 1) ? 1 : 20), 0, 0, $urandom_range(0, 3));
        end
      end else if (action < 70) begin
        typical_gains(gains);
        random_kalman_words();
        commit_loop(channel, $urandom_range(0, 3), gains, $urandom_range(0, 1));
        // Now and then the last packet of the old generation comes after the switch, as in the
        // receiver, and its job takes the new slot's length as the next one
        if ($urandom_range(0, 1) == 0) begin
          packet = random_packet(channel, $urandom_range(0, 1) ? 1 : 20);
          packet.generation = packet.generation - 1'b1;
          send_predicted(packet, 0, 0, 0);
          late_packets++;
        end
        send_predicted(random_packet(channel, 1), 0, 0, 0);
      end else if (action < 74) begin
        packet = random_packet(channel, 20);
        packet.task_num = packet.task_num - 1;
        send_predicted(packet, 1, 0, 0);
      end else if (action < 77) begin
        typical_gains(gains);
        gains[$urandom_range(1, 10)] = $urandom_range(0, 1) ? 32'h7FC0_0000 : 32'hFF80_0000;
        random_kalman_words();
        kalman_words[$urandom_range(0, 2)] = $urandom_range(0, 1) ? 32'h7FC0_0000 : 32'hFF80_0000;
        commit_loop(channel, $urandom_range(2, 3), gains, 1);
        send_predicted(random_packet(channel, 20), 0, 0, 0);
        typical_gains(gains);
        commit_loop(channel, 1, gains, 1);
      end else if (action < 80) begin
        typical_gains(gains);
        commit_loop(channel, $urandom_range(4, 7), gains, 1);
        send_predicted(random_packet(channel, 20), 0, 0, 0);
        commit_loop(channel, 0, gains, 1);
      end else if (action < 86) begin
        // Two packets of one channel queued behind others: the first is replaced
        wait_idle();
        send_others(active, channel, 3);
        packet = random_packet(channel, 1);
        send_packet(packet, 0);
        expect_superseded++;
        send_predicted(random_packet(channel, 1), 0, 0, 0);
      end else if (action < 92) begin
        // Abort with the channel's packet still queued, then start a new task
        wait_idle();
        // With one job ahead the packet waits in the queue's output register, with more in the store
        send_others(active, channel, $urandom_range(1, 4));
        packet = random_packet(channel, 1);
        send_packet(packet, 0);
        // Now and then abort while the channel's own job runs, which must then write nothing
        if ($urandom_range(0, 1)) begin
          for (int guard = 0; guard < 20_000; guard++) begin
            if (dut.sequencer.issue && dut.sequencer.current.packet.channel == channel
                && !dut.sequencer.current.seed && !dut.sequencer.rates_written
                && dut.sequencer.instruction.opcode != chp_loop_pkg::OpRates && $urandom_range(0, 3) == 0) begin
              // The job was decoded, so it counts as a finished job, and as a fault when it faults
              expect_jobs++;
              aborts_in_job++;
              if (job_faults(packet)) expect_faults++;
              break;
            end
            @(negedge clk);
          end
        end
        abort_channel(channel);
        channels[channel].started = 0;
        channels[channel].generation++;
        packet = random_packet(channel, 1);
        packet.task_num = channels[channel].task_num;
        send_dropped(packet);
        wait_idle();
        channels[channel].task_num++;
        typical_gains(gains);
        start_task(channel, $urandom_range(0, 3), gains, 1, $signed($urandom_range(0, 8000)) - 4000);
      end else if (action < 94) begin
        // Reset in mid-traffic, then start every channel again
        for (int k = 0; k < 3; k++) begin
          channel = active[$urandom_range(0, active.size() - 1)];
          send_predicted(random_packet(channel, 1), 0, 1, 0);
        end
        repeat ($urandom_range(0, 80)) @(negedge clk);
        hardware_reset($urandom_range(1, 8));
        csr_access(0, LoopJobs, '0, value, error);
        if (value != 0) fail("job counter not cleared by reset");
        expect_jobs = 0;
        expect_faults = 0;
        expect_stale = 0;
        expect_superseded = 0;
        records_dropped_by_tb = 0;
        foreach (active[i]) begin
          typical_gains(gains);
          start_task(active[i], $urandom_range(0, 3), gains, 1, $signed($urandom_range(0, 8000)) - 4000);
        end
      end else begin
        wait_idle();
      end
      if (round % 50 == 0) begin
        $display("tb_loop: round %0d of %0d, %0d rate writes, %0d records, %0d errors", round, rounds,
                 rate_writes, records_seen, errors);
      end
    end
    wait_idle();
    $display("tb_loop: %0d packets of an old generation sent after their channel's switch", late_packets);

    // Compare the counters and the error register
    csr_access(0, LoopJobs, '0, value, error);
    if (value != expect_jobs) fail($sformatf("LoopJobs %0d, expected %0d", value, expect_jobs));
    csr_access(0, LoopFaults, '0, value, error);
    if (value != expect_faults) fail($sformatf("LoopFaults %0d, expected %0d", value, expect_faults));
    csr_access(0, LoopStale, '0, value, error);
    if (value != expect_stale) fail($sformatf("LoopStale %0d, expected %0d", value, expect_stale));
    csr_access(0, LoopSuperseded, '0, value, error);
    if (value != expect_superseded) fail($sformatf("LoopSuperseded %0d, expected %0d", value, expect_superseded));
    csr_access(0, LoopRecordDrops, '0, value, error);
    if (value != records_dropped_by_tb) fail($sformatf("LoopRecordDrops %0d, expected %0d", value, records_dropped_by_tb));
    csr_access(1, LoopError, 32'h1F, value, error);
    csr_access(0, LoopError, '0, value, error);
    if (value != 0) fail("LoopError not cleared by writing ones");
    csr_access(1, LoopJobs, 32'd5, value, error);
    if (!error) fail("write to a read-only register accepted");
    csr_access(0, 10'h3FC, '0, value, error);
    if (!error) fail("unmapped offset accepted");
    // Raise one interrupt from an enabled fault
    csr_access(1, LoopIrqEnable, 32'(1) << LoopErrorFault, value, error);
    interrupts = 0;

    // Take a started channel that runs a PLL program on the next job, outside the Kalman filter and
    // without a stage override, and keep the commit from writing one, because other programs do not
    // read the gain made NaN below
    channel = active[0];
    foreach (active[i]) begin
      channel_model_t model;
      model = channels[active[i]];
      if (model.started && !model.kalman_active && model.override[model.generation[0]] < 8) begin
        channel = active[i];
        break;
      end
    end
    random_stage_writes = 0;
    typical_gains(gains);
    gains[3] = 32'h7FC0_0000;
    commit_loop(channel, 2, gains, 0);
    send_predicted(random_packet(channel, 20), 0, 0, 0);
    wait_idle();
    csr_access(0, LoopError, '0, value, error);
    if (!value[LoopErrorFault]) fail("LoopError.Fault not set by a fault");
    csr_access(0, LoopFaultChannel, '0, value, error);
    if (value != 32'(channel)) fail("LoopFaultChannel does not name the faulted channel");
    if (interrupts != 1) fail($sformatf("%0d interrupts for one enabled fault, expected 1", interrupts));
    if (events_seen != events_expected) fail($sformatf("%0d fault events, expected %0d", events_seen, events_expected));
    foreach (expected_rates[i]) begin
      if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
    end
    $display("tb_loop: %0d jobs, %0d rate writes, %0d records, %0d fault events, longest job %0d cycles",
             expect_jobs, rate_writes, records_seen, events_seen, max_job_cycles);
    $display("FIGURE function: longest job outside the Kalman filter %0d cycles to its rate write",
             max_tracking_job_cycles);
    $display("tb_loop: %0d aborts landed while the channel's own job ran", aborts_in_job);
  endtask

  `include "tb_loop_load.svh"
  `include "tb_loop_jitter.svh"
  `include "tb_loop_handoff.svh"
  `include "tb_loop_handover.svh"
  `include "tb_loop_gains.svh"
  `include "tb_loop_window.svh"
  `include "tb_loop_kalman_length.svh"
  `include "tb_loop_pll_length.svh"
  `include "tb_loop_queue.svh"
  `include "tb_loop_starts.svh"
  `include "tb_loop_records.svh"

  endclass

  initial begin
    longint unsigned watchdog;
    rst = 1'b1;
    void'($value$plusargs("mode=%s", mode));
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($value$plusargs("event_ready_percent=%d", event_ready_percent));
    $display("tb_loop: mode %s", mode);
    fork
      begin
        case (mode)
          "function": bench.run_function();
          "load": bench.run_load();
          "jitter": bench.run_jitter();
          "handoff": bench.run_handoff();
          "handover": bench.run_handover();
          "gain_sets": bench.run_gain_sets();
          "window": bench.run_window();
          "kalman_length": bench.run_kalman_length();
          "pll_length": bench.run_pll_length();
          "queue_aborts": bench.run_queue_aborts();
          "seed_types": bench.run_seed_types();
          "stopped_retask": bench.run_stopped_retask();
          "record_spacing": bench.run_record_spacing();
          default: bench.fail({"unknown mode ", mode});
        endcase
      end
      begin
        watchdog = WatchdogCycles;
        void'($value$plusargs("watchdog=%d", watchdog));
        wait (cycle >= watchdog);
        bench.fail("cycle watchdog expired");
      end
    join_any
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "loop engine test failed");
    end
  end

endmodule
