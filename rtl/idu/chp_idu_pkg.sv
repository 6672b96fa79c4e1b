// Integration and discriminator unit types

package chp_idu_pkg;
  import chp_pkg::*;

  // Datapath widths
  localparam int unsigned WipedWidth = AccWidth + 1;
  localparam int unsigned SegmentWidth = AccWidth + 5;
  localparam int unsigned PowerWidth = 2 * WipedWidth + 4;
  localparam int unsigned SquareWidth = 2 * WipedWidth;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned FilterWidth = 18;
  localparam int unsigned NormalWidth = 24;
  localparam int unsigned NormalBits = 20;
  localparam int unsigned OperandWidth = 50;
  localparam int unsigned RatioWidth = 18;
  localparam int unsigned LogWidth = 16;
  localparam int unsigned PeriodWidth = 3;
  localparam int unsigned NhPeriod = 20;
  localparam int unsigned SymbolMs = 10;
  localparam int unsigned LongLengthMs = 20;
  localparam int unsigned SymbolLimit = 127;
  localparam int unsigned PacketDepth = 4;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned SymbolDepth = 4;
  localparam int unsigned GridWidth = 15;
  localparam int unsigned RecordEpochWidth = 16;
  localparam int unsigned RecordNoiseWidth = 16;
  localparam int unsigned Nh20InputShift = 12;
  localparam int unsigned Nh20InputWidth = AccWidth - Nh20InputShift;
  localparam int unsigned Nh20SumWidth = Nh20InputWidth + 5;
  localparam int unsigned Nh20PowerWidth = Nh20SumWidth + 4;
  localparam int unsigned Nh20EnergyWidth = Nh20PowerWidth;
  localparam int unsigned IntervalMsWidth = 7;
  localparam int unsigned MinLockShift = 3;
  localparam int unsigned Nh20ThresholdWidth = 8;
  localparam int unsigned Nh20PeriodsWidth = 4;
  localparam int unsigned Nh20ThresholdReset = 152;
  localparam int unsigned Nh20PeriodsReset = 4;

  // Fixed-point constants of doc/tracking.rst
  localparam int unsigned Cn0Offset = 7680;
  localparam int unsigned Cn0Scale = 3083;
  localparam int unsigned Cn0ScaleShift = 12;
  localparam int unsigned DotScale = 20861;
  localparam int unsigned DotScaleShift = 16;
  localparam int unsigned NbpShift = AccWidth - 20;
  localparam int unsigned WbpShift = 2 * NbpShift;
  localparam int unsigned PowerOperandWidth = SegmentWidth - NbpShift;
  localparam int unsigned NpDivisorShift = 4;
  localparam int unsigned MuOne = 2048;
  localparam int unsigned MuBlock = 20480;
  localparam int unsigned FrequencyFilterStart = 16384;

  // Noise-only mean of the folded coarse-mode ratio, and the gain that maps it to MuOne
  localparam int unsigned MuCoarse = 7915;
  localparam int unsigned MuCoarseGain = 1502;
  localparam int unsigned MuCoarseShift = 10;

  typedef logic signed [WipedWidth-1:0] wiped_t;
  typedef logic signed [SegmentWidth-1:0] segment_t;
  typedef logic signed [NormalWidth-1:0] normal_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [FilterWidth-1:0] filter_t;
  typedef logic signed [AngleWidth-1:0] angle_t;
  typedef logic signed [RatioWidth-1:0] ratio_t;

  typedef struct packed {
    segment_t re;
    segment_t im;
  } segment_sum_t;

  typedef struct packed {
    wiped_t re;
    wiped_t im;
  } wiped_sum_t;

  // Early, prompt and late sums of a dump without its noise tap
  typedef struct packed {
    cacc_t data_early;
    cacc_t data_prompt;
    cacc_t data_late;
    cacc_t pilot_early;
    cacc_t pilot_prompt;
    cacc_t pilot_late;
  } taps_t;

  typedef struct packed {
    normal_t re;
    normal_t im;
  } normal_sum_t;

  // One configuration slot of a channel
  typedef struct packed {
    logic [DataMsWidth-1:0] data_ms;
    logic [PilotMsWidth-1:0] pilot_ms;
    logic [1:0] combine;
    logic pll_dot;
    logic fll_two_quadrant;
    logic dump_record;
    logic [LockShiftWidth-1:0] phase_lock_shift;
    logic [LockShiftWidth-1:0] frequency_lock_shift;
    logic signed [15:0] phase_lock_threshold;
    logic [15:0] frequency_lock_threshold;
    logic [LockShiftWidth-1:0] cn0_shift;
    logic [Cn0Width-1:0] code_lock_threshold;
    logic [NhPhaseWidth-1:0] nh_phase;
    logic [SymbolShiftWidth-1:0] symbol_shift;
    logic [StageWidth-1:0] stage;
    logic nh_known;
    logic [DataMsWidth-1:0] data_ms_override;
    logic [PilotMsWidth-1:0] pilot_ms_override;
    logic [StageCombineWidth-1:0] combine_override;
    logic restart;
  } slot_t;

  // Integration state of a channel, held in SRAM
  typedef struct packed {
    generation_t generation;
    task_num_t task_num;
    logic running;
    logic after_end;
    logic fll_ready;
    logic [PeriodWidth-1:0] periods;
    logic block_running;
    combined_sum_t early;
    combined_sum_t prompt;
    combined_sum_t late;
    segment_sum_t segment_early;
    segment_sum_t segment_prompt;
    segment_sum_t segment_late;
    segment_sum_t block_sum;
    logic [PowerWidth-1:0] block_power;
    logic symbol_running;
    logic symbol_first;
    segment_t symbol_sum;
    logic [GridWidth-1:0] grid;
    logic search_running;
    logic [Nh20PeriodsWidth-1:0] search_periods;
    logic [Nh20EnergyWidth-1:0] search_energy;
  } accum_t;

  // Tracking state of a channel, held in SRAM
  typedef struct packed {
    angle_t theta_prev;
    filter_t phase_filter;
    filter_t frequency_filter;
    filter_t mu;
    logic mu_valid;
    logic [Cn0Width-1:0] cn0;
    lock_flags_t locks;
  } track_t;

  // Work handed from the integration stage to the discriminator stage
  typedef struct packed {
    channel_t channel;
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    rx_time_t sample_time;
    logic slave;
    logic fresh;
    logic interval_end;
    logic fll_valid;
    logic [IntervalMsWidth-1:0] length_ms;
    logic block_end;
    combined_sum_t early;
    combined_sum_t prompt;
    combined_sum_t late;
    segment_sum_t block_sum;
    logic [PowerWidth-1:0] block_power;
    logic pll_dot;
    logic fll_two_quadrant;
    logic coarse;
    logic [LockShiftWidth-1:0] phase_lock_shift;
    logic [LockShiftWidth-1:0] frequency_lock_shift;
    logic signed [15:0] phase_lock_threshold;
    logic [15:0] frequency_lock_threshold;
    logic [LockShiftWidth-1:0] cn0_shift;
    logic [Cn0Width-1:0] code_lock_threshold;
  } job_t;

  // Schedule of a discriminator job, in cycles after its start. Jobs start at least 32 cycles apart
  // and every shared resource is used at offsets less than 32 cycles apart, so two jobs never meet on
  // one. A CORDIC operation enters the ring again 8 cycles after its issue, so no two issues are 8
  // cycles apart, and all seven lie within 24 cycles, which keeps those of two jobs over 8 apart.
  localparam int unsigned AtNormalizeShift = 1;
  localparam int unsigned AtNormalizeApply = 2;
  localparam int unsigned AtNbpRe = 0;
  localparam int unsigned AtNbpIm = 1;
  localparam int unsigned AtNbpSum = 4;
  localparam int unsigned AtIssuePrompt = 3;
  localparam int unsigned AtIssueEarly = 4;
  localparam int unsigned AtIssueLate = 5;
  localparam int unsigned AtIssueNp = 6;
  localparam int unsigned AtPowerOperands = 8;
  localparam int unsigned AtIssuePhase = 9;
  localparam int unsigned AtIssueDot = 10;
  localparam int unsigned MultiplyLatency = 2;
  localparam int unsigned OperationLatency = 20;
  localparam int unsigned AtDllOperands = AtIssueLate + OperationLatency;
  localparam int unsigned AtIssueDll = AtDllOperands + 1;
  localparam int unsigned AtFrequency = AtIssueEarly + OperationLatency;
  localparam int unsigned AtPair = AtIssueLate + OperationLatency;
  localparam int unsigned AtFrequencyFilter = AtPair;
  localparam int unsigned AtMuInput = AtIssueNp + OperationLatency + 1;
  localparam int unsigned AtMu = AtMuInput + 1;
  localparam int unsigned AtCn0Operands = AtMu + 1;
  localparam int unsigned AtLogarithm = AtCn0Operands + 1;
  localparam int unsigned AtPhaseFilter = AtIssuePhase + OperationLatency + 1;
  localparam int unsigned AtScaleCn0 = AtLogarithm + 1;
  localparam int unsigned AtScaleDot = AtScaleCn0 + 1;
  localparam int unsigned AtCn0 = AtScaleCn0 + MultiplyLatency;
  localparam int unsigned AtDot = AtScaleDot + MultiplyLatency;
  localparam int unsigned AtFinish = AtIssueDll + OperationLatency + 1;

  // Discriminator outputs
  localparam int unsigned LongWidth = 34;

  function automatic disc_t saturate16(logic signed [LongWidth-1:0] value);
    if (value > LongWidth'(32767)) return 16'sd32767;
    if (value < -LongWidth'(32768)) return -16'sd32768;
    return DiscWidth'(value);
  endfunction

  // Wipe, position and length helpers of the integration window
  function automatic wiped_t wipe(acc_t value, logic negate);
    return negate ? -WipedWidth'(value) : WipedWidth'(value);
  endfunction

  function automatic combined_t add_pilot(combined_t sum, logic clear, logic enable, wiped_t value);
    combined_t base;
    base = clear ? '0 : sum;
    return enable ? base + CombinedWidth'(value) : base;
  endfunction

  function automatic segment_t add_segment(segment_t sum, logic clear, wiped_t value);
    return (clear ? '0 : sum) + SegmentWidth'(value);
  endfunction

  function automatic combined_t add_symbol(combined_t sum, logic enable, logic negate,
                                           segment_t value);
    if (!enable) return sum;
    if (negate) return sum - CombinedWidth'(value);
    return sum + CombinedWidth'(value);
  endfunction

  function automatic logic signed [SoftSymbolWidth-1:0] soft_value(
      segment_t sum, logic [SymbolShiftWidth-1:0] shift);
    localparam segment_t Limit = segment_t'(SymbolLimit);
    segment_t scaled;
    scaled = sum >>> shift;
    if (scaled > Limit) return SoftSymbolWidth'(Limit);
    if (scaled < -Limit) return SoftSymbolWidth'(-Limit);
    return SoftSymbolWidth'(scaled);
  endfunction

  // Decode one page word into a slot
  function automatic slot_t slot_write(slot_t slot, page_word_t word, logic [31:0] data);
    slot_t updated;
    updated = slot;
    case (word)
      PageIntegCtrl: begin
        updated.data_ms = data[DataMsLsb+:DataMsWidth];
        updated.pilot_ms = data[PilotMsLsb+:PilotMsWidth];
        updated.combine = data[CombineLsb+:2];
        updated.pll_dot = data[PllDiscLsb+:2] == 2'd1;
        updated.fll_two_quadrant = data[FllDiscLsb+:2] == 2'd1;
        updated.dump_record = data[DumpRecordBit];
        updated.symbol_shift = data[SymbolShiftLsb+:SymbolShiftWidth];
      end
      PageLockCtrl: begin
        updated.phase_lock_shift = data[PhaseLockShiftLsb+:LockShiftWidth];
        updated.frequency_lock_shift = data[FrequencyLockShiftLsb+:LockShiftWidth];
      end
      PageLockThresholds: begin
        updated.phase_lock_threshold = data[PhaseLockThresholdLsb+:16];
        updated.frequency_lock_threshold = data[FrequencyLockThresholdLsb+:16];
      end
      PageCn0Ctrl: begin
        updated.cn0_shift = data[Cn0ShiftLsb+:LockShiftWidth];
        updated.code_lock_threshold = data[CodeLockThresholdLsb+:Cn0Width];
      end
      PageSeqStage: begin
        updated.stage = data[StageLsb+:StageWidth];
        updated.nh_known = data[NhKnownBit];
        updated.data_ms_override = data[StageDataMsLsb+:DataMsWidth];
        updated.pilot_ms_override = data[StagePilotMsLsb+:PilotMsWidth];
        updated.combine_override = data[StageCombineLsb+:StageCombineWidth];
      end
      PageSeqNhPhase: begin
        updated.nh_phase = data[NhPhaseLsb+:NhPhaseWidth];
      end
      default: ;
    endcase
    // Sequencer words restart integration only when they move the grid, which the unit checks per dump
    if (word <= GroupIntegLast) begin
      updated.restart = 1'b1;
    end
    return updated;
  endfunction

  // Slot contents after reset
  function automatic slot_t slot_reset();
    slot_t slot;
    slot = '0;
    slot = slot_write(slot, PageIntegCtrl, page_reset_value(PageIntegCtrl));
    slot = slot_write(slot, PageLockCtrl, page_reset_value(PageLockCtrl));
    slot = slot_write(slot, PageLockThresholds, page_reset_value(PageLockThresholds));
    slot = slot_write(slot, PageCn0Ctrl, page_reset_value(PageCn0Ctrl));
    slot = slot_write(slot, PageSeqNhPhase, page_reset_value(PageSeqNhPhase));
    slot = slot_write(slot, PageSeqStage, page_reset_value(PageSeqStage));
    slot.restart = 1'b0;
    return slot;
  endfunction

  // Base-2 logarithm with ten fractional bits
  localparam int unsigned LogFraction = 10;
  localparam int unsigned LogIndexBits = 6;
  localparam logic [LogFraction-1:0] LogTable[64] = '{
      10'd0,
      10'd23,
      10'd45,
      10'd68,
      10'd90,
      10'd111,
      10'd132,
      10'd153,
      10'd174,
      10'd194,
      10'd214,
      10'd234,
      10'd254,
      10'd273,
      10'd292,
      10'd311,
      10'd330,
      10'd348,
      10'd366,
      10'd384,
      10'd402,
      10'd419,
      10'd436,
      10'd454,
      10'd470,
      10'd487,
      10'd504,
      10'd520,
      10'd536,
      10'd552,
      10'd568,
      10'd584,
      10'd599,
      10'd614,
      10'd629,
      10'd644,
      10'd659,
      10'd674,
      10'd689,
      10'd703,
      10'd717,
      10'd731,
      10'd745,
      10'd759,
      10'd773,
      10'd787,
      10'd800,
      10'd813,
      10'd827,
      10'd840,
      10'd853,
      10'd866,
      10'd879,
      10'd891,
      10'd904,
      10'd916,
      10'd929,
      10'd941,
      10'd953,
      10'd965,
      10'd977,
      10'd989,
      10'd1001,
      10'd1012
  };

  // Lock detector and C/N0 helpers
  function automatic filter_t smooth(filter_t state, filter_t sample,
                                     logic [LockShiftWidth-1:0] shift);
    logic signed [FilterWidth+1:0] difference;
    difference = (FilterWidth + 2)'(sample) - (FilterWidth + 2)'(state);
    return state + FilterWidth'(difference >>> shift);
  endfunction

  // Shorten a lock smoothing shift by the position of the leading one of the interval length, so
  // that the detector's time constant stays near 2^shift ms at every length. Stop at the smallest
  // shift, so that a detector still smooths a few intervals and one interval never sets a flag.
  function automatic logic [LockShiftWidth-1:0] interval_shift(
      logic [LockShiftWidth-1:0] shift, logic [IntervalMsWidth-1:0] length_ms);
    logic [LockShiftWidth-1:0] length_class;
    logic [LockShiftWidth-1:0] smallest;
    length_class = '0;
    for (int unsigned i = 1; i < IntervalMsWidth; i++) begin
      if (length_ms[i]) length_class = LockShiftWidth'(i);
    end
    smallest = (shift < LockShiftWidth'(MinLockShift)) ? shift : LockShiftWidth'(MinLockShift);
    return (shift > length_class + smallest) ? shift - length_class : smallest;
  endfunction

  // Base-2 logarithm of a positive value, ten fractional bits
  function automatic logic [LogWidth-1:0] log2_fixed(logic [FilterWidth-1:0] value);
    logic [4:0] exponent;
    logic [FilterWidth-1:0] aligned;
    logic [LogIndexBits-1:0] index;
    exponent = '0;
    for (int unsigned i = 0; i < FilterWidth; i++) begin
      if (value[i]) exponent = 5'(i);
    end
    aligned = value << (5'(FilterWidth - 1) - exponent);
    index   = LogIndexBits'(aligned >> (FilterWidth - 1 - LogIndexBits));
    return (LogWidth'(exponent) << LogFraction) + LogWidth'(LogTable[index]);
  endfunction

endpackage
