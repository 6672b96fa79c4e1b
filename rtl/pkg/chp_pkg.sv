// Chepstow-GNSS shared definitions

package chp_pkg;

  // Clock and sample timing
  localparam int unsigned CyclesPerSample = 4;
  localparam int unsigned SamplesPerMs = 20_460;
  localparam int unsigned SamplesPerChipNominal = 2;
  localparam int unsigned CodeLength = 10_230;
  localparam int unsigned XaShortCycle = 8_190;

  // Channel array
  localparam int unsigned MaxChannels = 48;
  localparam int unsigned SlotsPerSlice = 4;
  localparam int unsigned ChannelWidth = 6;
  localparam int unsigned GenerationWidth = 8;
  localparam int unsigned TaskWidth = 8;
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned EpochWidth = 32;

  // Front end
  localparam int unsigned SampleWidth = 4;
  localparam int unsigned GainWidth = 3;

  // Correlator
  localparam int unsigned AccWidth = 28;
  localparam int unsigned ChipIndexWidth = 14;
  localparam int unsigned LfsrWidth = 13;
  localparam int unsigned PhaseWidth = 32;

  // Configuration pages
  localparam int unsigned PageWords = 64;
  localparam int unsigned PageWordWidth = 6;

  // AXI
  localparam int unsigned LiteAddrWidth = 16;
  localparam int unsigned LiteDataWidth = 32;
  localparam int unsigned MasterAddrWidth = 40;
  localparam int unsigned MasterDataWidth = 64;
  localparam int unsigned MasterIdWidth = 4;

  // Records
  localparam int unsigned RecordWords = 8;
  localparam int unsigned RecordBits = RecordWords * 64;

  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [GenerationWidth-1:0] generation_t;
  typedef logic [TaskWidth-1:0] task_num_t;
  typedef logic [TimeWidth-1:0] rx_time_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic [PageWordWidth-1:0] page_word_t;

  // Complex correlator sum, re on the in-phase arm
  typedef struct packed {
    acc_t re;
    acc_t im;
  } cacc_t;

  // The pilot sums leave the correlator rotated by -90 degrees, so that with the carrier
  // locked both components put their signal on re (see doc/correlator.rst).
  typedef struct packed {
    cacc_t data_early;
    cacc_t data_prompt;
    cacc_t data_late;
    cacc_t pilot_early;
    cacc_t pilot_prompt;
    cacc_t pilot_late;
    cacc_t noise;
  } corr_sums_t;

  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    rx_time_t sample_time;
    logic slave;
    logic last;
    corr_sums_t sums;
  } dump_t;

  // Integration and discriminator output to the loop engine
  localparam int unsigned DiscWidth = 16;
  localparam int unsigned CombinedWidth = 36;
  localparam int unsigned Cn0Width = 16;

  typedef logic signed [DiscWidth-1:0] disc_t;
  typedef logic signed [CombinedWidth-1:0] combined_t;

  typedef struct packed {
    combined_t re;
    combined_t im;
  } combined_sum_t;

  typedef struct packed {
    logic pll;
    logic fll;
    logic dll;
  } disc_valid_t;

  typedef struct packed {
    logic code;
    logic phase;
    logic frequency;
  } lock_flags_t;

  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    rx_time_t sample_time;
    logic [6:0] length_ms;
    disc_valid_t disc_valid;
    disc_t pll_error;
    disc_t fll_error;
    disc_t dll_error;
    combined_sum_t early;
    combined_sum_t prompt;
    combined_sum_t late;
    lock_flags_t locks;
    logic [Cn0Width-1:0] cn0;
  } packet_t;

  // NCO next-rate write from the loop engine
  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [PhaseWidth-1:0] code_rate;
  } rate_write_t;

  // Page word groups, one mask bit each
  typedef logic [2:0] group_mask_t;

  // Configuration bus
  typedef enum logic [0:0] {
    CfgWrite = 1'b0,
    CfgCopy  = 1'b1
  } cfg_op_e;

  typedef struct packed {
    cfg_op_e op;
    channel_t channel;
    logic slot;
    page_word_t word;
    logic [31:0] data;
  } cfg_access_t;

  // Commit arming at the correlator
  typedef enum logic [1:0] {
    ArmCommit = 2'd0,
    ArmStart  = 2'd1,
    ArmRetask = 2'd2
  } arm_kind_e;

  typedef struct packed {
    channel_t channel;
    arm_kind_e kind;
    logic nh20_hold;
    logic pair;
  } arm_t;

  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    logic started;
  } switch_t;

  // Sequencer commit of its own page words
  localparam int unsigned SeqWords = 8;

  typedef struct packed {
    channel_t channel;
    group_mask_t groups;
    logic [SeqWords-1:0][31:0] words;
  } seq_commit_t;

  // Latched measurement state of one channel
  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    logic active;
    logic slave;
    epoch_t epoch;
    logic [ChipIndexWidth-1:0] chip_index;
    logic [PhaseWidth-1:0] code_fraction;
    logic signed [31:0] carrier_cycles;
    logic [PhaseWidth-1:0] carrier_fraction;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [PhaseWidth-1:0] code_rate;
  } latch_t;

  // Records to the DMA: word 0 is the header, word 1 the receiver time
  typedef enum logic [7:0] {
    RecordMeasurement = 8'h01,
    RecordDump = 8'h02,
    RecordLoop = 8'h03,
    RecordEvent = 8'h04,
    RecordBitStream = 8'h05,
    RecordAcquisition = 8'h06,
    RecordPair = 8'h07
  } record_type_e;

  typedef struct packed {
    record_type_e record_type;
    logic [7:0] channel;
    generation_t generation;
    task_num_t task_num;
    logic [15:0] sequence_num;
    logic [15:0] flags;
  } record_header_t;

  typedef struct packed {
    logic [5:0][63:0] payload;
    rx_time_t time_stamp;
    record_header_t header;
  } record_t;

  // Header flag of a sequencer event record sent after an abort of its channel, before its next start
  localparam int unsigned SeqAfterAbortBit = 0;

  // Events to the channel sequencer
  typedef enum logic [3:0] {
    EventLockChange = 4'd1,
    EventLoopFault = 4'd2,
    EventNh20Found = 4'd3,
    EventMissedUpdate = 4'd4,
    EventDumpOverrun = 4'd5,
    EventAbortDone = 4'd6,
    EventTimeMark = 4'd7,
    EventStageChange = 4'd8
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    channel_t channel;
    generation_t generation;
    logic [31:0] data;
  } event_t;

  // Channel page layout, word indices. Host fields first, sequencer fields last.
  localparam page_word_t PageXaTaps = 6'd0;
  localparam page_word_t PageXaInit = 6'd1;
  localparam page_word_t PageXbiTaps = 6'd2;
  localparam page_word_t PageXbiInit = 6'd3;
  localparam page_word_t PageXbqTaps = 6'd4;
  localparam page_word_t PageXbqInit = 6'd5;
  localparam page_word_t PageCodeLengths = 6'd6;
  localparam page_word_t PageCorrCtrl = 6'd7;
  localparam page_word_t PageStartLo = 6'd8;
  localparam page_word_t PageStartHi = 6'd9;
  localparam page_word_t PageCarrierPhase = 6'd10;
  localparam page_word_t PageCarrierFreq = 6'd11;
  localparam page_word_t PageCodeFraction = 6'd12;
  localparam page_word_t PageCodeRate = 6'd14;
  localparam page_word_t PageEpochInit = 6'd15;

  localparam page_word_t PageIntegCtrl = 6'd24;
  localparam page_word_t PageLockCtrl = 6'd25;
  localparam page_word_t PageLockThresholds = 6'd26;
  localparam page_word_t PageCn0Ctrl = 6'd27;

  localparam page_word_t PageLoopCtrl = 6'd40;
  localparam page_word_t PageFllGain1 = 6'd41;
  localparam page_word_t PageFllGain2 = 6'd42;
  localparam page_word_t PagePllGain1 = 6'd43;
  localparam page_word_t PagePllGain2 = 6'd44;
  localparam page_word_t PagePllGain3 = 6'd45;
  localparam page_word_t PageFllAssistGain = 6'd46;
  localparam page_word_t PageDllGain1 = 6'd47;
  localparam page_word_t PageCarrierAid = 6'd48;
  localparam page_word_t PageFllAssistGain2 = 6'd49;
  localparam page_word_t PageDllGain2 = 6'd50;
  localparam page_word_t PageKalmanFirst = 6'd51;
  localparam page_word_t PageKalmanLast = 6'd55;

  localparam page_word_t PageSeqStage = 6'd56;
  localparam page_word_t PageSeqNhPhase = 6'd57;

  // Word groups of the page
  localparam page_word_t GroupCorrFirst = 6'd0;
  localparam page_word_t GroupCorrLast = 6'd23;
  localparam page_word_t GroupIntegFirst = 6'd24;
  localparam page_word_t GroupIntegLast = 6'd39;
  localparam page_word_t GroupLoopFirst = 6'd40;
  localparam page_word_t GroupLoopLast = 6'd55;
  localparam page_word_t SeqFirst = 6'd56;

  typedef enum logic [1:0] {
    GroupCorr  = 2'd0,
    GroupInteg = 2'd1,
    GroupLoop  = 2'd2
  } group_e;


  // Correlator control word fields
  localparam int unsigned SpacingLsb = 0;
  localparam int unsigned SpacingWidth = 5;
  localparam int unsigned AntennaBit = 8;
  localparam int unsigned PairBit = 9;
  localparam int unsigned NoiseDelayLsb = 12;
  localparam int unsigned NoiseDelayWidth = 4;
  localparam int unsigned CodeLengthLsb = 0;
  localparam int unsigned XaShortLsb = 16;

  // Integration control word fields
  localparam int unsigned DataMsLsb = 0;
  localparam int unsigned DataMsWidth = 5;
  localparam int unsigned PilotMsLsb = 8;
  localparam int unsigned PilotMsWidth = 7;
  localparam int unsigned CombineLsb = 16;
  localparam int unsigned PllDiscLsb = 18;
  localparam int unsigned FllDiscLsb = 20;
  localparam int unsigned DllDiscLsb = 22;
  localparam int unsigned DumpRecordBit = 24;
  localparam int unsigned SymbolShiftLsb = 25;
  localparam int unsigned SymbolShiftWidth = 5;

  // Lock, C/N0 and NH phase word fields
  localparam int unsigned LockShiftWidth = 4;
  localparam int unsigned PhaseLockShiftLsb = 0;
  localparam int unsigned FrequencyLockShiftLsb = 4;
  localparam int unsigned PhaseLockThresholdLsb = 0;
  localparam int unsigned FrequencyLockThresholdLsb = 16;
  localparam int unsigned Cn0ShiftLsb = 0;
  localparam int unsigned CodeLockThresholdLsb = 16;
  localparam int unsigned NhPhaseLsb = 0;
  localparam int unsigned NhPhaseWidth = 5;

  typedef enum logic [1:0] {
    CombineData  = 2'd0,
    CombinePilot = 2'd1,
    CombineBoth  = 2'd2
  } combine_e;

  // Loop control word fields
  localparam int unsigned LoopTypeLsb = 0;
  localparam int unsigned LoopTypeWidth = 3;
  localparam int unsigned DllEnableBit = 4;
  localparam int unsigned LoopRecordBit = 5;

  typedef enum logic [2:0] {
    LoopFll = 3'd0,
    LoopPll2 = 3'd1,
    LoopPll3 = 3'd2,
    LoopKalman = 3'd3
  } loop_type_e;

  typedef enum logic [2:0] {
    StageManual = 3'd0,
    StageHandoff = 3'd1,
    StagePullIn = 3'd2,
    StageNh20Search = 3'd3,
    StageTrack = 3'd4,
    StageLoss = 3'd5
  } stage_e;

  // Sequencer page words. Word 56 holds the stage and its overrides, word 57 the NH20 phase, and
  // words 58 to 63 the start state that a handoff computes.
  localparam page_word_t PageSeqStartLo = 6'd58;
  localparam page_word_t PageSeqStartHi = 6'd59;
  localparam page_word_t PageSeqCarrierFreq = 6'd60;
  localparam page_word_t PageSeqCodeChip = 6'd61;
  localparam page_word_t PageSeqCodeFraction = 6'd62;
  localparam page_word_t PageSeqCodeRate = 6'd63;

  // Stage word fields. A zero override leaves the host's field in force.
  localparam int unsigned StageLsb = 0;
  localparam int unsigned StageWidth = 3;
  localparam int unsigned StageHandoffStartBit = 3;
  localparam int unsigned NhKnownBit = 5;
  localparam int unsigned StageDataMsLsb = 8;
  localparam int unsigned StagePilotMsLsb = 16;
  localparam int unsigned StageCombineLsb = 24;
  localparam int unsigned StageCombineWidth = 2;
  localparam int unsigned StageGainSetLsb = 26;
  localparam int unsigned StageGainSetWidth = 2;
  localparam int unsigned StageLoopTypeLsb = 28;
  localparam int unsigned StageLoopOverrideBit = 31;

  // NH20 search event data
  localparam int unsigned Nh20DecidedBit = 16;
  localparam int unsigned Nh20AmbiguousBit = 17;

  // Soft symbol from the IDU's data channel to the FEC, one per 10 ms symbol
  localparam int unsigned SoftSymbolWidth = 8;

  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    // Symbol lost to a discarded interval
    logic erasure;
    // First symbol after an NH20 boundary, so pair alignment can be checked
    logic nh20_start;
    rx_time_t sample_time;
    logic signed [SoftSymbolWidth-1:0] value;
  } symbol_t;

  // Acquisition result handed to the sequencer
  localparam int unsigned LagWidth = 14;

  typedef struct packed {
    // Set for the answer to a sequencer request, clear for a host job
    logic from_request;
    logic named_channel;
    channel_t channel;
    rx_time_t snapshot_time;
    logic [LagWidth-1:0] lag;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [31:0] peak_power;
    logic [31:0] early_power;
    logic [31:0] late_power;
    logic [31:0] below_power;
    logic [31:0] above_power;
    logic [31:0] floor_power;
  } acq_result_t;

  // Narrow search asked for by the sequencer after its reacquisitions failed
  typedef struct packed {
    channel_t channel;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [5:0] bin_count;
    logic [LfsrWidth-1:0] xa_taps;
    logic [LfsrWidth-1:0] xa_init;
    logic [LfsrWidth-1:0] xbi_taps;
    logic [LfsrWidth-1:0] xbi_init;
    logic [LfsrWidth-1:0] xbq_taps;
    logic [LfsrWidth-1:0] xbq_init;
    logic [ChipIndexWidth-1:0] code_length;
    logic [ChipIndexWidth-1:0] xa_short_cycle;
  } acq_request_t;

  // Handoff job from the sequencer to the loop engine and its answer
  typedef struct packed {
    channel_t channel;
    task_num_t task_num;
    rx_time_t start_time;
    acq_result_t result;
  } handoff_request_t;

  typedef struct packed {
    channel_t channel;
    task_num_t task_num;
    logic fault;
    rx_time_t start_time;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [ChipIndexWidth-1:0] code_chip;
    logic [PhaseWidth-1:0] code_fraction;
    logic [PhaseWidth-1:0] code_rate;
  } handoff_result_t;

  // L5 reset values
  localparam logic [LfsrWidth-1:0] XaTapsL5 = 13'h1B00;
  localparam logic [LfsrWidth-1:0] XbTapsL5 = 13'h18ED;
  localparam logic [LfsrWidth-1:0] LfsrAllOnes = 13'h1FFF;
  localparam logic [9:0] Nh10L5 = 10'b0000110101;
  localparam logic [19:0] Nh20L5 = 20'b00000100110101001110;
  localparam logic [6:0] ViterbiG1L5 = 7'o171;
  localparam logic [6:0] ViterbiG2L5 = 7'o133;

  // Reset value of every word of a channel page
  function automatic logic [31:0] page_reset_value(page_word_t word);
    case (word)
      PageXaTaps: return 32'(XaTapsL5);
      PageXaInit: return 32'(LfsrAllOnes);
      PageXbiTaps: return 32'(XbTapsL5);
      PageXbiInit: return 32'(LfsrAllOnes);
      PageXbqTaps: return 32'(XbTapsL5);
      PageXbqInit: return 32'(LfsrAllOnes);
      PageCodeLengths: return (32'(XaShortCycle) << XaShortLsb) | 32'(CodeLength);
      PageCorrCtrl: return (32'd2 << NoiseDelayLsb) | (32'd8 << SpacingLsb);
      PageCodeRate: return 32'h8000_0000;
      PageIntegCtrl: return (32'(CombinePilot) << CombineLsb) | (32'd1 << PilotMsLsb) | 32'd1;
      PageLockCtrl: return (32'd8 << FrequencyLockShiftLsb) | (32'd7 << PhaseLockShiftLsb);
      PageLockThresholds: return (32'h3600 << FrequencyLockThresholdLsb) | 32'h1800;
      PageCn0Ctrl: return (32'h1A00 << CodeLockThresholdLsb) | (32'd3 << Cn0ShiftLsb);
      default: return 32'd0;
    endcase
  endfunction

  // Supported interval lengths in ms, rounded down from a data or a pilot length field
  function automatic logic [6:0] data_interval_ms(logic [DataMsWidth-1:0] ms);
    if (ms >= 5'd20) return 7'd20;
    if (ms >= 5'd10) return 7'd10;
    if (ms >= 5'd5) return 7'd5;
    if (ms >= 5'd2) return 7'd2;
    return 7'd1;
  endfunction

  function automatic logic [6:0] pilot_interval_ms(logic [PilotMsWidth-1:0] ms);
    if (ms >= 7'd100) return 7'd100;
    if (ms >= 7'd80) return 7'd80;
    if (ms >= 7'd60) return 7'd60;
    if (ms >= 7'd40) return 7'd40;
    if (ms >= 7'd20) return 7'd20;
    if (ms >= 7'd10) return 7'd10;
    if (ms >= 7'd5) return 7'd5;
    if (ms >= 7'd4) return 7'd4;
    if (ms >= 7'd2) return 7'd2;
    return 7'd1;
  endfunction

  // Position of an epoch in the NH20 period, from its residues modulo 4 and 5
  function automatic logic [4:0] epoch_mod20(epoch_t epoch);
    logic [6:0] nibble_sum;
    logic [4:0] folded;
    logic [2:0] mod5;
    logic [6:0] combined;
    nibble_sum = '0;
    for (int n = 0; n < EpochWidth / 4; n++) begin
      nibble_sum = nibble_sum + 7'(epoch[4*n+:4]);
    end
    folded = 5'(nibble_sum[3:0]) + 5'(nibble_sum[6:4]);
    if (folded >= 5'd20) folded = folded - 5'd20;
    else if (folded >= 5'd15) folded = folded - 5'd15;
    else if (folded >= 5'd10) folded = folded - 5'd10;
    else if (folded >= 5'd5) folded = folded - 5'd5;
    mod5 = 3'(folded);
    combined = 7'd5 * 7'(epoch[1:0]) + 7'd16 * 7'(mod5);
    if (combined >= 7'd60) combined = combined - 7'd60;
    else if (combined >= 7'd40) combined = combined - 7'd40;
    else if (combined >= 7'd20) combined = combined - 7'd20;
    return 5'(combined);
  endfunction

  // Milliseconds from the end of an interval to the next interval start of the given length, with
  // position the NH20 chip of the dump after that end
  function automatic logic [4:0] interval_wait_ms(logic [4:0] position, logic [6:0] length);
    logic [4:0] offset;
    offset = position;
    case (length)
      7'd1: offset = '0;
      7'd2: offset = {4'd0, position[0]};
      7'd4: offset = {3'd0, position[1:0]};
      7'd5: begin
        if (position >= 5'd15) offset = position - 5'd15;
        else if (position >= 5'd10) offset = position - 5'd10;
        else if (position >= 5'd5) offset = position - 5'd5;
      end
      7'd10: begin
        if (position >= 5'd10) offset = position - 5'd10;
      end
      default: ;
    endcase
    if (offset == '0) return '0;
    return (length >= 7'd20 ? 5'd20 : 5'(length)) - offset;
  endfunction

endpackage
