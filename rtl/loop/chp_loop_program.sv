// Loop engine program table

module chp_loop_program
  import chp_loop_pkg::*;
(
    input  program_address_t address,
    output instruction_t     instruction
);

  // Register allocation shared by the programs
  localparam register_t RegPeriod = 5'd0;
  localparam register_t RegPeriodInverse = 5'd1;
  localparam register_t RegFrequencyError = 5'd2;
  localparam register_t RegGain1 = 5'd3;
  localparam register_t RegGain2 = 5'd4;
  localparam register_t RegGain3 = 5'd5;
  localparam register_t RegAssist1 = 5'd6;
  localparam register_t RegAssist2 = 5'd7;
  localparam register_t RegDll1 = 5'd8;
  localparam register_t RegDll2 = 5'd9;
  localparam register_t RegAid = 5'd10;
  localparam register_t RegFrequency = 5'd11;
  localparam register_t RegRate = 5'd12;
  localparam register_t RegBias = 5'd13;
  localparam register_t RegTemp1 = 5'd14;
  localparam register_t RegTemp2 = 5'd15;
  localparam register_t RegTemp3 = 5'd16;
  localparam register_t RegTemp4 = 5'd17;
  localparam register_t RegTemp5 = 5'd18;
  localparam register_t RegAidRate = 5'd19;
  localparam register_t RegTemp6 = 5'd20;
  localparam register_t RegTemp7 = 5'd21;
  localparam register_t RegTemp8 = 5'd22;
  localparam register_t RegTemp9 = 5'd23;
  localparam register_t RegCodeSum = 5'd24;
  localparam register_t RegCodeScaled = 5'd25;
  localparam register_t RegSpread = 5'd31;

  function automatic instruction_t make(opcode_e opcode, register_t destination, operand_t source_a,
                                        operand_t source_b);
    return '{opcode: opcode, destination: destination, source_a: source_a, source_b: source_b};
  endfunction

  function automatic operand_t r(register_t register);
    return operand_t'(register);
  endfunction

  function automatic operand_t cfg(slot_word_t word);
    return operand_t'(word);
  endfunction

  function automatic operand_t state(state_word_t word);
    return operand_t'(word);
  endfunction

  function automatic instruction_t store(state_word_t word, operand_t source);
    return make(OpStore, register_t'(word), source, OperandZero);
  endfunction

  instruction_t table_instruction;
  instruction_t kalman_instruction;

  // verilog_format: off
  always_comb begin
    table_instruction = make(OpEnd, '0, OperandZero, OperandZero);
    case (address)
      // FLL, second order
      ProgramFll + 10'd0: table_instruction = make(OpMul, RegPeriod, OperandLength, OperandMs);
      ProgramFll + 10'd1: table_instruction = make(OpLoadCfg, RegGain1, cfg(SlotFllGain1), OperandZero);
      ProgramFll + 10'd2: table_instruction = make(OpLoadCfg, RegGain2, cfg(SlotFllGain2), OperandZero);
      ProgramFll + 10'd3: table_instruction = make(OpRcp, RegPeriodInverse, r(RegPeriod), OperandZero);
      ProgramFll + 10'd4: table_instruction = make(OpLoadCfg, RegDll2, cfg(SlotDllGain2), OperandZero);
      ProgramFll + 10'd5: table_instruction = make(OpLoadCfg, RegDll1, cfg(SlotDllGain1), OperandZero);
      ProgramFll + 10'd6: table_instruction = make(OpLoadCfg, RegAid, cfg(SlotCarrierAid), OperandZero);
      ProgramFll + 10'd7: table_instruction = make(OpLoadState, RegFrequency, state(StateFrequency), OperandZero);
      ProgramFll + 10'd8: table_instruction = make(OpLoadState, RegRate, state(StateFrequencyRate), OperandZero);
      ProgramFll + 10'd9: table_instruction = make(OpLoadState, RegBias, state(StateCodeBias), OperandZero);
      ProgramFll + 10'd10: table_instruction = make(OpMul, RegTemp4, r(RegDll2), OperandDll);
      ProgramFll + 10'd11: table_instruction = make(OpMul, RegTemp5, r(RegDll1), OperandDll);
      ProgramFll + 10'd12: table_instruction = make(OpMul, RegAidRate, r(RegAid), OperandRate);
      ProgramFll + 10'd13: table_instruction = make(OpAdd, RegBiasNext, r(RegBias), r(RegTemp4));
      ProgramFll + 10'd14: table_instruction = make(OpAdd, RegCodeSum, r(RegBiasNext), r(RegTemp5));
      ProgramFll + 10'd15: table_instruction = make(OpMul, RegFrequencyError, OperandFll, r(RegPeriodInverse));
      ProgramFll + 10'd16: table_instruction = make(OpMul, RegCodeScaled, r(RegCodeSum), OperandRate);
      ProgramFll + 10'd17: table_instruction = make(OpMul, RegTemp1, r(RegGain2), r(RegFrequencyError));
      ProgramFll + 10'd18: table_instruction = make(OpMul, RegTemp2, r(RegGain1), r(RegFrequencyError));
      ProgramFll + 10'd19: table_instruction = make(OpAdd, RegRateNext, r(RegRate), r(RegTemp1));
      ProgramFll + 10'd20: table_instruction = make(OpMul, RegTemp3, r(RegPeriod), r(RegRateNext));
      ProgramFll + 10'd21: table_instruction = make(OpAdd, RegTemp6, r(RegFrequency), r(RegTemp3));
      ProgramFll + 10'd22: table_instruction = make(OpAdd, RegFrequencyNext, r(RegTemp6), r(RegTemp2));
      ProgramFll + 10'd23: table_instruction = make(OpMul, RegTemp7, r(RegFrequencyNext), OperandRate);
      ProgramFll + 10'd24: table_instruction = make(OpMul, RegTemp8, r(RegAidRate), r(RegFrequencyNext));
      ProgramFll + 10'd25: table_instruction = make(OpMove, RegCarrier, r(RegFrequencyNext), OperandZero);
      ProgramFll + 10'd26: table_instruction = make(OpFix, RegTemp4, r(RegTemp7), OperandZero);
      ProgramFll + 10'd27: table_instruction = make(OpAdd, RegCodeDoppler, r(RegCodeScaled), r(RegTemp8));
      ProgramFll + 10'd28: table_instruction = make(OpFixOffset, RegTemp5, r(RegCodeDoppler), OperandZero);
      ProgramFll + 10'd29: table_instruction = make(OpRates, '0, r(RegTemp4), r(RegTemp5));
      ProgramFll + 10'd30: table_instruction = store(StateFrequency, r(RegFrequencyNext));
      ProgramFll + 10'd31: table_instruction = store(StateFrequencyRate, r(RegRateNext));
      ProgramFll + 10'd32: table_instruction = store(StateCodeBias, r(RegBiasNext));

      // PLL2 with first-order FLL assist
      ProgramPll2 + 10'd0: table_instruction = make(OpMul, RegPeriod, OperandLength, OperandMs);
      ProgramPll2 + 10'd1: table_instruction = make(OpLoadCfg, RegGain2, cfg(SlotPllGain2), OperandZero);
      ProgramPll2 + 10'd2: table_instruction = make(OpLoadCfg, RegAssist1, cfg(SlotFllAssistGain), OperandZero);
      ProgramPll2 + 10'd3: table_instruction = make(OpMul, RegPeriodInverse, r(RegPeriod), OperandSpan);
      ProgramPll2 + 10'd4: table_instruction = make(OpLoadCfg, RegGain1, cfg(SlotPllGain1), OperandZero);
      ProgramPll2 + 10'd5: table_instruction = make(OpMul, RegFrequencyError, OperandFll, OperandSpan);
      ProgramPll2 + 10'd6: table_instruction = make(OpRcp, RegPeriodInverse, r(RegPeriodInverse), OperandZero);
      ProgramPll2 + 10'd7: table_instruction = make(OpLoadCfg, RegDll2, cfg(SlotDllGain2), OperandZero);
      ProgramPll2 + 10'd8: table_instruction = make(OpLoadCfg, RegDll1, cfg(SlotDllGain1), OperandZero);
      ProgramPll2 + 10'd9: table_instruction = make(OpLoadState, RegFrequency, state(StateFrequency), OperandZero);
      ProgramPll2 + 10'd10: table_instruction = make(OpLoadState, RegBias, state(StateCodeBias), OperandZero);
      ProgramPll2 + 10'd11: table_instruction = make(OpMul, RegTemp1, r(RegGain2), OperandPll);
      ProgramPll2 + 10'd12: table_instruction = make(OpMul, RegTemp3, r(RegGain1), OperandPll);
      ProgramPll2 + 10'd13: table_instruction = make(OpMul, RegSpread, r(RegPeriod), OperandSpanLength);
      ProgramPll2 + 10'd14: table_instruction = make(OpMul, RegTemp4, r(RegDll2), OperandDll);
      ProgramPll2 + 10'd15: table_instruction = make(OpMul, RegTemp5, r(RegDll1), OperandDll);
      ProgramPll2 + 10'd16: table_instruction = make(OpAdd, RegTemp6, r(RegFrequency), r(RegTemp1));
      ProgramPll2 + 10'd17: table_instruction = make(OpAdd, RegBiasNext, r(RegBias), r(RegTemp4));
      ProgramPll2 + 10'd18: table_instruction = make(OpMul, RegFrequencyError, r(RegFrequencyError), r(RegPeriodInverse));
      ProgramPll2 + 10'd19: table_instruction = make(OpMul, RegSpread, r(RegSpread), r(RegPeriodInverse));
      ProgramPll2 + 10'd20: table_instruction = make(OpMul, RegTemp2, r(RegAssist1), r(RegFrequencyError));
      ProgramPll2 + 10'd21: table_instruction = make(OpAdd, RegSpread, OperandSpanKeep, r(RegSpread));
      ProgramPll2 + 10'd22: table_instruction = make(OpAdd, RegFrequencyNext, r(RegTemp6), r(RegTemp2));
      ProgramPll2 + 10'd23: table_instruction = make(OpMul, RegTemp3, r(RegTemp3), r(RegSpread));
      ProgramPll2 + 10'd24: table_instruction = make(OpAdd, RegCarrier, r(RegFrequencyNext), r(RegTemp3));
      ProgramPll2 + 10'd25: table_instruction = make(OpLoadCfg, RegAid, cfg(SlotCarrierAid), OperandZero);
      ProgramPll2 + 10'd26: table_instruction = make(OpLoadState, RegRate, state(StateFrequencyRate), OperandZero);
      ProgramPll2 + 10'd27: table_instruction = make(OpAdd, RegCodeSum, r(RegBiasNext), r(RegTemp5));
      ProgramPll2 + 10'd28: table_instruction = make(OpMul, RegAidRate, r(RegAid), OperandRate);
      ProgramPll2 + 10'd29: table_instruction = make(OpMul, RegCodeScaled, r(RegCodeSum), OperandRate);
      ProgramPll2 + 10'd30: table_instruction = make(OpMul, RegTemp7, r(RegCarrier), OperandRate);
      ProgramPll2 + 10'd31: table_instruction = make(OpMul, RegTemp8, r(RegAidRate), r(RegCarrier));
      ProgramPll2 + 10'd32: table_instruction = make(OpMove, RegRateNext, r(RegRate), OperandZero);
      ProgramPll2 + 10'd33: table_instruction = make(OpFix, RegTemp4, r(RegTemp7), OperandZero);
      ProgramPll2 + 10'd34: table_instruction = make(OpAdd, RegCodeDoppler, r(RegCodeScaled), r(RegTemp8));
      ProgramPll2 + 10'd35: table_instruction = make(OpFixOffset, RegTemp5, r(RegCodeDoppler), OperandZero);
      ProgramPll2 + 10'd36: table_instruction = make(OpRates, '0, r(RegTemp4), r(RegTemp5));
      ProgramPll2 + 10'd37: table_instruction = store(StateFrequency, r(RegFrequencyNext));
      ProgramPll2 + 10'd38: table_instruction = store(StateFrequencyRate, r(RegRateNext));
      ProgramPll2 + 10'd39: table_instruction = store(StateCodeBias, r(RegBiasNext));

      // PLL3 with second-order FLL assist
      ProgramPll3 + 10'd0: table_instruction = make(OpMul, RegPeriod, OperandLength, OperandMs);
      ProgramPll3 + 10'd1: table_instruction = make(OpLoadCfg, RegGain3, cfg(SlotPllGain3), OperandZero);
      ProgramPll3 + 10'd2: table_instruction = make(OpLoadCfg, RegGain2, cfg(SlotPllGain2), OperandZero);
      ProgramPll3 + 10'd3: table_instruction = make(OpMul, RegPeriodInverse, r(RegPeriod), OperandSpan);
      ProgramPll3 + 10'd4: table_instruction = make(OpLoadCfg, RegGain1, cfg(SlotPllGain1), OperandZero);
      ProgramPll3 + 10'd5: table_instruction = make(OpMul, RegFrequencyError, OperandFll, OperandSpan);
      ProgramPll3 + 10'd6: table_instruction = make(OpRcp, RegPeriodInverse, r(RegPeriodInverse), OperandZero);
      ProgramPll3 + 10'd7: table_instruction = make(OpLoadCfg, RegAssist2, cfg(SlotFllAssistGain2), OperandZero);
      ProgramPll3 + 10'd8: table_instruction = make(OpLoadCfg, RegAssist1, cfg(SlotFllAssistGain), OperandZero);
      ProgramPll3 + 10'd9: table_instruction = make(OpLoadState, RegFrequency, state(StateFrequency), OperandZero);
      ProgramPll3 + 10'd10: table_instruction = make(OpLoadState, RegRate, state(StateFrequencyRate), OperandZero);
      ProgramPll3 + 10'd11: table_instruction = make(OpMul, RegSpread, r(RegPeriod), OperandSpanLength);
      ProgramPll3 + 10'd12: table_instruction = make(OpMul, RegTemp1, r(RegGain3), OperandPll);
      ProgramPll3 + 10'd13: table_instruction = make(OpMul, RegTemp2, r(RegGain2), OperandPll);
      ProgramPll3 + 10'd14: table_instruction = make(OpMul, RegTemp3, r(RegGain1), OperandPll);
      ProgramPll3 + 10'd15: table_instruction = make(OpAdd, RegTemp6, r(RegRate), r(RegTemp1));
      ProgramPll3 + 10'd16: table_instruction = make(OpAdd, RegTemp7, r(RegFrequency), r(RegTemp2));
      ProgramPll3 + 10'd17: table_instruction = make(OpLoadCfg, RegDll2, cfg(SlotDllGain2), OperandZero);
      ProgramPll3 + 10'd18: table_instruction = make(OpLoadCfg, RegDll1, cfg(SlotDllGain1), OperandZero);
      ProgramPll3 + 10'd19: table_instruction = make(OpLoadCfg, RegAid, cfg(SlotCarrierAid), OperandZero);
      ProgramPll3 + 10'd20: table_instruction = make(OpLoadState, RegBias, state(StateCodeBias), OperandZero);
      ProgramPll3 + 10'd21: table_instruction = make(OpMul, RegFrequencyError, r(RegFrequencyError), r(RegPeriodInverse));
      ProgramPll3 + 10'd22: table_instruction = make(OpMul, RegSpread, r(RegSpread), r(RegPeriodInverse));
      ProgramPll3 + 10'd23: table_instruction = make(OpMul, RegTemp4, r(RegDll2), OperandDll);
      ProgramPll3 + 10'd24: table_instruction = make(OpMul, RegTemp8, r(RegAssist2), r(RegFrequencyError));
      ProgramPll3 + 10'd25: table_instruction = make(OpMul, RegTemp9, r(RegAssist1), r(RegFrequencyError));
      ProgramPll3 + 10'd26: table_instruction = make(OpMul, RegTemp5, r(RegDll1), OperandDll);
      ProgramPll3 + 10'd27: table_instruction = make(OpAdd, RegRateNext, r(RegTemp6), r(RegTemp8));
      ProgramPll3 + 10'd28: table_instruction = make(OpAdd, RegSpread, OperandSpanKeep, r(RegSpread));
      ProgramPll3 + 10'd29: table_instruction = make(OpAdd, RegTemp6, r(RegTemp7), r(RegTemp9));
      ProgramPll3 + 10'd30: table_instruction = make(OpMul, RegTemp1, r(RegPeriod), r(RegRateNext));
      ProgramPll3 + 10'd31: table_instruction = make(OpMul, RegTemp3, r(RegTemp3), r(RegSpread));
      ProgramPll3 + 10'd32: table_instruction = make(OpAdd, RegBiasNext, r(RegBias), r(RegTemp4));
      ProgramPll3 + 10'd33: table_instruction = make(OpAdd, RegFrequencyNext, r(RegTemp6), r(RegTemp1));
      ProgramPll3 + 10'd34: table_instruction = make(OpMul, RegAidRate, r(RegAid), OperandRate);
      ProgramPll3 + 10'd35: table_instruction = make(OpAdd, RegCodeSum, r(RegBiasNext), r(RegTemp5));
      ProgramPll3 + 10'd36: table_instruction = make(OpAdd, RegCarrier, r(RegFrequencyNext), r(RegTemp3));
      ProgramPll3 + 10'd37: table_instruction = make(OpMul, RegCodeScaled, r(RegCodeSum), OperandRate);
      ProgramPll3 + 10'd38: table_instruction = make(OpMul, RegTemp2, r(RegCarrier), OperandRate);
      ProgramPll3 + 10'd39: table_instruction = make(OpMul, RegTemp3, r(RegAidRate), r(RegCarrier));
      ProgramPll3 + 10'd40: table_instruction = make(OpFix, RegTemp4, r(RegTemp2), OperandZero);
      ProgramPll3 + 10'd41: table_instruction = make(OpAdd, RegCodeDoppler, r(RegCodeScaled), r(RegTemp3));
      ProgramPll3 + 10'd42: table_instruction = make(OpFixOffset, RegTemp5, r(RegCodeDoppler), OperandZero);
      ProgramPll3 + 10'd43: table_instruction = make(OpRates, '0, r(RegTemp4), r(RegTemp5));
      ProgramPll3 + 10'd44: table_instruction = store(StateFrequency, r(RegFrequencyNext));
      ProgramPll3 + 10'd45: table_instruction = store(StateFrequencyRate, r(RegRateNext));
      ProgramPll3 + 10'd46: table_instruction = store(StateCodeBias, r(RegBiasNext));

      // Seed at every start
      ProgramSeed + 10'd0: table_instruction = make(OpLoadCfg, RegGain1, cfg(SlotCarrierFreq), OperandZero);
      ProgramSeed + 10'd1: table_instruction = make(OpLoadCfg, RegGain2, cfg(SlotCodeRate), OperandZero);
      ProgramSeed + 10'd2: table_instruction = make(OpLoadCfg, RegAid, cfg(SlotCarrierAid), OperandZero);
      ProgramSeed + 10'd3: table_instruction = make(OpFloat, RegTemp1, r(RegGain1), OperandZero);
      ProgramSeed + 10'd4: table_instruction = make(OpFloatOffset, RegTemp2, r(RegGain2), OperandZero);
      ProgramSeed + 10'd5: table_instruction = make(OpMul, RegFrequencyNext, r(RegTemp1), OperandHz);
      ProgramSeed + 10'd6: table_instruction = make(OpMul, RegTemp3, r(RegTemp2), OperandHz);
      ProgramSeed + 10'd7: table_instruction = make(OpMul, RegTemp4, r(RegAid), r(RegFrequencyNext));
      ProgramSeed + 10'd8: table_instruction = make(OpSub, RegBiasNext, r(RegTemp3), r(RegTemp4));
      ProgramSeed + 10'd9: table_instruction = store(StateFrequency, r(RegFrequencyNext));
      ProgramSeed + 10'd10: table_instruction = store(StateFrequencyRate, OperandZero);
      ProgramSeed + 10'd11: table_instruction = store(StateCodeBias, r(RegBiasNext));
      ProgramSeed + 10'd12: table_instruction = store(StateKalmanFirst + 5'd0, OperandZero);
      ProgramSeed + 10'd13: table_instruction = store(StateKalmanFirst + 5'd1, OperandZero);
      ProgramSeed + 10'd14: table_instruction = store(StateKalmanFirst + 5'd2, OperandZero);
      ProgramSeed + 10'd15: table_instruction = store(StateKalmanFirst + 5'd3, OperandZero);
      ProgramSeed + 10'd16: table_instruction = store(StateKalmanFirst + 5'd4, OperandZero);
      ProgramSeed + 10'd17: table_instruction = store(StateKalmanFirst + 5'd5, OperandZero);
      ProgramSeed + 10'd18: table_instruction = store(StateKalmanFirst + 5'd6, OperandZero);
      ProgramSeed + 10'd19: table_instruction = store(StateKalmanFirst + 5'd7, OperandZero);
      ProgramSeed + 10'd20: table_instruction = store(StateKalmanFirst + 5'd8, OperandZero);
      ProgramSeed + 10'd21: table_instruction = store(StateKalmanFirst + 5'd9, OperandZero);
      ProgramSeed + 10'd22: table_instruction = store(StateKalmanFirst + 5'd10, OperandZero);
      ProgramSeed + 10'd23: table_instruction = store(StateKalmanFirst + 5'd11, OperandZero);
      ProgramSeed + 10'd24: table_instruction = store(StateKalmanFirst + 5'd12, OperandZero);
      ProgramSeed + 10'd25: table_instruction = store(StateKalmanLast, OperandZero);
      // Handoff from an acquisition result
      ProgramHandoff + 10'd0: table_instruction = make(OpFloat, RegTemp1, OperandHandoffEarly, OperandZero);
      ProgramHandoff + 10'd1: table_instruction = make(OpFloat, RegTemp2, OperandHandoffLate, OperandZero);
      ProgramHandoff + 10'd2: table_instruction = make(OpFloat, RegTemp3, OperandHandoffPeak, OperandZero);
      ProgramHandoff + 10'd3: table_instruction = make(OpFloat, RegTemp4, OperandHandoffBelow, OperandZero);
      ProgramHandoff + 10'd4: table_instruction = make(OpFloat, RegTemp5, OperandHandoffAbove, OperandZero);
      ProgramHandoff + 10'd5: table_instruction = make(OpFloat, RegGain1, OperandHandoffCarrier, OperandZero);
      ProgramHandoff + 10'd6: table_instruction = make(OpFloat, RegPeriod, OperandHandoffElapsed, OperandZero);
      ProgramHandoff + 10'd7: table_instruction = make(OpAdd, RegTemp6, r(RegTemp1), r(RegTemp2));
      ProgramHandoff + 10'd8: table_instruction = make(OpAdd, RegTemp8, r(RegTemp4), r(RegTemp5));
      ProgramHandoff + 10'd9: table_instruction = make(OpSub, RegGain2, r(RegTemp2), r(RegTemp1));
      ProgramHandoff + 10'd10: table_instruction = make(OpSub, RegGain3, r(RegTemp5), r(RegTemp4));
      ProgramHandoff + 10'd11: table_instruction = make(OpAdd, RegTemp6, r(RegTemp6), r(RegTemp3));
      ProgramHandoff + 10'd12: table_instruction = make(OpAdd, RegTemp8, r(RegTemp8), r(RegTemp3));
      ProgramHandoff + 10'd13: table_instruction = make(OpAdd, RegTemp6, r(RegTemp6), OperandOne);
      ProgramHandoff + 10'd14: table_instruction = make(OpAdd, RegTemp8, r(RegTemp8), OperandOne);
      ProgramHandoff + 10'd15: table_instruction = make(OpRcp, RegAssist1, r(RegTemp6), OperandZero);
      ProgramHandoff + 10'd16: table_instruction = make(OpRcp, RegAssist2, r(RegTemp8), OperandZero);
      ProgramHandoff + 10'd17: table_instruction = make(OpMul, RegTemp9, r(RegGain1), OperandHz);
      ProgramHandoff + 10'd18: table_instruction = make(OpMul, RegDll1, r(RegGain2), r(RegAssist1));
      ProgramHandoff + 10'd19: table_instruction = make(OpMul, RegDll2, r(RegGain3), r(RegAssist2));
      ProgramHandoff + 10'd20: table_instruction = make(OpMul, RegDll1, r(RegDll1), OperandCodeGain);
      ProgramHandoff + 10'd21: table_instruction = make(OpMul, RegDll2, r(RegDll2), OperandDopplerGain);
      ProgramHandoff + 10'd22: table_instruction = make(OpAdd, RegCarrier, r(RegTemp9), r(RegDll2));
      ProgramHandoff + 10'd23: table_instruction = make(OpMul, RegAid, r(RegCarrier), OperandCodeDoppler);
      ProgramHandoff + 10'd24: table_instruction = make(OpMul, RegTemp1, r(RegCarrier), OperandRate);
      ProgramHandoff + 10'd25: table_instruction = make(OpMul, RegTemp2, r(RegCarrier), OperandCodeRate);
      ProgramHandoff + 10'd26: table_instruction = make(OpMul, RegAid, r(RegPeriod), r(RegAid));
      ProgramHandoff + 10'd27: table_instruction = make(OpFix, RegTemp1, r(RegTemp1), OperandZero);
      ProgramHandoff + 10'd28: table_instruction = make(OpFixOffset, RegTemp2, r(RegTemp2), OperandZero);
      ProgramHandoff + 10'd29: table_instruction = make(OpAdd, RegAid, r(RegAid), r(RegDll1));
      ProgramHandoff + 10'd30: table_instruction = make(OpAdd, RegAid, r(RegAid), OperandHandoffHalf);
      ProgramHandoff + 10'd31: table_instruction = make(OpMul, RegAid, r(RegAid), OperandChipScale);
      ProgramHandoff + 10'd32: table_instruction = make(OpFix, RegCodeSum, r(RegAid), OperandZero);
      ProgramHandoff + 10'd33: table_instruction = make(OpMul, RegTemp3, r(RegCarrier), OperandCodeDoppler);
      ProgramHandoff + 10'd34: table_instruction = make(OpFloat, RegTemp6, OperandHandoffLeft, OperandZero);
      ProgramHandoff + 10'd35: table_instruction = make(OpAdd, RegTemp4, r(RegTemp3), r(RegTemp3));
      ProgramHandoff + 10'd36: table_instruction = make(OpMul, RegTemp6, r(RegTemp6), OperandChipScale);
      ProgramHandoff + 10'd37: table_instruction = make(OpAdd, RegTemp5, r(RegTemp4), OperandOne);
      ProgramHandoff + 10'd38: table_instruction = make(OpAdd, RegTemp4, r(RegTemp4), r(RegTemp4));
      ProgramHandoff + 10'd39: table_instruction = make(OpRcp, RegTemp5, r(RegTemp5), OperandZero);
      ProgramHandoff + 10'd40: table_instruction = make(OpSub, RegTemp6, r(RegTemp6), r(RegAid));
      ProgramHandoff + 10'd41: table_instruction = make(OpMul, RegTemp4, r(RegTemp4), r(RegTemp5));
      ProgramHandoff + 10'd42: table_instruction = make(OpMul, RegTemp6, r(RegTemp6), r(RegTemp4));
      ProgramHandoff + 10'd43: table_instruction = make(OpMul, RegTemp4, r(RegTemp4), OperandHandoffPeriod);
      ProgramHandoff + 10'd44: table_instruction = make(OpFix, RegTemp6, r(RegTemp6), OperandZero);
      ProgramHandoff + 10'd45: table_instruction = make(OpMul, RegTemp4, r(RegTemp4), OperandChipScale);
      ProgramHandoff + 10'd46: table_instruction = make(OpFix, RegTemp4, r(RegTemp4), OperandZero);
      ProgramHandoff + 10'd47: table_instruction = make(OpRates, '0, r(RegTemp1), r(RegTemp2));
      ProgramHandoff + 10'd48: table_instruction = make(OpRates, '0, r(RegCodeSum), r(RegTemp6));
      ProgramHandoff + 10'd49: table_instruction = make(OpRates, '0, r(RegTemp4), r(RegTemp4));
      default: ;
    endcase
  end
  // verilog_format: on

  chp_loop_kalman_program kalman_table (
      .address(address[ProgramAddressWidth-2:0]),
      .instruction(kalman_instruction)
  );

  assign instruction = address[ProgramAddressWidth-1] ? kalman_instruction : table_instruction;

endmodule
