// Normalized sums and power products

module chp_idu_operands
  import chp_pkg::*;
  import chp_idu_pkg::*;
(
    input logic clk,

    // Early steps of the job schedule and the slot at each
    input logic [AtPowerOperands:0] at_step,
    input logic [AtPowerOperands:0] step_slot,
    input logic                     envelope_step,
    input logic                     envelope_slot,

    input job_t                                  job             [2],
    input normal_t                               magnitude_early [2],
    input normal_t                               magnitude_late,
    input logic signed [2*PowerOperandWidth-1:0] multiply_product,

    output normal_sum_t early_q,
    output normal_sum_t prompt_q,
    output normal_sum_t late_q,
    output operand_t nbp_q,
    output logic signed [2*PowerOperandWidth-1:0] iq_q,
    output operand_t power_sum_q,
    output operand_t power_difference_q,
    output operand_t envelope_sum_q,
    output operand_t envelope_difference_q
);

  localparam int unsigned ShiftWidth = 6;

  typedef logic signed [2*PowerOperandWidth-1:0] product_t;

  logic [CombinedWidth:0] largest_q;
  logic [ShiftWidth-1:0] shift_q;
  logic shift_right_q;
  product_t nbp_re_q;
  product_t nbp_im_q;
  product_t ii_q;
  product_t qq_q;

  function automatic logic [CombinedWidth:0] magnitude(combined_t value);
    return value[CombinedWidth-1] ? -(CombinedWidth + 1)'(value) : (CombinedWidth + 1)'(value);
  endfunction

  function automatic normal_t scale(combined_t value, logic right, logic [ShiftWidth-1:0] amount);
    logic signed [CombinedWidth+NormalBits:0] wide;
    wide = (CombinedWidth + NormalBits + 1)'(value);
    if (right) begin
      wide = wide >>> amount;
    end else begin
      wide = wide <<< amount;
    end
    return NormalWidth'(wide);
  endfunction

  always_ff @(posedge clk) begin
    // Normalize the three sums with one shift. The bit length of the largest magnitude is that of
    // the OR of all magnitudes, which avoids a comparator tree.
    if (at_step[0]) begin
      logic s;
      s = step_slot[0];
      largest_q <= magnitude(
          job[s].early.re
      ) | magnitude(
          job[s].early.im
      ) | magnitude(
          job[s].prompt.re
      ) | magnitude(
          job[s].prompt.im
      ) | magnitude(
          job[s].late.re
      ) | magnitude(
          job[s].late.im
      );
    end
    if (at_step[AtNormalizeShift]) begin
      logic [ShiftWidth-1:0] length;
      length = '0;
      for (int unsigned i = 0; i <= CombinedWidth; i++) begin
        if (largest_q[i]) length = ShiftWidth'(i + 1);
      end
      shift_right_q <= length > ShiftWidth'(NormalBits);
      shift_q <= (length > ShiftWidth'(NormalBits)) ? length - ShiftWidth'(NormalBits)
                                                       : ShiftWidth'(NormalBits) - length;
    end
    if (at_step[AtNormalizeApply]) begin
      logic s;
      s = step_slot[AtNormalizeApply];
      early_q.re  <= scale(job[s].early.re, shift_right_q, shift_q);
      early_q.im  <= scale(job[s].early.im, shift_right_q, shift_q);
      prompt_q.re <= scale(job[s].prompt.re, shift_right_q, shift_q);
      prompt_q.im <= scale(job[s].prompt.im, shift_right_q, shift_q);
      late_q.re   <= scale(job[s].late.re, shift_right_q, shift_q);
      late_q.im   <= scale(job[s].late.im, shift_right_q, shift_q);
    end

    // Collect and add the products
    if (at_step[AtNbpRe+MultiplyLatency]) nbp_re_q <= multiply_product;
    if (at_step[AtNbpIm+MultiplyLatency]) nbp_im_q <= multiply_product;
    if (at_step[AtIssuePrompt+MultiplyLatency]) ii_q <= multiply_product;
    if (at_step[AtIssueEarly+MultiplyLatency]) qq_q <= multiply_product;
    if (at_step[AtIssueLate+MultiplyLatency]) iq_q <= multiply_product;
    if (at_step[AtNbpSum]) begin
      nbp_q <= OperandWidth'(nbp_re_q) + OperandWidth'(nbp_im_q);
    end
    if (at_step[AtPowerOperands]) begin
      power_sum_q <= OperandWidth'(ii_q) + OperandWidth'(qq_q);
      power_difference_q <= OperandWidth'(ii_q) - OperandWidth'(qq_q);
    end

    // Early and late envelopes of the DLL. The late magnitude is taken from the CORDIC output in the
    // cycle of its result, because a register there would put the DLL issue at cycle 27, where it
    // meets on the CORDIC ring the prompt of a job that starts 32 cycles later.
    if (envelope_step) begin
      envelope_sum_q <= OperandWidth'(magnitude_early[envelope_slot]) + OperandWidth'(magnitude_late);
      envelope_difference_q <= OperandWidth'(magnitude_early[envelope_slot])
          - OperandWidth'(magnitude_late);
    end
  end

endmodule
