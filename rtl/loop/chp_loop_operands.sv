// Loop job operands

module chp_loop_operands
  import chp_pkg::*;
  import chp_loop_pkg::*;
(
    input logic       clk,
    input job_state_e state,

    // Job and its slot reads
    input logic           next_read_now,
    input packet_t        packet,
    input logic           control_read,
    input logic           dll_enable,
    input logic    [31:0] cfg_read_data,

    // Global parameters and handoff inputs
    input float_t [GlobalCount-1:0] globals,
    input float_t                   handoff_early,
    input float_t                   handoff_late,
    input float_t                   handoff_peak,
    input float_t                   handoff_below,
    input float_t                   handoff_above,
    input float_t                   handoff_carrier,
    input float_t                   handoff_elapsed,
    input float_t                   handoff_half,
    input float_t                   handoff_left,

    // Operands of the instruction at the program counter
    input  operand_t source_a,
    input  operand_t source_b,
    output float_t   special_a,
    output float_t   special_b
);

  localparam int unsigned SmallWidth = 16;
  localparam int unsigned SmallZeroWidth = $clog2(SmallWidth + 2);
  localparam logic [4:0] Nh20Chips = 5'd20;
  localparam int unsigned SpanWidth = 8;

  localparam logic [31:0] CorrCtrlReset = page_reset_value(PageCorrCtrl);

  logic next_read;
  logic [DataMsWidth-1:0] next_data_ms;
  logic [PilotMsWidth-1:0] next_pilot_ms;
  logic [StageCombineWidth-1:0] next_combine;
  logic [6:0] next_length;
  logic [4:0] next_epoch_position;
  logic [4:0] next_position;
  logic [4:0] next_wait;
  logic [SpanWidth-1:0] next_span;
  logic spread;
  logic [SmallWidth-1:0] short_interval;
  logic [SpacingWidth-1:0] current_spacing;

  float_t operand_pll;
  float_t operand_fll;
  float_t operand_dll;
  float_t operand_length;
  float_t operand_spacing;
  float_t operand_history_3;
  float_t operand_history_2;
  float_t operand_history_1;
  float_t operand_lead_2;
  float_t operand_lead_1;
  float_t operand_tail;
  float_t operand_wait;
  float_t operand_span;
  float_t operand_span_length;
  float_t operand_span_keep;

  // Exact conversion of a 16-bit field scaled by a power of two
  function automatic float_t small_to_float(logic signed [SmallWidth-1:0] value,
                                            int unsigned shift);
    logic [SmallWidth:0] magnitude;
    logic [SmallWidth-1:0] normalized;
    logic [SmallZeroWidth-1:0] zeros;
    magnitude = value[SmallWidth-1] ? -{value[SmallWidth-1], value} : {1'b0, value};
    zeros = '0;
    for (int i = 0; i <= SmallWidth; i++) begin
      if (magnitude[i]) begin
        zeros = SmallZeroWidth'(SmallWidth - i);
      end
    end
    normalized = SmallWidth'(magnitude << zeros);
    if (magnitude == '0) begin
      return FloatZero;
    end
    return {
      value[SmallWidth-1],
      ExponentWidth'(ExponentBias + SmallWidth - shift) - ExponentWidth'(zeros),
      normalized,
      (FractionWidth - SmallWidth)'(0)
    };
  endfunction

  // Interval length of a slot, with the stage overrides and the rounding of the integration unit
  function automatic logic [6:0] interval_length(
      logic [DataMsWidth-1:0] data_field, logic [PilotMsWidth-1:0] pilot_field,
      logic [StageCombineWidth-1:0] combine_field, logic [DataMsWidth-1:0] data_override,
      logic [PilotMsWidth-1:0] pilot_override, logic [StageCombineWidth-1:0] combine_override);
    logic [DataMsWidth-1:0] data_ms;
    logic [PilotMsWidth-1:0] pilot_ms;
    logic [StageCombineWidth-1:0] combine;
    data_ms  = data_override != '0 ? data_override : data_field;
    pilot_ms = pilot_override != '0 ? pilot_override : pilot_field;
    combine  = combine_override != '0 ? combine_override : combine_field;
    return combine == 2'(CombinePilot) ? pilot_interval_ms(pilot_ms) : data_interval_ms(data_ms);
  endfunction

  // Binary32 of a supported interval length
  function automatic float_t length_to_float(logic [6:0] length);
    case (length)
      7'd2: return 32'h4000_0000;
      7'd4: return 32'h4080_0000;
      7'd5: return 32'h40A0_0000;
      7'd10: return 32'h4120_0000;
      7'd20: return 32'h41A0_0000;
      7'd40: return 32'h4220_0000;
      7'd60: return 32'h4270_0000;
      7'd80: return 32'h42A0_0000;
      7'd100: return 32'h42C8_0000;
      default: return ConstOne;
    endcase
  endfunction

  // Packet values, constants and global parameters among the operands
  function automatic float_t special_value(operand_t operand);
    case (operand)
      OperandPll: return operand_pll;
      OperandFll: return operand_fll;
      OperandDll: return operand_dll;
      OperandLength: return operand_length;
      OperandLengthNext: return next_read ? length_to_float(next_length) : operand_length;
      OperandWait: return operand_wait;
      OperandSpan: return operand_span;
      OperandSpanLength: return operand_span_length;
      OperandSpanKeep: return operand_span_keep;
      OperandMs: return ConstMs;
      OperandRate: return ConstRate;
      OperandHz: return ConstHz;
      OperandEarlyRe: return clamp_sum(packet.early.re);
      OperandEarlyIm: return clamp_sum(packet.early.im);
      OperandPromptRe: return clamp_sum(packet.prompt.re);
      OperandPromptIm: return clamp_sum(packet.prompt.im);
      OperandLateRe: return clamp_sum(packet.late.re);
      OperandLateIm: return clamp_sum(packet.late.im);
      OperandSpacing: return operand_spacing;
      OperandHistory3: return operand_history_3;
      OperandHistory2: return operand_history_2;
      OperandHistory1: return operand_history_1;
      OperandLead2: return operand_lead_2;
      OperandLead1: return operand_lead_1;
      OperandTail: return operand_tail;
      OperandHalf: return ConstHalf;
      OperandThird: return ConstThird;
      OperandSixth: return ConstSixth;
      OperandEighth: return ConstEighth;
      OperandTwentieth: return ConstTwentieth;
      OperandOne: return ConstOne;
      OperandClockWhite: return ConstClockWhite;
      OperandClockWalk: return ConstClockWalk;
      OperandMinusTwo: return ConstMinusTwo;
      OperandHandoffEarly: return handoff_early;
      OperandHandoffLate: return handoff_late;
      OperandHandoffPeak: return handoff_peak;
      OperandHandoffBelow: return handoff_below;
      OperandHandoffAbove: return handoff_above;
      OperandHandoffCarrier: return handoff_carrier;
      OperandHandoffElapsed: return handoff_elapsed;
      OperandHandoffHalf: return handoff_half;
      OperandHandoffLeft: return handoff_left;
      OperandDopplerGain: return ConstDopplerGain;
      OperandCodeGain: return ConstCodeGain;
      OperandCodeDoppler: return ConstCodeDoppler;
      OperandChipScale: return ConstChipScale;
      OperandCodeRate: return ConstCodeRate;
      OperandHandoffPeriod: return ConstCodeChips;
      default: begin
        if (operand >= OperandGlobalFirst && operand < OperandGlobalFirst + operand_t'(GlobalCount)) begin
          return globals[operand-OperandGlobalFirst];
        end
        return FloatZero;
      end
    endcase
  endfunction

  assign special_a = special_value(source_a);
  assign special_b = special_value(source_b);

  // Spread the PLL's proportional term when the rates stay in force for other than one interval
  assign next_span = SpanWidth'(next_length) + SpanWidth'(next_wait);
  assign spread = next_read && next_span != SpanWidth'(packet.length_ms);

  // Replica weights of the Kalman step in half milliseconds, from the interval length
  assign short_interval = SmallWidth'(packet.length_ms);

  // Next interval from the other slot's words, then the packet operands at decode
  always_ff @(posedge clk) begin
    case (state)
      SeqIdle: begin
        next_read <= next_read_now;
      end
      SeqNextPhase: begin
        next_epoch_position <= epoch_mod20(packet.epoch + 1'b1);
      end
      SeqNextStage: begin
        logic [4:0] phase;
        logic [5:0] position;
        phase = cfg_read_data[NhPhaseLsb+:NhPhaseWidth];
        if (phase >= Nh20Chips) phase = phase - Nh20Chips;
        position = 6'(next_epoch_position) + 6'(phase);
        if (position >= 6'(Nh20Chips)) position = position - 6'(Nh20Chips);
        next_position <= 5'(position);
      end
      SeqNextInteg: begin
        next_data_ms  <= cfg_read_data[StageDataMsLsb+:DataMsWidth];
        next_pilot_ms <= cfg_read_data[StagePilotMsLsb+:PilotMsWidth];
        next_combine  <= cfg_read_data[StageCombineLsb+:StageCombineWidth];
      end
      SeqSpacing: begin
        if (next_read) begin
          next_length <= interval_length(
              cfg_read_data[DataMsLsb+:DataMsWidth],
              cfg_read_data[PilotMsLsb+:PilotMsWidth],
              cfg_read_data[CombineLsb+:StageCombineWidth],
              next_data_ms,
              next_pilot_ms,
              next_combine
          );
        end
      end
      SeqStage: begin
        current_spacing <= control_read ? cfg_read_data[SpacingLsb+:SpacingWidth]
                                        : CorrCtrlReset[SpacingLsb+:SpacingWidth];
        next_wait <= next_read ? interval_wait_ms(next_position, next_length) : '0;
      end
      SeqDecode: begin
        operand_pll <= packet.disc_valid.pll ? small_to_float(
            packet.pll_error, PllErrorShift
        ) : FloatZero;
        operand_fll <= packet.disc_valid.fll ? small_to_float(
            packet.fll_error, FllErrorShift
        ) : FloatZero;
        operand_dll <= packet.disc_valid.dll && dll_enable ? small_to_float(
            packet.dll_error, DllErrorShift
        ) : FloatZero;
        operand_length <= small_to_float(SmallWidth'(packet.length_ms), 0);
        operand_spacing <= small_to_float(SmallWidth'(current_spacing), SpacingFractionBits);
        operand_wait <= small_to_float(SmallWidth'(next_wait), 0);
        operand_span <= spread ? small_to_float(SmallWidth'(next_span), 0) : ConstOne;
        operand_span_length <= spread ? small_to_float(short_interval, 0) : FloatZero;
        operand_span_keep <= spread ? FloatZero : ConstOne;
        if (packet.length_ms < 7'd2) begin
          operand_history_3 <= ConstHalf;
          operand_history_2 <= ConstHalf;
          operand_history_1 <= FloatZero;
          operand_lead_2 <= ConstHalf;
          operand_lead_1 <= ConstOne;
          operand_tail <= FloatZero;
        end else begin
          operand_history_3 <= FloatZero;
          operand_history_2 <= small_to_float(short_interval + SmallWidth'(2), 1);
          operand_history_1 <= small_to_float(short_interval - SmallWidth'(2), 1);
          operand_lead_2 <= FloatZero;
          operand_lead_1 <= small_to_float(short_interval + SmallWidth'(2), 1);
          operand_tail <= small_to_float(short_interval, 1);
        end
      end
      default: ;
    endcase
  end

endmodule
