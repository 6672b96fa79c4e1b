// Loop engine definitions

package chp_loop_pkg;

  // Binary32 fields
  localparam int unsigned FloatWidth = 32;
  localparam int unsigned ExponentWidth = 8;
  localparam int unsigned FractionWidth = 23;
  localparam int unsigned MantissaWidth = FractionWidth + 1;
  localparam int unsigned ExponentBias = 127;
  localparam logic [ExponentWidth-1:0] ExponentMax = '1;

  typedef logic [FloatWidth-1:0] float_t;

  typedef struct packed {
    logic sign;
    logic [ExponentWidth-1:0] exponent;
    logic [FractionWidth-1:0] fraction;
  } binary32_t;

  localparam float_t FloatZero = 32'h0000_0000;
  localparam float_t FloatQuietNan = 32'h7FC0_0000;
  localparam logic [FloatWidth-2:0] FloatInfMagnitude = 31'h7F80_0000;

  // Program constants
  localparam float_t ConstMs = 32'h3A83_126F;
  localparam float_t ConstRate = 32'h4351_EB92;
  localparam float_t ConstHz = 32'h3B9C_18F0;

  // Packet operand scales, as powers of two
  localparam int unsigned PllErrorShift = 16;
  localparam int unsigned FllErrorShift = 16;
  localparam int unsigned DllErrorShift = 15;

  // Per-channel store layouts
  localparam int unsigned StateWords = 32;
  localparam int unsigned StateWordWidth = 5;
  localparam int unsigned SlotWords = 32;
  localparam int unsigned SlotWordWidth = 5;
  localparam int unsigned StoredSlotWords = 20;

  typedef logic [StateWordWidth-1:0] state_word_t;
  typedef logic [SlotWordWidth-1:0] slot_word_t;

  localparam state_word_t StateFrequency = 5'd0;
  localparam state_word_t StateFrequencyRate = 5'd1;
  localparam state_word_t StateCodeBias = 5'd2;
  localparam state_word_t StateKalmanFirst = 5'd3;
  localparam state_word_t StateKalmanLast = 5'd16;

  // Slot word k holds page word 40 + k up to word 53, then the integration control word and the NH
  // phase word in place of the reserved words 54 and 55, the two start rates, the correlator control
  // word and the tracking stage word
  localparam slot_word_t SlotLoopCtrl = 5'd0;
  localparam slot_word_t SlotFllGain1 = 5'd1;
  localparam slot_word_t SlotFllGain2 = 5'd2;
  localparam slot_word_t SlotPllGain1 = 5'd3;
  localparam slot_word_t SlotPllGain2 = 5'd4;
  localparam slot_word_t SlotPllGain3 = 5'd5;
  localparam slot_word_t SlotFllAssistGain = 5'd6;
  localparam slot_word_t SlotDllGain1 = 5'd7;
  localparam slot_word_t SlotCarrierAid = 5'd8;
  localparam slot_word_t SlotFllAssistGain2 = 5'd9;
  localparam slot_word_t SlotDllGain2 = 5'd10;
  localparam slot_word_t SlotIntegCtrl = 5'd14;
  localparam slot_word_t SlotNhPhase = 5'd15;
  localparam slot_word_t SlotCarrierFreq = 5'd16;
  localparam slot_word_t SlotCodeRate = 5'd17;
  localparam slot_word_t SlotCorrCtrl = 5'd18;
  localparam slot_word_t SlotSeqStage = 5'd19;

  // Early-late spacing of the correlator control word is in 1/16 chip
  localparam int unsigned SpacingFractionBits = 4;

  // Stage override kept per slot: valid bit above the loop type
  localparam int unsigned StageOverrideWidth = 4;

  // Microsequencer instructions
  typedef enum logic [3:0] {
    OpEnd = 4'd0,
    OpAdd = 4'd1,
    OpSub = 4'd2,
    OpMul = 4'd3,
    OpRcp = 4'd4,
    OpFloat = 4'd5,
    OpFloatOffset = 4'd6,
    OpFix = 4'd7,
    OpFixOffset = 4'd8,
    OpLoadCfg = 4'd9,
    OpLoadState = 4'd10,
    OpStore = 4'd11,
    OpRates = 4'd12,
    OpMove = 4'd13,
    OpDispatch = 4'd14
  } opcode_e;

  // Operands 0 to 31 are registers, the rest packet values, constants and global parameters
  localparam int unsigned OperandWidth = 7;
  localparam int unsigned RegisterCount = 32;
  localparam int unsigned RegisterWidth = 5;

  typedef logic [OperandWidth-1:0] operand_t;
  typedef logic [RegisterWidth-1:0] register_t;

  localparam operand_t OperandPll = 7'd32;
  localparam operand_t OperandFll = 7'd33;
  localparam operand_t OperandDll = 7'd34;
  localparam operand_t OperandLength = 7'd35;
  localparam operand_t OperandZero = 7'd36;
  localparam operand_t OperandMs = 7'd37;
  localparam operand_t OperandRate = 7'd38;
  localparam operand_t OperandHz = 7'd39;
  localparam operand_t OperandEarlyRe = 7'd40;
  localparam operand_t OperandEarlyIm = 7'd41;
  localparam operand_t OperandPromptRe = 7'd42;
  localparam operand_t OperandPromptIm = 7'd43;
  localparam operand_t OperandLateRe = 7'd44;
  localparam operand_t OperandLateIm = 7'd45;
  localparam operand_t OperandSpacing = 7'd46;
  localparam operand_t OperandHistory3 = 7'd47;
  localparam operand_t OperandHistory2 = 7'd48;
  localparam operand_t OperandHistory1 = 7'd49;
  localparam operand_t OperandLead2 = 7'd50;
  localparam operand_t OperandHalf = 7'd51;
  localparam operand_t OperandThird = 7'd52;
  localparam operand_t OperandSixth = 7'd53;
  localparam operand_t OperandEighth = 7'd54;
  localparam operand_t OperandTwentieth = 7'd55;
  localparam operand_t OperandOne = 7'd56;
  localparam operand_t OperandClockWhite = 7'd57;
  localparam operand_t OperandClockWalk = 7'd58;
  localparam operand_t OperandMinusTwo = 7'd59;
  localparam operand_t OperandTail = 7'd60;
  localparam operand_t OperandLead1 = 7'd61;
  localparam operand_t OperandLengthNext = 7'd62;
  localparam operand_t OperandWait = 7'd63;
  localparam operand_t OperandGlobalFirst = 7'd64;
  localparam operand_t OperandHandoffEarly = 7'd80;
  localparam operand_t OperandHandoffLate = 7'd81;
  localparam operand_t OperandHandoffPeak = 7'd82;
  localparam operand_t OperandHandoffBelow = 7'd83;
  localparam operand_t OperandHandoffAbove = 7'd84;
  localparam operand_t OperandHandoffCarrier = 7'd85;
  localparam operand_t OperandHandoffElapsed = 7'd86;
  localparam operand_t OperandHandoffHalf = 7'd87;
  localparam operand_t OperandDopplerGain = 7'd88;
  localparam operand_t OperandCodeGain = 7'd92;
  localparam operand_t OperandCodeDoppler = 7'd89;
  localparam operand_t OperandChipScale = 7'd90;
  localparam operand_t OperandCodeRate = 7'd91;
  localparam operand_t OperandHandoffLeft = 7'd93;
  localparam operand_t OperandHandoffPeriod = 7'd94;

  // Spread of the PLL's proportional term: lenn + W, len and 0 at a change of length, else 1, 0, 1
  localparam operand_t OperandSpan = 7'd95;
  localparam operand_t OperandSpanLength = 7'd96;
  localparam operand_t OperandSpanKeep = 7'd97;

  // Kalman constants: 1/3, 1/6, 1/20, f_L5^2 / 2 and 2 pi^2 f_L5^2
  localparam float_t ConstHalf = 32'h3F00_0000;
  localparam float_t ConstThird = 32'h3EAA_AAAB;
  localparam float_t ConstSixth = 32'h3E2A_AAAB;
  localparam float_t ConstEighth = 32'h3E00_0000;
  localparam float_t ConstTwentieth = 32'h3D4C_CCCD;
  localparam float_t ConstOne = 32'h3F80_0000;
  localparam float_t ConstClockWhite = 32'h5D19_A8A1;
  localparam float_t ConstClockWalk = 32'h5FBD_919F;
  localparam float_t ConstMinusTwo = 32'hC000_0000;

  // Handoff constants: interpolation gains 934 Hz and 1.25 chip, 1 / (115 * 20.46 MHz), 2^24,
  // 2^32 / (115 * 20.46 MHz) and the code length in chips
  localparam float_t ConstDopplerGain = 32'h4469_8000;
  localparam float_t ConstCodeGain = 32'h3FA0_0000;
  localparam float_t ConstCodeDoppler = 32'h2FE9_A67B;
  localparam float_t ConstChipScale = 32'h4B80_0000;
  localparam float_t ConstCodeRate = 32'h3FE9_A67B;
  localparam float_t ConstCodeChips = 32'h461F_D800;

  // Fraction bits of the handoff code offset
  localparam int unsigned HandoffChipFractionBits = 24;

  // Global Kalman parameters, LoopClockH0 to LoopInitRate
  localparam int unsigned GlobalCount = 9;

  // Global gain sets from LoopGainSet1, each holding page words 41 to 50 in page order
  localparam int unsigned GainSetCount = 3;
  localparam int unsigned GainSetWords = 10;
  localparam int unsigned GainSetStrideWords = 16;
  typedef float_t [GainSetWords-1:0] gain_set_t;

  // Loads name the word in source_a, stores the word in destination and the value in source_a
  typedef struct packed {
    opcode_e   opcode;
    register_t destination;
    operand_t  source_a;
    operand_t  source_b;
  } instruction_t;

  localparam int unsigned ProgramAddressWidth = 10;
  typedef logic [ProgramAddressWidth-1:0] program_address_t;

  // Program entry points in the table. The Kalman programs sit in the upper half.
  localparam program_address_t ProgramFll = 10'd0;
  localparam program_address_t ProgramPll2 = 10'd48;
  localparam program_address_t ProgramPll3 = 10'd96;
  localparam program_address_t ProgramSeed = 10'd144;
  localparam program_address_t ProgramHandoff = 10'd176;
  localparam program_address_t ProgramKalmanEnter = 10'd512;
  localparam program_address_t ProgramKalman = 10'd544;
  localparam program_address_t ProgramKalmanLeave = 10'd846;

  // Registers the loop record reads after every program
  localparam register_t RegFrequencyNext = 5'd26;
  localparam register_t RegRateNext = 5'd27;
  localparam register_t RegBiasNext = 5'd28;
  localparam register_t RegCarrier = 5'd29;
  localparam register_t RegCodeDoppler = 5'd30;

  // Steps of a job in the sequencer
  typedef enum logic [3:0] {
    SeqIdle,
    SeqNextPhase,
    SeqNextStage,
    SeqNextInteg,
    SeqSpacing,
    SeqStage,
    SeqControl,
    SeqDecode,
    SeqRun,
    SeqRecordWait,
    SeqFinish,
    SeqEvent
  } job_state_e;

  // Fewest cycles from one loop record to the next, the record DMA's rate for this source
  localparam int unsigned RecordSpacing = 64;
  localparam int unsigned RecordGapWidth = $clog2(RecordSpacing);

  // Queue entry: a packet, or a seed carrying the switch's channel, generation and task
  localparam int unsigned ArrivalWidth = 16;

  typedef struct packed {
    logic seed;
    logic [ArrivalWidth-1:0] arrival;
    chp_pkg::packet_t packet;
  } job_t;

  // Fixed-latency units deliver their results this many cycles after issue
  localparam int unsigned UnitLatency = 3;

  // Clamp a combined packet sum to the 32-bit integer that the converter takes
  function automatic logic [31:0] clamp_sum(chp_pkg::combined_t value);
    localparam chp_pkg::combined_t Largest = chp_pkg::combined_t'(32'sh7FFF_FFFF);
    localparam chp_pkg::combined_t Smallest = chp_pkg::combined_t'(32'sh8000_0000);
    if (value > Largest) return 32'h7FFF_FFFF;
    if (value < Smallest) return 32'h8000_0000;
    return value[31:0];
  endfunction

endpackage
