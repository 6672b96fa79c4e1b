// Radix-2 delay-feedback stage

module chp_acq_fft_stage
  import chp_acq_fft_pkg::*;
#(
    parameter int unsigned Log2Points = 15,
    parameter int unsigned Stage = 0,
    parameter bit Rotate = 1'b0,
    localparam int unsigned Log2Delay = Log2Points - 1 - Stage,
    localparam int unsigned CountWidth = Log2Delay + 2
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     in_valid,
    input  sample_t                  in_re,
    input  sample_t                  in_im,
    input  logic                     in_inverse,
    input  logic    [Log2Points-1:0] in_scale,
    input  logic                     in_flag,
    output logic                     out_valid,
    output sample_t                  out_re,
    output sample_t                  out_im,
    output logic                     out_inverse,
    output logic    [Log2Points-1:0] out_scale,
    output logic                     out_flag,
    output logic    [CountWidth-1:0] out_count
);

  localparam int unsigned Delay = 2 ** Log2Delay;
  localparam int unsigned EntryWidth = 2 * SampleWidth;
  localparam int unsigned MacroDelay = 32;

  // Clear the schedule bits of this stage and the ones before it, so that no register downstream
  // keeps them. The flow keeps every module boundary, so this is not left to the optimizer.
  localparam logic [Log2Points-1:0] LaterMask = ~Log2Points'(2 ** (Stage + 1) - 1);

  logic [CountWidth-1:0] count;
  logic second_half;
  logic turn;
  logic [EntryWidth-1:0] delayed;
  logic [EntryWidth-1:0] stored;
  sample_t delayed_re;
  sample_t delayed_im;
  logic [Log2Delay:0] block_position;
  logic signed [SampleWidth:0] operand_re;
  logic signed [SampleWidth:0] operand_im;
  shaped_t sum_re;
  shaped_t sum_im;
  shaped_t difference_re;
  shaped_t difference_im;
  logic halve;
  logic first_flag;
  logic held_flag;
  logic held_inverse;
  logic [Log2Points-1:0] held_scale;

  // Count the samples of this stage
  always_ff @(posedge clk) begin
    if (rst) begin
      count <= '0;
    end else if (in_valid) begin
      count <= count + 1'b1;
    end
  end

  assign block_position = count[Log2Delay:0];
  assign second_half = count[Log2Delay];

  // Apply -j to the later operand of the lower half of a radix-2^2 block
  if (Rotate) begin : g_rotate
    assign turn = count[CountWidth-1:CountWidth-2] == 2'b01;
  end else begin : g_no_rotate
    assign turn = 1'b0;
  end

  assign delayed_re = delayed[SampleWidth-1:0];
  assign delayed_im = delayed[EntryWidth-1:SampleWidth];
  assign operand_re = (SampleWidth + 1)'(turn ? in_im : in_re);
  assign operand_im = turn ? -(SampleWidth + 1)'(in_re) : (SampleWidth + 1)'(in_im);

  // Form the butterfly at full width, then halve or saturate
  assign halve = in_scale[Stage];
  assign sum_re = shape((SampleWidth + 1)'(delayed_re) + operand_re, halve);
  assign sum_im = shape((SampleWidth + 1)'(delayed_im) + operand_im, halve);
  assign difference_re = shape((SampleWidth + 1)'(delayed_re) - operand_re, halve);
  assign difference_im = shape((SampleWidth + 1)'(delayed_im) - operand_im, halve);

  // Store the input in the first half and the difference in the second
  assign stored = second_half ? {difference_im.value, difference_re.value} : {in_im, in_re};

  // Keep the settings and saturation of the block whose differences wait in the line
  always_ff @(posedge clk) begin
    if (in_valid && !second_half) begin
      first_flag <= (block_position == '0 ? 1'b0 : first_flag) | in_flag;
    end
    if (in_valid && second_half) begin
      held_inverse <= in_inverse;
      held_scale <= in_scale & LaterMask;
      held_flag <= (block_position == (Log2Delay + 1)'(Delay) ? 1'b0 : held_flag)
          | difference_re.saturated | difference_im.saturated;
    end
  end

  // Register the output
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // Load every cycle, because nothing downstream reads the output without out_valid. Holding it
  // across gaps would cost a multiplexer per bit.
  always_ff @(posedge clk) begin
    out_count <= count;
    if (second_half) begin
      out_re <= sum_re.value;
      out_im <= sum_im.value;
      out_inverse <= in_inverse;
      out_scale <= in_scale & LaterMask;
      out_flag <= in_flag | first_flag | sum_re.saturated | sum_im.saturated;
    end else begin
      out_re <= delayed_re;
      out_im <= delayed_im;
      out_inverse <= held_inverse;
      out_scale <= held_scale;
      out_flag <= held_flag;
    end
  end

  if (Delay < MacroDelay) begin : g_flops
    logic [EntryWidth-1:0] line[Delay];

    // Shift the line by one sample
    always_ff @(posedge clk) begin
      if (in_valid) begin
        line[0] <= stored;
        for (int unsigned i = 1; i < Delay; i++) begin
          line[i] <= line[i-1];
        end
      end
    end

    assign delayed = line[Delay-1];

  end else begin : g_memory
    localparam int unsigned Words = Delay / 2;
    localparam int unsigned AddressWidth = Log2Delay - 1;

    logic [Log2Delay-1:0] position;
    logic [AddressWidth-1:0] word;
    logic even;
    logic filled;
    logic read;
    logic enable;
    logic [2*EntryWidth-1:0] read_data;
    logic [2*EntryWidth-1:0] fetched;
    logic [EntryWidth-1:0] upper;
    logic [EntryWidth-1:0] stored_even;

    assign position = count[Log2Delay-1:0];
    assign word = position[Log2Delay-1:1];
    assign even = !position[0];

    // Read the next pair on an even sample and write this pair on an odd one. The first pass
    // after reset reads nothing until the line has been written, because its words are unknown.
    assign read = in_valid && even && (filled || position == Log2Delay'(Delay - 2));
    assign enable = read || (in_valid && !even);

    always_ff @(posedge clk) begin
      if (rst) begin
        filled <= 1'b0;
      end else if (in_valid && position == Log2Delay'(Delay - 1)) begin
        filled <= 1'b1;
      end
    end

    chp_ram_1p #(
        .Words(Words),
        .Width(2 * EntryWidth),
        .ForceMacro(1'b1)
    ) line (
        .clk(clk),
        .enable(enable),
        .write(!even),
        .address(even ? word + 1'b1 : word),
        .write_data({stored, stored_even}),
        .read_data(read_data)
    );

    // Register the macro output before any arithmetic. The wrapper holds read_data between
    // reads, so loading it every cycle gives the word of the last read without a hold multiplexer.
    always_ff @(posedge clk) begin
      fetched <= read_data;
      if (in_valid && even) begin
        upper <= fetched[2*EntryWidth-1:EntryWidth];
        stored_even <= stored;
      end
    end

    assign delayed = even ? fetched[EntryWidth-1:0] : upper;
  end

endmodule
