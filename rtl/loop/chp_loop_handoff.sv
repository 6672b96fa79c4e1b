// Loop engine handoff integer stages

module chp_loop_handoff
  import chp_pkg::*;
  import chp_loop_pkg::*;
(
    input logic clk,
    input logic rst,

    chp_stream_if.sink   requests,
    chp_stream_if.source results,

    output logic   job_valid,
    input  logic   job_start,
    output float_t operand_early,
    output float_t operand_late,
    output float_t operand_peak,
    output float_t operand_below,
    output float_t operand_above,
    output float_t operand_carrier,
    output float_t operand_elapsed,
    output float_t operand_half,
    output float_t operand_left,

    input logic   capture_valid,
    input float_t capture_a,
    input float_t capture_b,
    input logic   finish_valid,
    input logic   finish_fault
);

  localparam int unsigned ElapsedWidth = 24;
  localparam int unsigned HighTimeWidth = TimeWidth - ElapsedWidth;
  localparam int unsigned ReduceSteps = 11;
  localparam int unsigned ChipWidth = ChipIndexWidth + 1;
  localparam int unsigned LeftWidth = ChipWidth + HandoffChipFractionBits + 3;
  localparam int unsigned LeftChipWidth = LeftWidth - HandoffChipFractionBits;
  localparam int unsigned OffsetWidth = 33;
  localparam int unsigned AdvanceWidth = 16;
  localparam logic signed [LeftChipWidth-1:0] PeriodChips = LeftChipWidth'(CodeLength);
  localparam logic [ElapsedWidth-1:0] SamplesPerPeriod = ElapsedWidth'(2 * CodeLength);

  typedef enum logic [2:0] {
    HandoffIdle,
    HandoffReduce,
    HandoffWait,
    HandoffRun,
    HandoffCombine,
    HandoffEpoch,
    HandoffAdvance,
    HandoffResult
  } handoff_state_e;

  handoff_state_e state;
  handoff_request_t request;
  logic [ElapsedWidth:0] span_difference;
  logic [ElapsedWidth-1:0] span;
  logic span_borrow;
  logic high_same;
  logic high_next;
  logic [ElapsedWidth-1:0] remainder;
  logic [ElapsedWidth:0] remainder_difference;
  logic [3:0] step;
  logic [ElapsedWidth-1:0] step_divisor;
  logic input_fault;
  logic clamp_seen;
  logic fault;
  logic [1:0] captured;
  float_t carrier_word;
  float_t code_rate_word;
  logic signed [31:0] code_offset;
  logic signed [31:0] left_offset;
  logic signed [31:0] period_offset;
  logic [ChipWidth-1:0] chip_start;
  logic [ChipWidth-1:0] chips_left_next;
  logic [ChipWidth-1:0] chips_left;
  logic signed [LeftWidth-1:0] left_raw;
  logic signed [LeftChipWidth-1:0] left_shift;
  logic signed [LeftWidth-1:0] left_total;
  logic signed [OffsetWidth-1:0] period_term;
  logic signed [OffsetWidth-1:0] left_correction;
  logic signed [LeftWidth-1:0] advance_floor;
  logic [AdvanceWidth-1:0] advance;
  logic [HandoffChipFractionBits-1:0] advance_spare;

  function automatic logic clamped(logic [31:0] value);
    return value == 32'h7FFF_FFFF || value == 32'h8000_0000;
  endfunction

  // Split the span at bit 24, so that only its low part needs a subtractor. The span is in range
  // when the high parts are equal without a borrow, or differ by one with it.
  assign span_difference = {1'b0, requests.payload.start_time[ElapsedWidth-1:0]}
                           - {1'b0, requests.payload.result.snapshot_time[ElapsedWidth-1:0]};
  assign step_divisor = SamplesPerPeriod << (ReduceSteps - 1 - 32'(step));
  assign remainder_difference = {1'b0, remainder} - {1'b0, step_divisor};

  // Powers enter the converter halved, so that every word reads as a positive integer
  assign operand_early = {1'b0, request.result.early_power[31:1]};
  assign operand_late = {1'b0, request.result.late_power[31:1]};
  assign operand_peak = {1'b0, request.result.peak_power[31:1]};
  assign operand_below = {1'b0, request.result.below_power[31:1]};
  assign operand_above = {1'b0, request.result.above_power[31:1]};
  assign operand_carrier = request.result.carrier_freq;
  assign operand_elapsed = 32'(span);
  assign operand_half = span[0] ? ConstHalf : FloatZero;
  assign operand_left = 32'(chips_left);

  // Whole chips from the start to the next epoch, 1 to 10,230
  assign chip_start = ChipWidth'(request.result.lag) + ChipWidth'(remainder >> 1);
  assign chips_left_next = chip_start >= ChipWidth'(CodeLength) ? ChipWidth'(2 * CodeLength) - chip_start
                                                                : ChipWidth'(CodeLength) - chip_start;

  assign requests.ready = state == HandoffIdle && !rst;
  assign job_valid = state == HandoffWait;

  // Chips to the epoch before the wrap, in units of 2^-24 chip, and the period that brings them
  // into 0 to one period. The period has no fraction bits, so only the whole chips move.
  assign left_raw = (LeftWidth'(chips_left) <<< HandoffChipFractionBits) - LeftWidth'(code_offset);
  assign left_shift = left_raw < 0 ? PeriodChips
                    : left_raw[LeftWidth-1:HandoffChipFractionBits] >= PeriodChips ? -PeriodChips
                    : '0;

  // Samples to the epoch: 2 r minus r e, where the program gives r e as left_offset plus one
  // period_offset per code period added to r
  assign period_term = left_shift > 0 ? OffsetWidth'(period_offset)
                     : left_shift < 0 ? -OffsetWidth'(period_offset)
                     : '0;

  // Form 2 r - r e - 1, so that the sample count rounded up is its whole part plus one and the
  // fraction left over is its inverted low part
  assign advance_floor = (left_total <<< 1) + ~LeftWidth'(left_correction);

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= HandoffIdle;
    end else begin
      case (state)
        HandoffIdle: begin
          if (requests.valid) begin
            state <= HandoffReduce;
          end
        end
        HandoffReduce: begin
          if (step == 4'(ReduceSteps - 1)) begin
            state <= input_fault ? HandoffResult : HandoffWait;
          end
        end
        HandoffWait: begin
          if (job_start) begin
            state <= HandoffRun;
          end
        end
        HandoffRun: begin
          if (finish_valid) begin
            state <= finish_fault ? HandoffResult : HandoffCombine;
          end
        end
        HandoffCombine: state <= HandoffEpoch;
        HandoffEpoch: state <= HandoffAdvance;
        HandoffAdvance: state <= HandoffResult;
        HandoffResult: begin
          if (results.ready) begin
            state <= HandoffIdle;
          end
        end
        default: state <= HandoffIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      HandoffIdle: begin
        request <= requests.payload;
        span <= span_difference[ElapsedWidth-1:0];
        span_borrow <= span_difference[ElapsedWidth];
        high_same <= requests.payload.start_time[TimeWidth-1:ElapsedWidth]
                     == requests.payload.result.snapshot_time[TimeWidth-1:ElapsedWidth];
        high_next <= (HighTimeWidth + 1)'(requests.payload.start_time[TimeWidth-1:ElapsedWidth])
                     == (HighTimeWidth + 1)'(requests.payload.result.snapshot_time[TimeWidth-1:ElapsedWidth])
                        + 1'b1;
        step <= '0;
        captured <= '0;
        clamp_seen <= 1'b0;
      end
      HandoffReduce: begin
        // Check the span on the first step, then subtract 2 L << k for k = 9 down to 0
        if (step == '0) begin
          remainder <= span;
          input_fault <= (!(high_same && !span_borrow && span != '0) && !(high_next && span_borrow))
                         || request.result.lag >= LagWidth'(CodeLength);
        end else if (!remainder_difference[ElapsedWidth]) begin
          remainder <= remainder_difference[ElapsedWidth-1:0];
        end
        step <= step + 1'b1;
        fault <= 1'b1;
      end
      HandoffRun: begin
        if (capture_valid) begin
          captured <= captured + 1'b1;
        end
        if (capture_valid && captured == 2'd0) begin
          carrier_word   <= capture_a;
          code_rate_word <= capture_b;
        end
        if (capture_valid && captured == 2'd1) begin
          code_offset <= capture_a;
          left_offset <= capture_b;
          clamp_seen  <= clamp_seen || clamped(capture_a) || clamped(capture_b);
        end
        if (capture_valid && captured == 2'd2) begin
          period_offset <= capture_a;
          clamp_seen <= clamp_seen || clamped(capture_a);
        end
      end
      HandoffCombine: begin
        fault <= clamp_seen;
        left_total <= {left_raw[LeftWidth-1:HandoffChipFractionBits] + left_shift,
                       left_raw[HandoffChipFractionBits-1:0]};
        left_correction <= OffsetWidth'(left_offset) + period_term;
      end
      HandoffEpoch: begin
        advance <= AdvanceWidth'(advance_floor >>> HandoffChipFractionBits) + 1'b1;
        advance_spare <= ~advance_floor[HandoffChipFractionBits-1:0];
      end
      HandoffAdvance: begin
        if (!fault) begin
          request.start_time <= request.start_time + rx_time_t'(advance);
        end
      end
      default: ;
    endcase
    if (state == HandoffRun && finish_valid) begin
      fault <= finish_fault;
    end
  end

  // Keep the chips left in a register, off the path into the multiplier
  always_ff @(posedge clk) begin
    chips_left <= chips_left_next;
  end

  // A faulted answer carries the request's fields and zero words
  always_comb begin
    results.valid = state == HandoffResult;
    results.payload.channel = request.channel;
    results.payload.task_num = request.task_num;
    results.payload.fault = fault;
    results.payload.start_time = request.start_time;
    results.payload.carrier_freq = carrier_word;
    results.payload.code_chip = '0;
    results.payload.code_fraction = {1'b0, advance_spare, 7'd0};
    results.payload.code_rate = code_rate_word;
    if (fault) begin
      results.payload.carrier_freq = '0;
      results.payload.code_fraction = '0;
      results.payload.code_rate = '0;
    end
  end

endmodule
