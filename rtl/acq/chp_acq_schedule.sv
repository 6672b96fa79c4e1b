// Pass schedule of the acquisition engine

module chp_acq_schedule
  import chp_pkg::*;
  import chp_acq_pkg::*;
#(
    parameter int unsigned CodeLength = chp_pkg::CodeLength,
    parameter bit FillerPass = 1'b0
) (
    input logic clk,
    input logic rst,

    // Engine state
    input logic restart,
    input logic restart_code,
    input logic code_running,
    input logic search_running,
    input logic refining,

    // Search layout
    input logic signed [ PhaseWidth-1:0] bin_first,
    input logic        [   BinWidth-1:0] bin_count,
    input logic        [   BlockWidth:0] blocks,
    input logic signed [ PhaseWidth-1:0] freq_step,
    input logic        [StrideWidth-1:0] stride,
    input logic        [StrideWidth-1:0] stride_mod,

    // Passes offered to the source
    output logic  pass_valid,
    output pass_t pass,
    input  logic  pass_take,
    output logic  done
);

  typedef enum logic [2:0] {
    StepFirst    = 3'd0,
    StepForward  = 3'd1,
    StepInverse0 = 3'd2,
    StepInverse1 = 3'd3,
    StepZero     = 3'd4,
    StepDone     = 3'd5,
    StepCode     = 3'd6,
    StepFiller   = 3'd7
  } step_e;

  step_e step;

  // Forward and inverse pair counters
  logic [BinWidth-1:0] forward_bin;
  logic [BlockWidth:0] forward_block;
  logic [StrideWidth-1:0] forward_sample;
  logic signed [PhaseWidth-1:0] forward_frequency;
  logic forward_buffer;
  logic forward_done;
  logic [BinWidth-1:0] inverse_bin;
  logic [BlockWidth:0] inverse_block;
  logic [LagWidth-1:0] inverse_offset;
  logic inverse_buffer;
  logic inverse_last;
  logic single_pair;
  logic filler_needed;

  assign done = step == StepDone;

  // Offer the pass of the current step
  always_comb begin
    pass = '0;
    pass_valid = search_running || (code_running && step != StepDone);
    pass.refine = refining;
    case (step)
      StepCode: pass.kind = PassCode;
      StepFirst: pass.kind = PassForward;
      StepForward:
      pass.kind = !forward_done ? PassForward : filler_needed ? PassZero : PassInverse0;
      StepFiller: pass.kind = PassZero;
      StepInverse0: pass.kind = PassInverse0;
      StepInverse1: pass.kind = PassInverse1;
      StepZero: pass.kind = PassZero;
      default: pass_valid = 1'b0;
    endcase
    if (pass.kind == PassForward) begin
      pass.buffer = forward_buffer;
      pass.bin = forward_bin;
      pass.start_sample = forward_sample;
      pass.frequency = forward_frequency;
    end else begin
      pass.buffer = inverse_buffer;
      pass.bin = inverse_bin;
      pass.first_block = inverse_block == '0;
      pass.last_block = inverse_block + 1'b1 == blocks;
      pass.offset = inverse_offset;
    end
  end

  // The first inverse pass of a run reads the buffer that the first forward pass is still
  // writing, so a zero pass goes between them where the write queue cannot cover it
  assign single_pair   = bin_count == BinWidth'(1) && blocks == (BlockWidth + 1)'(1);
  assign filler_needed = inverse_bin == '0 && inverse_block == '0 && (FillerPass || single_pair);
  assign inverse_last  = inverse_block + 1'b1 == blocks && inverse_bin + 1'b1 == bin_count;

  // Step through the passes: F(0), then F(n + 1), I0(n), I1(n) for every pair, then one zero pass
  always_ff @(posedge clk) begin
    if (rst || restart) begin
      step <= restart_code ? StepCode : StepFirst;
      forward_bin <= '0;
      forward_block <= '0;
      forward_sample <= '0;
      forward_frequency <= bin_first;
      forward_buffer <= 1'b0;
      forward_done <= 1'b0;
      inverse_bin <= '0;
      inverse_block <= '0;
      inverse_offset <= '0;
      inverse_buffer <= 1'b0;
    end else if (pass_valid && pass_take) begin
      if (pass.kind == PassForward) begin
        forward_buffer <= !forward_buffer;
        if (forward_block + 1'b1 == blocks) begin
          forward_block <= '0;
          forward_sample <= '0;
          forward_bin <= forward_bin + 1'b1;
          forward_frequency <= forward_frequency + freq_step;
          forward_done <= forward_bin + 1'b1 == bin_count;
        end else begin
          forward_block  <= forward_block + 1'b1;
          forward_sample <= forward_sample + stride;
        end
      end
      if (pass.kind == PassInverse1) begin
        inverse_buffer <= !inverse_buffer;
        if (inverse_block + 1'b1 == blocks) begin
          inverse_block <= '0;
          inverse_offset <= '0;
          inverse_bin <= inverse_bin + 1'b1;
        end else begin
          inverse_block <= inverse_block + 1'b1;
          inverse_offset <= 32'(inverse_offset) + 32'(stride_mod) >= CodeLength
                            ? LagWidth'(32'(inverse_offset) + 32'(stride_mod) - CodeLength)
                            : inverse_offset + LagWidth'(stride_mod);
        end
      end
      case (step)
        StepCode: step <= StepZero;
        StepFirst: step <= StepForward;
        StepForward: begin
          if (!forward_done) begin
            step <= filler_needed ? StepFiller : StepInverse0;
          end else begin
            step <= filler_needed ? StepInverse0 : StepInverse1;
          end
        end
        StepFiller: step <= StepInverse0;
        StepInverse0: step <= StepInverse1;
        StepInverse1: step <= inverse_last ? StepZero : StepForward;
        StepZero: step <= StepDone;
        default: ;
      endcase
    end
  end

endmodule
