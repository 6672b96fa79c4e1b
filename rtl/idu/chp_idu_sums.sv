// Coherent and C/N0 block sums

module chp_idu_sums
  import chp_pkg::*;
  import chp_idu_pkg::*;
(
    input logic clk,

    // Window cycles of the dump in the integration stage
    input logic load,
    input logic sum,
    input logic symbol,
    input logic square_done,
    input logic power,

    input accum_t state_read,

    // Wiped dump
    input wiped_sum_t data_early,
    input wiped_sum_t data_prompt,
    input wiped_sum_t data_late,
    input wiped_sum_t pilot_early,
    input wiped_sum_t pilot_prompt,
    input wiped_sum_t pilot_late,
    input wiped_sum_t power_input,

    // Grid decisions of the dump
    input logic has_data,
    input logic has_pilot,
    input logic interval_start,
    input logic in_interval,
    input logic segment_start,
    input logic segment_end,
    input logic block_start,
    input logic symbol_start,
    input logic symbol_in,
    input logic decide,

    input logic signed [SquareWidth-1:0] square_product,

    output accum_t state_q
);

  localparam int unsigned NumLanes = 6;

  // Lanes of the early, prompt and late sums, real part first
  segment_t segment_part[NumLanes];
  combined_t interval_part[NumLanes];
  wiped_t data_part[NumLanes];
  wiped_t pilot_part[NumLanes];
  combined_t lane_base[NumLanes];
  combined_t lane_addend[NumLanes];
  combined_t lane_result[NumLanes];
  logic lane_subtract;
  segment_t side_base;
  wiped_t side_addend;
  segment_t side_result;
  logic [PowerWidth-1:0] power_result;

  // Add or subtract, with the subtract flag as the carry in
  function automatic combined_t add_lane(combined_t base, combined_t addend, logic subtract);
    return base + (addend ^ {CombinedWidth{subtract}}) + CombinedWidth'(subtract);
  endfunction

  always_comb begin
    segment_part[0] = state_q.segment_early.re;
    segment_part[1] = state_q.segment_early.im;
    segment_part[2] = state_q.segment_prompt.re;
    segment_part[3] = state_q.segment_prompt.im;
    segment_part[4] = state_q.segment_late.re;
    segment_part[5] = state_q.segment_late.im;
    interval_part[0] = state_q.early.re;
    interval_part[1] = state_q.early.im;
    interval_part[2] = state_q.prompt.re;
    interval_part[3] = state_q.prompt.im;
    interval_part[4] = state_q.late.re;
    interval_part[5] = state_q.late.im;
    data_part[0] = data_early.re;
    data_part[1] = data_early.im;
    data_part[2] = data_prompt.re;
    data_part[3] = data_prompt.im;
    data_part[4] = data_late.re;
    data_part[5] = data_late.im;
    pilot_part[0] = pilot_early.re;
    pilot_part[1] = pilot_early.im;
    pilot_part[2] = pilot_prompt.re;
    pilot_part[3] = pilot_prompt.im;
    pilot_part[4] = pilot_late.re;
    pilot_part[5] = pilot_late.im;
  end

  // Step each lane through segment, symbol and pilot. The interval sum takes the symbol before the
  // pilot dump, which gives the same sum modulo 2^36 as the reverse order.
  assign lane_subtract = symbol && decide && state_q.segment_prompt.re < 0;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (sum) begin
        lane_base[lane]   = segment_start ? '0 : CombinedWidth'(segment_part[lane]);
        lane_addend[lane] = CombinedWidth'(data_part[lane]);
      end else if (symbol) begin
        lane_base[lane]   = interval_start ? '0 : interval_part[lane];
        lane_addend[lane] = (has_data && segment_end) ? CombinedWidth'(segment_part[lane]) : '0;
      end else begin
        lane_base[lane]   = interval_part[lane];
        lane_addend[lane] = (has_pilot && in_interval) ? CombinedWidth'(pilot_part[lane]) : '0;
      end
      lane_result[lane] = add_lane(lane_base[lane], lane_addend[lane], lane_subtract);
    end
  end

  // Share one adder between the symbol sum and the two block sums
  always_comb begin
    if (sum) begin
      side_base   = symbol_start ? '0 : state_q.symbol_sum;
      side_addend = data_prompt.re;
    end else if (symbol) begin
      side_base   = block_start ? '0 : state_q.block_sum.re;
      side_addend = power_input.re;
    end else begin
      side_base   = block_start ? '0 : state_q.block_sum.im;
      side_addend = power_input.im;
    end
    side_result = side_base + SegmentWidth'(side_addend);
  end

  // Add one square to the block power in each of its two cycles
  assign power_result = ((square_done && block_start) ? '0 : state_q.block_power)
      + PowerWidth'(unsigned'(square_product));

  always_ff @(posedge clk) begin
    if (load) begin
      state_q <= state_read;
    end

    // Add the dump into the segment and symbol sums
    if (sum) begin
      state_q.segment_early.re  <= segment_t'(lane_result[0]);
      state_q.segment_early.im  <= segment_t'(lane_result[1]);
      state_q.segment_prompt.re <= segment_t'(lane_result[2]);
      state_q.segment_prompt.im <= segment_t'(lane_result[3]);
      state_q.segment_late.re   <= segment_t'(lane_result[4]);
      state_q.segment_late.im   <= segment_t'(lane_result[5]);
      if (symbol_in) begin
        state_q.symbol_sum <= side_result;
      end
    end

    // Remove the symbol by decision, then add the pilot dump
    if (symbol || square_done) begin
      state_q.early.re  <= lane_result[0];
      state_q.early.im  <= lane_result[1];
      state_q.prompt.re <= lane_result[2];
      state_q.prompt.im <= lane_result[3];
      state_q.late.re   <= lane_result[4];
      state_q.late.im   <= lane_result[5];
    end

    // Add the block sums and squares
    if (symbol) begin
      state_q.block_sum.re <= side_result;
    end
    if (square_done) begin
      state_q.block_sum.im <= side_result;
    end
    if (square_done || power) begin
      state_q.block_power <= power_result;
    end
  end

endmodule
