// Reference model of the channel sequencer's stage machine

package seq_ref_pkg;
  import chp_pkg::*;

  localparam int unsigned NumChannels = 48;

  // Causes of the stage machine table
  localparam int CauseHostHandoff = 1;
  localparam int CauseNamedResult = 2;
  localparam int CauseHandoffDone = 3;
  localparam int CauseHandoffFault = 4;
  localparam int CauseFrequencyLock = 5;
  localparam int CauseNh20Found = 6;
  localparam int CauseNh20Retry = 7;
  localparam int CauseNh20Failed = 8;
  localparam int CauseTrackStep = 9;
  localparam int CauseLockLost = 10;
  localparam int CauseTimeout = 11;
  localparam int CauseLoopFault = 12;
  localparam int CauseReacquire = 13;
  localparam int CauseNarrowSearch = 14;
  localparam int CauseSearchResult = 15;
  localparam int CauseSearchFailed = 16;
  localparam int CauseGivenUp = 17;
  localparam int CauseAbort = 18;
  localparam int CauseHostRetask = 19;
  localparam int CauseRelease = 20;

  // Expected event record fields
  typedef struct {
    int channel;
    int old_stage;
    int new_stage;
    int cause;
    bit search_pending;
    int step;
    int retries;
    int reacquisitions;
    int nh_phase;
    // Header of a record that the abort itself sends, which keeps the numbers from before the abort
    bit header_fixed;
    generation_t generation;
    task_num_t task_num;
    bit after_abort;
  } record_expect_t;

  // Register settings as the model sees them
  class seq_settings;
    bit auto_handoff = 0;
    int handoff_timeout = 10;
    int pull_in_timeout = 1000;
    int nh20_timeout = 200;
    int loss_time = 200;
    int search_timeout = 2000;
    int nh20_retries = 3;
    int reacquisitions = 2;
    int search_shift = 3;
    int loss_mask = 7;
    longint start_lead = 1_329_900;
    int search_bins = 5;
    logic [23:0] pull_in_word = 24'h83_0101;
    logic [23:0] nh20_word = 24'h81_0101;
    logic [23:0] loss_word = 24'h83_0101;
    logic [23:0] track_word[4] = '{24'h91_0101, 24'h91_1414, 24'h0, 24'h0};
    bit track_enable[4] = '{1, 1, 0, 0};
    int track_dwell[4] = '{200, 0, 0, 0};

    function int timeout(int value);
      return value == 0 ? 1 : value;
    endfunction

    // Bits 31:8 of a stage register write that the register keeps: the lengths, combining, gain set
    // and loop override fields of the stage word
    function logic [23:0] stage_fields(logic [31:0] data);
      logic [31:0] kept;
      kept = '0;
      kept[StageDataMsLsb+:5] = data[StageDataMsLsb+:5];
      kept[StagePilotMsLsb+:7] = data[StagePilotMsLsb+:7];
      kept[StageCombineLsb+:StageCombineWidth] = data[StageCombineLsb+:StageCombineWidth];
      kept[StageGainSetLsb+:StageGainSetWidth] = data[StageGainSetLsb+:StageGainSetWidth];
      kept[StageLoopTypeLsb+:LoopTypeWidth] = data[StageLoopTypeLsb+:LoopTypeWidth];
      kept[StageLoopOverrideBit] = data[StageLoopOverrideBit];
      return kept[31:8];
    endfunction
  endclass

  // State of one channel
  class seq_channel;
    int stage = 0;
    bit search_pending;
    bit narrow_used;
    bit start_due;
    bit start_pending;
    int manual_wait;
    int step;
    int retries;
    int reacquisitions;
    int nh_phase;
    bit nh_known;
    int sent_data_ms;
    int sent_pilot_ms;
    int tag;
    int timer;
    int loss_count;
    handoff_result_t start_state = '0;
    bit [2:0] locks;
    bit commit_due;
    bit handoff_due;
    bit search_due;
    // A due request dropped here that the unit may already have offered, because the unit steps the
    // channels one by one and sends a due request between two steps
    bit search_dropped;
    bit anchor_time_valid;
    bit anchor_freq_valid;
    rx_time_t anchor_time = '0;
    logic [31:0] anchor_freq = '0;
    bit generator_valid;
    logic [31:0] generator[7];
    generation_t generation = '0;
    task_num_t task_num = '0;
    bit after_abort;
  endclass

  class seq_model;
    seq_settings settings;
    seq_channel channels[NumChannels];
    acq_result_t held;
    bit held_valid;
    record_expect_t records[$];
    int result_drops;
    int command_refusals;
    // Search request offered on the port and the one the acquisition engine runs, -1 for none
    int search_offered;
    bit search_offer_withdrawn;
    int search_running;
    bit search_running_withdrawn;

    function new();
      settings = new();
      reset();
    endfunction

    function void reset();
      foreach (channels[c]) channels[c] = new();
      held_valid = 0;
      held = '0;
      records.delete();
      result_drops = 0;
      command_refusals = 0;
      search_offered = -1;
      search_offer_withdrawn = 0;
      search_running = -1;
      search_running_withdrawn = 0;
    endfunction

    function bit lost(int c);
      return (settings.loss_mask & ~channels[c].locks) != 0;
    endfunction

    function bit controlled(int c);
      return channels[c].stage != StageManual;
    endfunction

    // Record a transition with the state after it
    function void note(int c, int old_stage, int cause);
      record_expect_t r;
      seq_channel ch = channels[c];
      r.channel = c;
      r.old_stage = old_stage;
      r.new_stage = ch.stage;
      r.cause = cause;
      r.search_pending = ch.search_pending;
      r.step = ch.step;
      r.retries = ch.retries;
      r.reacquisitions = ch.reacquisitions;
      r.nh_phase = ch.nh_phase;
      r.header_fixed = cause == CauseAbort;
      r.generation = ch.generation;
      r.task_num = ch.task_num;
      r.after_abort = ch.after_abort;
      records.push_back(r);
      if (!ch.search_pending && ch.search_due) begin
        ch.search_due = 0;
        ch.search_dropped = 1;
      end
      if (!ch.search_pending && search_offered == c) search_offer_withdrawn = 1;
      if (!ch.search_pending && search_running == c) search_running_withdrawn = 1;
    endfunction

    // Enter loss from another stage
    function void go_loss(int c, int cause);
      seq_channel ch = channels[c];
      int old_stage = ch.stage;
      ch.stage = StageLoss;
      ch.start_due = 0;
      ch.nh_known = 0;
      ch.nh_phase = 0;
      ch.step = 0;
      ch.loss_count = 0;
      ch.search_pending = 0;
      ch.handoff_due = 0;
      if (ch.search_due) ch.search_dropped = 1;
      ch.search_due = 0;
      ch.commit_due = 1;
      note(c, old_stage, cause);
    endfunction

    // Enter manual
    function void go_manual(int c, int cause, bit commit);
      seq_channel ch = channels[c];
      int old_stage = ch.stage;
      ch.stage = StageManual;
      ch.start_due = 0;
      ch.start_pending = 0;
      ch.nh_known = 0;
      ch.nh_phase = 0;
      ch.step = 0;
      ch.timer = 0;
      ch.search_pending = 0;
      ch.handoff_due = 0;
      if (ch.search_due) ch.search_dropped = 1;
      ch.search_due = 0;
      if (commit) ch.commit_due = 1;
      note(c, old_stage, cause);
    endfunction

    // Start a handoff from the held result
    function void begin_handoff(int c, int cause, bit fresh);
      seq_channel ch = channels[c];
      int old_stage = ch.stage;
      ch.stage = StageHandoff;
      ch.timer = settings.timeout(settings.handoff_timeout);
      ch.tag = (ch.tag + 1) % 256;
      ch.search_pending = 0;
      ch.start_due = 0;
      ch.manual_wait = 0;
      if (fresh) begin
        ch.retries = 0;
        ch.reacquisitions = 0;
        ch.narrow_used = 0;
        ch.anchor_time_valid = 0;
        ch.anchor_freq_valid = 0;
      end
      note(c, old_stage, cause);
    endfunction

    function bit above_threshold(acq_result_t r);
      longint unsigned floor_shifted = longint'(r.floor_power) << settings.search_shift;
      floor_shifted = floor_shifted & 64'hFF_FFFF_FFFF;
      return longint'(r.peak_power) >= floor_shifted;
    endfunction

    // Inputs; each returns 1 when a handoff request from the held result is expected
    function bit host_handoff(int c);
      if (!held_valid || c >= NumChannels) begin
        command_refusals++;
        return 0;
      end
      channels[c].handoff_due = 0;
      if (channels[c].search_due) channels[c].search_dropped = 1;
      channels[c].search_due  = 0;
      begin_handoff(c, CauseHostHandoff, 1);
      return 1;
    endfunction

    function void host_release(int c);
      if (c >= NumChannels) begin
        command_refusals++;
      end else if (controlled(c)) begin
        go_manual(c, CauseRelease, 1);
      end
    endfunction

    // A result from a request answers the request taken last if it names its channel and the
    // channel still waits, and is dropped otherwise. A host job's result goes to the stage table.
    function bit acq_result(acq_result_t r);
      int c = r.channel;
      bit answer = r.named_channel && search_running == c && !search_running_withdrawn;
      held = r;
      held_valid = 1;
      if (r.from_request) begin
        search_running = -1;
        if (!answer) begin
          result_drops++;
          return 0;
        end
      end
      if (!r.named_channel) return 0;
      if (c >= NumChannels) begin
        result_drops++;
        return 0;
      end
      if (channels[c].stage == StageManual && settings.auto_handoff && above_threshold(r)) begin
        begin_handoff(c, CauseNamedResult, 1);
        return 1;
      end
      if (channels[c].stage == StageLoss && channels[c].search_pending) begin
        channels[c].search_pending = 0;
        if (above_threshold(r)) begin
          begin_handoff(c, CauseSearchResult, 0);
          return 1;
        end
        go_manual(c, CauseSearchFailed, 1);
        return 0;
      end
      result_drops++;
      return 0;
    endfunction

    function void handoff_result(handoff_result_t r);
      int c = r.channel;
      seq_channel ch;
      if (c >= NumChannels) begin
        result_drops++;
        return;
      end
      ch = channels[c];
      if (ch.stage != StageHandoff || r.task_num != task_num_t'(ch.tag)) begin
        result_drops++;
        return;
      end
      if (r.fault) begin
        go_loss(c, CauseHandoffFault);
        return;
      end
      ch.stage = StagePullIn;
      ch.timer = settings.timeout(settings.pull_in_timeout);
      ch.start_due = 1;
      ch.nh_known = 0;
      ch.nh_phase = 0;
      ch.loss_count = 0;
      ch.step = 0;
      ch.start_state = r;
      ch.commit_due = 1;
      note(c, StageHandoff, CauseHandoffDone);
    endfunction

    function void event_in(event_t e, bit from_loop);
      int c = e.channel;
      seq_channel ch;
      if (c >= NumChannels) return;
      ch = channels[c];
      if (!from_loop && e.kind == EventLockChange) ch.locks = e.data[2:0];
      if (e.kind == EventLockChange && ch.stage == StagePullIn && !ch.start_due
          && !ch.start_pending && e.data[0]) begin
        ch.stage = StageNh20Search;
        ch.timer = settings.timeout(settings.nh20_timeout);
        ch.retries = 0;
        ch.commit_due = 1;
        note(c, StagePullIn, CauseFrequencyLock);
      end else if (e.kind == EventNh20Found && ch.stage == StageNh20Search) begin
        if (e.data[Nh20DecidedBit] && !e.data[Nh20AmbiguousBit]) begin
          ch.stage = StageTrack;
          ch.step = 0;
          ch.timer = settings.track_dwell[0];
          ch.loss_count = 0;
          ch.nh_known = 1;
          ch.nh_phase = e.data[4:0];
          ch.retries = 0;
          ch.reacquisitions = 0;
          ch.narrow_used = 0;
          ch.commit_due = 1;
          note(c, StageNh20Search, CauseNh20Found);
        end else if (ch.retries < settings.nh20_retries) begin
          ch.retries++;
          ch.timer = settings.timeout(settings.nh20_timeout);
          ch.commit_due = 1;
          note(c, StageNh20Search, CauseNh20Retry);
        end else begin
          go_loss(c, CauseNh20Failed);
        end
      end else if (e.kind == EventLoopFault && ch.stage inside {StagePullIn, StageNh20Search, StageTrack}) begin
        go_loss(c, CauseLoopFault);
      end
    endfunction

    // Switch forwarded by the register file
    function void switch_in(int c, bit started, generation_t generation, task_num_t task_num);
      seq_channel ch = channels[c];
      ch.generation = generation;
      ch.task_num   = task_num;
      if (!started) return;
      ch.after_abort = 0;
      if (ch.start_pending) begin
        ch.start_pending = 0;
      end else if (controlled(c)) begin
        go_manual(c, CauseHostRetask, 1);
      end
    endfunction

    function void abort_in(int c);
      seq_channel ch = channels[c];
      ch.commit_due  = 0;
      ch.handoff_due = 0;
      if (ch.search_due) ch.search_dropped = 1;
      ch.search_due  = 0;
      if (controlled(c)) begin
        ch.manual_wait = 2;
        go_manual(c, CauseAbort, 0);
      end else begin
        ch.start_due = 0;
        ch.start_pending = 0;
      end

      // Count the abort as the correlator array does. Records from here to the next start carry
      // the counted numbers and the after-abort flag.
      ch.generation++;
      ch.task_num++;
      ch.after_abort = 1;
    endfunction

    // Anchor parts seen by the watch
    function bit anchor_enabled(int c);
      return channels[c].stage == StageTrack && !lost(c);
    endfunction

    function void dump_seen(int c, rx_time_t sample_time);
      if (anchor_enabled(c)) begin
        channels[c].anchor_time = sample_time;
        channels[c].anchor_time_valid = 1;
      end
    endfunction

    function void rate_seen(int c, logic [31:0] freq);
      if (anchor_enabled(c)) begin
        channels[c].anchor_freq = freq;
        channels[c].anchor_freq_valid = 1;
      end
    endfunction

    function void generator_write(int c, int word, logic [31:0] data);
      channels[c].generator[word] = data;
      if (word == PageCodeLengths) channels[c].generator_valid = 1;
    endfunction

    // Millisecond step of every channel in order
    function void ms_tick();
      for (int c = 0; c < NumChannels; c++) step_channel(c);
    endfunction

    function void step_channel(int c);
      seq_channel ch = channels[c];
      case (ch.stage)
        StageHandoff, StagePullIn, StageNh20Search: begin
          if (ch.timer <= 1) begin
            ch.timer = 0;
            go_loss(c, CauseTimeout);
          end else begin
            ch.timer--;
          end
        end
        StageTrack: begin
          bit is_lost = lost(c);
          if (is_lost && ch.loss_count + 1 >= settings.timeout(settings.loss_time)) begin
            ch.timer = 0;
            go_loss(c, CauseLockLost);
          end else begin
            ch.loss_count = is_lost ? ch.loss_count + 1 : 0;
            if (ch.timer == 1) begin
              if (is_lost) begin
                ch.timer = settings.track_dwell[ch.step];
              end else if (ch.step != 3 && settings.track_enable[ch.step+1]) begin
                ch.step++;
                ch.timer = settings.track_dwell[ch.step];
                ch.commit_due = 1;
                note(c, StageTrack, CauseTrackStep);
              end else begin
                ch.timer = 0;
              end
            end else if (ch.timer != 0) begin
              ch.timer--;
            end
          end
        end
        StageLoss: begin
          if (ch.search_pending) begin
            if (ch.timer <= 1) begin
              go_manual(c, CauseSearchFailed, 1);
            end else begin
              ch.timer--;
            end
          end else if (!ch.commit_due) begin
            if (ch.reacquisitions < settings.reacquisitions && ch.anchor_time_valid
                && ch.anchor_freq_valid) begin
              ch.reacquisitions++;
              ch.stage = StageHandoff;
              ch.timer = settings.timeout(settings.handoff_timeout);
              ch.handoff_due = 1;
              note(c, StageLoss, CauseReacquire);
            end else if (!ch.narrow_used) begin
              ch.narrow_used = 1;
              ch.search_pending = 1;
              ch.timer = settings.timeout(settings.search_timeout);
              ch.search_due = 1;
              ch.search_dropped = 0;
              note(c, StageLoss, CauseNarrowSearch);
            end else begin
              go_manual(c, CauseGivenUp, 1);
            end
          end
        end
        default: begin
          if (ch.manual_wait == 1) ch.commit_due = 1;
          if (ch.manual_wait != 0) ch.manual_wait--;
        end
      endcase
    endfunction

    // Outputs, predicted when the unit sends them
    function seq_commit_t commit_words(int c);
      seq_channel ch = channels[c];
      seq_commit_t commit;
      logic [23:0] overrides;
      case (ch.stage)
        StagePullIn: overrides = settings.pull_in_word;
        StageNh20Search: overrides = settings.nh20_word;
        StageTrack: overrides = settings.track_word[ch.step];
        StageLoss: overrides = settings.loss_word;
        default: overrides = '0;
      endcase
      commit = '0;
      commit.channel = channel_t'(c);
      // Hold for an NH20 boundary unless both coherent lengths stay overridden with the same values
      begin
        int data_ms = int'(overrides[4:0]);
        int pilot_ms = int'(overrides[14:8]);
        bit kept = data_ms != 0 && pilot_ms != 0 && data_ms == ch.sent_data_ms
            && pilot_ms == ch.sent_pilot_ms;
        commit.groups = 3'b100 | {1'b0, !kept || ch.start_due, ch.start_due};
      end
      commit.words[0] = {overrides, 2'b00, ch.nh_known, 1'b0, ch.start_due, 3'(ch.stage)};
      commit.words[1] = 32'(ch.nh_phase);
      if (ch.start_due) begin
        commit.words[2] = ch.start_state.start_time[31:0];
        commit.words[3] = ch.start_state.start_time[63:32];
        commit.words[4] = ch.start_state.carrier_freq;
        commit.words[5] = 32'(ch.start_state.code_chip);
        commit.words[6] = ch.start_state.code_fraction;
        commit.words[7] = ch.start_state.code_rate;
      end
      return commit;
    endfunction

    function void commit_sent(int c);
      seq_commit_t commit = commit_words(c);
      channels[c].sent_data_ms = int'(commit.words[0][StageDataMsLsb+:DataMsWidth]);
      channels[c].sent_pilot_ms = int'(commit.words[0][StagePilotMsLsb+:PilotMsWidth]);
      if (channels[c].start_due) channels[c].start_pending = 1;
      channels[c].start_due  = 0;
      channels[c].commit_due = 0;
    endfunction

    function handoff_request_t handoff_from_held(int c, rx_time_t now);
      handoff_request_t request;
      request.channel = channel_t'(c);
      request.task_num = task_num_t'(channels[c].tag);
      request.start_time = now + rx_time_t'(settings.start_lead);
      request.result = held;
      return request;
    endfunction

    function handoff_request_t handoff_from_anchor(int c, rx_time_t now);
      handoff_request_t request;
      channels[c].tag = (channels[c].tag + 1) % 256;
      channels[c].handoff_due = 0;
      request.channel = channel_t'(c);
      request.task_num = task_num_t'(channels[c].tag);
      request.start_time = now + rx_time_t'(settings.start_lead);
      request.result = '0;
      request.result.named_channel = 1;
      request.result.channel = channel_t'(c);
      request.result.snapshot_time = channels[c].anchor_time;
      request.result.lag = 1;
      request.result.carrier_freq = channels[c].anchor_freq;
      request.result.peak_power = 6;
      request.result.early_power = 0;
      request.result.late_power = 2;
      request.result.below_power = 1;
      request.result.above_power = 1;
      return request;
    endfunction

    function acq_request_t search_request(int c);
      seq_channel   ch = channels[c];
      acq_request_t request;
      ch.search_due = 0;
      search_offered = c;
      search_offer_withdrawn = 0;
      request.channel = channel_t'(c);
      request.carrier_freq = (ch.anchor_time_valid && ch.anchor_freq_valid) ? ch.anchor_freq
          : ch.start_state.carrier_freq;
      request.bin_count = 6'(settings.search_bins);
      if (ch.generator_valid) begin
        request.xa_taps = ch.generator[0][12:0];
        request.xa_init = ch.generator[1][12:0];
        request.xbi_taps = ch.generator[2][12:0];
        request.xbi_init = ch.generator[3][12:0];
        request.xbq_taps = ch.generator[4][12:0];
        request.xbq_init = ch.generator[5][12:0];
        request.code_length = ch.generator[6][13:0];
        request.xa_short_cycle = 14'(ch.generator[6][28:16]);
      end else begin
        request.xa_taps = XaTapsL5;
        request.xa_init = LfsrAllOnes;
        request.xbi_taps = XbTapsL5;
        request.xbi_init = LfsrAllOnes;
        request.xbq_taps = XbTapsL5;
        request.xbq_init = LfsrAllOnes;
        request.code_length = 14'(CodeLength);
        request.xa_short_cycle = 14'(XaShortCycle);
      end
      return request;
    endfunction

    function void search_taken(bit dropped);
      if (!dropped) begin
        search_running = search_offered;
        search_running_withdrawn = search_offer_withdrawn;
      end
      search_offered = -1;
    endfunction
  endclass

endpackage
