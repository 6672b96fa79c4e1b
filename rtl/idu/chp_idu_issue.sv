// Shared CORDIC and its operand schedule

module chp_idu_issue
  import chp_pkg::*;
  import chp_idu_pkg::*;
(
    input logic clk,
    input logic rst,

    // Job slot at each issue step
    input logic [1:0] nbp_re_turn,
    input logic [1:0] nbp_im_turn,
    input logic [1:0] prompt_turn,
    input logic [1:0] early_turn,
    input logic [1:0] late_turn,
    input logic [1:0] np_turn,
    input logic [1:0] phase_turn,
    input logic [1:0] dot_turn,
    input logic [1:0] dll_turn,

    // Fields of both jobs
    input logic [1:0] interval_end,
    input logic [1:0] block_end,
    input logic [1:0] pll_dot,
    input logic signed [PowerOperandWidth-1:0] block_sum_re[2],
    input logic signed [PowerOperandWidth-1:0] block_sum_im[2],
    input logic [PowerWidth-WbpShift-1:0] block_power[2],

    // Step results of the job at its turn
    input normal_sum_t early_q,
    input normal_sum_t prompt_q,
    input normal_sum_t late_q,
    input operand_t nbp_q,
    input logic signed [2*PowerOperandWidth-1:0] iq_q,
    input operand_t power_sum_q,
    input operand_t power_difference_q,
    input operand_t envelope_sum_q,
    input operand_t envelope_difference_q,

    output logic multiply_busy,
    output logic signed [PowerOperandWidth-1:0] multiply_a,
    output logic signed [PowerOperandWidth-1:0] multiply_b,

    output logic operation_valid,
    output logic result_valid,
    output tag_t result_tag,
    output angle_t result_angle,
    output normal_t result_magnitude,
    output ratio_t result_ratio
);

  localparam int unsigned TagWidth = $bits(tag_t);

  logic operation_linear;
  logic operation_bypass;
  operand_t operation_x;
  operand_t operation_y;
  tag_t operation_tag;

  logic normal_valid;
  logic normal_linear;
  normal_t normal_x;
  normal_t normal_y;
  logic [TagWidth-1:0] normal_tag;

  logic [TagWidth-1:0] result_tag_bits;

  assign result_tag = tag_t'(result_tag_bits);

  // Select the operands of the job whose turn it is
  always_comb begin
    multiply_busy = 1'b0;
    multiply_a = '0;
    multiply_b = '0;
    operation_valid = 1'b0;
    operation_linear = 1'b0;
    operation_bypass = 1'b0;
    operation_x = '0;
    operation_y = '0;
    operation_tag = '{slot: 1'b0, operation: OpPrompt};
    for (int s = 0; s < 2; s++) begin
      if (nbp_re_turn[s]) begin
        multiply_busy = 1'b1;
        multiply_a = block_sum_re[s];
        multiply_b = block_sum_re[s];
      end
      if (nbp_im_turn[s]) begin
        multiply_busy = 1'b1;
        multiply_a = block_sum_im[s];
        multiply_b = block_sum_im[s];
      end
      if (prompt_turn[s]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.re);
        multiply_b = PowerOperandWidth'(prompt_q.re);
        operation_valid = interval_end[s];
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(prompt_q.re);
        operation_y = OperandWidth'(prompt_q.im);
        operation_tag = '{slot: 1'(s), operation: OpPrompt};
      end
      if (early_turn[s]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.im);
        multiply_b = PowerOperandWidth'(prompt_q.im);
        operation_valid = interval_end[s];
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(early_q.re);
        operation_y = OperandWidth'(early_q.im);
        operation_tag = '{slot: 1'(s), operation: OpEarly};
      end
      if (late_turn[s]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.re);
        multiply_b = PowerOperandWidth'(prompt_q.im);
        operation_valid = interval_end[s];
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(late_q.re);
        operation_y = OperandWidth'(late_q.im);
        operation_tag = '{slot: 1'(s), operation: OpLate};
      end
      if (np_turn[s]) begin
        operation_valid = block_end[s] && block_power[s] != '0;
        operation_linear = 1'b1;
        operation_x = OperandWidth'(PowerWidth'(block_power[s]) << NpDivisorShift);
        operation_y = nbp_q;
        operation_tag = '{slot: 1'(s), operation: OpNp};
      end
      if (phase_turn[s]) begin
        operation_valid = interval_end[s] && power_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = power_sum_q;
        operation_y = power_difference_q;
        operation_tag = '{slot: 1'(s), operation: OpPhase};
      end
      if (dot_turn[s]) begin
        operation_valid = interval_end[s] && pll_dot[s] && power_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = power_sum_q;
        operation_y = OperandWidth'(iq_q);
        operation_tag = '{slot: 1'(s), operation: OpDot};
      end
      if (dll_turn[s]) begin
        operation_valid = interval_end[s] && envelope_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = envelope_sum_q;
        operation_y = envelope_difference_q;
        operation_tag = '{slot: 1'(s), operation: OpDll};
      end
    end
  end

  chp_idu_normalize #(
      .TagWidth(TagWidth)
  ) normalize (
      .clk(clk),
      .rst(rst),
      .in_valid(operation_valid),
      .in_linear(operation_linear),
      .in_bypass(operation_bypass),
      .in_x(operation_x),
      .in_y(operation_y),
      .in_tag(operation_tag),
      .out_valid(normal_valid),
      .out_linear(normal_linear),
      .out_x(normal_x),
      .out_y(normal_y),
      .out_tag(normal_tag)
  );

  chp_idu_cordic #(
      .InputWidth(NormalWidth),
      .TagWidth  (TagWidth)
  ) cordic (
      .clk(clk),
      .rst(rst),
      .in_valid(normal_valid),
      .in_linear(normal_linear),
      .in_x(normal_x),
      .in_y(normal_y),
      .in_tag(normal_tag),
      .out_valid(result_valid),
      .out_tag(result_tag_bits),
      .out_angle(result_angle),
      .out_magnitude(result_magnitude),
      .out_ratio(result_ratio)
  );

endmodule
