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
  localparam int unsigned FloorWidth = HandoffChipFractionBits + AdvanceWidth;
  localparam logic [LeftChipWidth-1:0] PeriodChips = LeftChipWidth'(CodeLength);
  localparam logic [ElapsedWidth-1:0] SamplesPerPeriod = ElapsedWidth'(2 * CodeLength);

  // Snapshot sample q matches chip 0 best when its decimation filter centre, 1.5 samples before
  // its receiver time, sits mid-chip, so the chip at the snapshot time is 1.25 past L - q
  localparam float_t LeadEven = 32'h3FA0_0000;
  localparam float_t LeadOdd = 32'h3FE0_0000;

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
  logic [ElapsedWidth:0] span_sum;
  logic [HighTimeWidth:0] snapshot_next;
  logic [ElapsedWidth-1:0] span;
  logic span_borrow;
  logic high_same;
  logic high_next;
  logic [ElapsedWidth-1:0] remainder;
  logic [ElapsedWidth:0] remainder_sum;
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
  logic [ChipWidth-1:0] lag_chip;
  logic [ChipWidth-1:0] chip_start;
  logic [ChipWidth-1:0] chips_left;
  logic [LeftWidth-1:0] left_raw;
  logic left_below;
  logic left_beyond;
  logic [FloorWidth-2:0] left_total;
  logic [OffsetWidth-1:0] left_correction;
  logic [FloorWidth-1:0] correction_extended;
  logic [HandoffChipFractionBits:0] floor_low;
  logic [AdvanceWidth-1:0] floor_high_carry;
  logic [AdvanceWidth-1:0] floor_high;
  logic [AdvanceWidth:0] start_low;
  logic [TimeWidth-AdvanceWidth-1:0] start_high_next;
  logic [AdvanceWidth-1:0] advance_whole;
  logic advance_wraps;
  logic [HandoffChipFractionBits-1:0] advance_spare;

  // Every sum of the unit has a whole cycle, so ripple carries meet the clock and take far less
  // area than the parallel-prefix adders that the flow maps a + to
  function automatic logic [TimeWidth:0] ripple_sum(logic [TimeWidth-1:0] a, logic [TimeWidth-1:0] b,
                                                    logic carry_in);
    logic [TimeWidth:0] sum;
    logic carry;
    carry = carry_in;
    for (int unsigned index = 0; index < TimeWidth; index++) begin
      sum[index] = a[index] ^ b[index] ^ carry;
      carry = (a[index] & b[index]) | (carry & (a[index] ^ b[index]));
    end
    sum[TimeWidth] = carry;
    return sum;
  endfunction

  function automatic logic at_least(logic [TimeWidth-1:0] value, logic [TimeWidth-1:0] limit);
    logic [TimeWidth:0] sum;
    sum = ripple_sum(value, ~limit, 1'b1);
    return sum[TimeWidth];
  endfunction

  function automatic logic clamped(logic [31:0] value);
    return value == 32'h7FFF_FFFF || value == 32'h8000_0000;
  endfunction

  // Split the span at bit 24, so that only its low part needs a subtractor. The span is in range
  // when the high parts are equal without a borrow, or differ by one with it. A difference taken
  // with the subtrahend inverted over all 64 bits carries its borrow in the bit above its width.
  assign span_sum = (ElapsedWidth + 1)'(ripple_sum(
      TimeWidth'(requests.payload.start_time[ElapsedWidth-1:0]),
      ~TimeWidth'(requests.payload.result.snapshot_time[ElapsedWidth-1:0]),
      1'b1
  ));
  assign snapshot_next = (HighTimeWidth + 1)'(ripple_sum(
      TimeWidth'(requests.payload.result.snapshot_time[TimeWidth-1:ElapsedWidth]), '0, 1'b1
  ));

  // Subtract 2 L << k while the remainder holds it, for k = 9 down to 0
  assign step_divisor = SamplesPerPeriod << (ReduceSteps - 1 - 32'(step));
  assign remainder_sum = (ElapsedWidth + 1)'(ripple_sum(TimeWidth'(remainder), ~TimeWidth'(step_divisor), 1'b1));

  // Halve the powers, so that every word reads as a positive integer. The search's early and late
  // sums trade places, because a later epoch sample is an earlier chip at the snapshot.
  assign operand_early = {1'b0, request.result.late_power[31:1]};
  assign operand_late = {1'b0, request.result.early_power[31:1]};
  assign operand_peak = {1'b0, request.result.peak_power[31:1]};
  assign operand_below = {1'b0, request.result.below_power[31:1]};
  assign operand_above = {1'b0, request.result.above_power[31:1]};
  assign operand_carrier = request.result.carrier_freq;
  assign operand_elapsed = 32'(span);
  assign operand_half = span[0] ? LeadOdd : LeadEven;
  assign operand_left = 32'(chips_left);

  assign requests.ready = state == HandoffIdle && !rst;
  assign job_valid = state == HandoffWait;

  // Epoch from 2 r - r e - 1, so that the sample count rounded up is its whole part plus one and
  // the fraction left over is its inverted low part. Here r e is left_offset plus one period_offset
  // per code period added to r. The whole part selects between two sums to keep the carry short.
  assign correction_extended = ~FloorWidth'(signed'(left_correction));
  assign floor_low = (HandoffChipFractionBits + 1)'(ripple_sum(
      TimeWidth'({left_total[HandoffChipFractionBits-2:0], 1'b0}),
      TimeWidth'(correction_extended[HandoffChipFractionBits-1:0]),
      1'b0
  ));
  assign floor_high = AdvanceWidth'(ripple_sum(
      TimeWidth'(left_total[HandoffChipFractionBits-1+:AdvanceWidth]),
      TimeWidth'(correction_extended[HandoffChipFractionBits+:AdvanceWidth]),
      1'b0
  ));
  assign floor_high_carry = AdvanceWidth'(ripple_sum(
      TimeWidth'(left_total[HandoffChipFractionBits-1+:AdvanceWidth]),
      TimeWidth'(correction_extended[HandoffChipFractionBits+:AdvanceWidth]),
      1'b1
  ));

  // Add the samples to the start, selecting the high part's increment by the low part's carry
  assign start_low = (AdvanceWidth + 1)'(ripple_sum(
      TimeWidth'(request.start_time[AdvanceWidth-1:0]),
      advance_wraps ? '0 : TimeWidth'(advance_whole),
      !advance_wraps
  ));
  assign start_high_next = (TimeWidth - AdvanceWidth)'(ripple_sum(
      TimeWidth'(request.start_time[TimeWidth-1:AdvanceWidth]), '0, 1'b1
  ));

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
        span <= span_sum[ElapsedWidth-1:0];
        span_borrow <= span_sum[ElapsedWidth];
        high_same <= requests.payload.start_time[TimeWidth-1:ElapsedWidth]
                     == requests.payload.result.snapshot_time[TimeWidth-1:ElapsedWidth];
        high_next <= {1'b0, requests.payload.start_time[TimeWidth-1:ElapsedWidth]} == snapshot_next;
        step <= '0;
        captured <= '0;
        clamp_seen <= 1'b0;
      end
      HandoffReduce: begin
        if (step == '0) begin
          remainder <= span;
          input_fault <= (!(high_same && !span_borrow && span != '0) && !(high_next && span_borrow))
                         || at_least(TimeWidth'(request.result.lag), TimeWidth'(CodeLength));
        end else if (!remainder_sum[ElapsedWidth]) begin
          remainder <= remainder_sum[ElapsedWidth-1:0];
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
        // Wrap the chips left into 0 to one period, which moves only the whole chips
        fault <= clamp_seen;
        left_total <= {
          (FloorWidth - 1 - HandoffChipFractionBits)'(ripple_sum(
              TimeWidth'(left_raw[LeftWidth-1:HandoffChipFractionBits]),
              left_below ? TimeWidth'(PeriodChips) : left_beyond ? ~TimeWidth'(PeriodChips) : '0,
              left_beyond
          )),
          left_raw[HandoffChipFractionBits-1:0]
        };
        left_correction <= OffsetWidth'(ripple_sum(
            TimeWidth'(signed'(left_offset)),
            left_below ? TimeWidth'(signed'(period_offset))
                       : left_beyond ? ~TimeWidth'(signed'(period_offset)) : '0,
            left_beyond
        ));
      end
      HandoffEpoch: begin
        advance_whole <= floor_low[HandoffChipFractionBits] ? floor_high_carry : floor_high;
        advance_wraps <= (floor_low[HandoffChipFractionBits] ? floor_high_carry : floor_high) == '1;
        advance_spare <= ~floor_low[HandoffChipFractionBits-1:0];
      end
      HandoffAdvance: begin
        // Round the samples up, so that the phase at the start is never before the epoch. The
        // count is 16 bits wide, so a whole part of all ones adds nothing.
        if (!fault) begin
          request.start_time <= {
            start_low[AdvanceWidth] ? start_high_next : request.start_time[TimeWidth-1:AdvanceWidth],
            start_low[AdvanceWidth-1:0]
          };
        end
      end
      default: ;
    endcase
    if (state == HandoffRun && finish_valid) begin
      fault <= finish_fault;
    end
  end

  // Chip at the snapshot from the epoch sample (1 to 10,230), whole chips from the start to the
  // next epoch (1 to 10,230), then the chips to the epoch before the wrap in units of 2^-24 chip
  // and the side of one period that they fall on. Each step is registered on every cycle, so its
  // value is ready before the program or Combine reads it.
  always_ff @(posedge clk) begin
    lag_chip <= ChipWidth'(ripple_sum(TimeWidth'(CodeLength), ~TimeWidth'(request.result.lag), 1'b1));
    chip_start <= ChipWidth'(ripple_sum(TimeWidth'(lag_chip), TimeWidth'(remainder >> 1), 1'b0));
    chips_left <= ChipWidth'(ripple_sum(
        at_least(TimeWidth'(chip_start), TimeWidth'(CodeLength)) ? TimeWidth'(2 * CodeLength)
                                                                  : TimeWidth'(CodeLength),
        ~TimeWidth'(chip_start),
        1'b1
    ));
    left_raw <= LeftWidth'(ripple_sum(
        TimeWidth'({chips_left, HandoffChipFractionBits'(0)}), ~TimeWidth'(code_offset), 1'b1
    ));
    left_below <= left_raw[LeftWidth-1];
    left_beyond <= !left_raw[LeftWidth-1]
                   && at_least(TimeWidth'(left_raw[LeftWidth-1:HandoffChipFractionBits]), TimeWidth'(PeriodChips));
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
