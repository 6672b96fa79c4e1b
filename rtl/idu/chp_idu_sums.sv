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

  logic signed [SquareWidth-1:0] square_re_q;

  // Add segment, interval and C/N0 block sums
  always_ff @(posedge clk) begin
    if (load) begin
      state_q <= state_read;
    end

    if (sum) begin
      logic clear;
      logic pilot;
      clear = interval_start;
      pilot = has_pilot && in_interval;
      state_q.early.re <= add_pilot(state_q.early.re, clear, pilot, pilot_early.re);
      state_q.early.im <= add_pilot(state_q.early.im, clear, pilot, pilot_early.im);
      state_q.prompt.re <= add_pilot(state_q.prompt.re, clear, pilot, pilot_prompt.re);
      state_q.prompt.im <= add_pilot(state_q.prompt.im, clear, pilot, pilot_prompt.im);
      state_q.late.re <= add_pilot(state_q.late.re, clear, pilot, pilot_late.re);
      state_q.late.im <= add_pilot(state_q.late.im, clear, pilot, pilot_late.im);
      state_q.segment_early.re <= add_segment(
          state_q.segment_early.re, segment_start, data_early.re
      );
      state_q.segment_early.im <= add_segment(
          state_q.segment_early.im, segment_start, data_early.im
      );
      state_q.segment_prompt.re <= add_segment(
          state_q.segment_prompt.re, segment_start, data_prompt.re
      );
      state_q.segment_prompt.im <= add_segment(
          state_q.segment_prompt.im, segment_start, data_prompt.im
      );
      state_q.segment_late.re <= add_segment(state_q.segment_late.re, segment_start, data_late.re);
      state_q.segment_late.im <= add_segment(state_q.segment_late.im, segment_start, data_late.im);
      state_q.block_sum.re <= add_segment(state_q.block_sum.re, block_start, power_input.re);
      state_q.block_sum.im <= add_segment(state_q.block_sum.im, block_start, power_input.im);
      if (symbol_in) begin
        state_q.symbol_sum <= add_segment(state_q.symbol_sum, symbol_start, data_prompt.re);
      end
    end

    // Remove the symbol by decision and add the segment
    if (symbol) begin
      logic enable;
      logic negate;
      enable = has_data && segment_end;
      negate = decide && state_q.segment_prompt.re < 0;
      state_q.early.re <= add_symbol(state_q.early.re, enable, negate, state_q.segment_early.re);
      state_q.early.im <= add_symbol(state_q.early.im, enable, negate, state_q.segment_early.im);
      state_q.prompt.re <= add_symbol(state_q.prompt.re, enable, negate, state_q.segment_prompt.re);
      state_q.prompt.im <= add_symbol(state_q.prompt.im, enable, negate, state_q.segment_prompt.im);
      state_q.late.re <= add_symbol(state_q.late.re, enable, negate, state_q.segment_late.re);
      state_q.late.im <= add_symbol(state_q.late.im, enable, negate, state_q.segment_late.im);
    end

    // Collect the squares and add the block power
    if (square_done) begin
      square_re_q <= square_product;
    end
    if (power) begin
      state_q.block_power <= (block_start ? '0 : state_q.block_power)
          + PowerWidth'(unsigned'(square_re_q)) + PowerWidth'(unsigned'(square_product));
    end
  end

endmodule
