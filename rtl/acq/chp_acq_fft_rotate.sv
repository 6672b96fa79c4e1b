// Twiddle multiplication between radix-2^2 pairs

module chp_acq_fft_rotate
  import chp_acq_fft_pkg::*;
#(
    parameter int unsigned Log2Points = 15,
    parameter int unsigned Log2Block  = 15
) (
    input  logic                     clk,
    input  logic                     rst,
    input  logic                     in_valid,
    input  sample_t                  in_re,
    input  sample_t                  in_im,
    input  logic                     in_inverse,
    input  logic    [Log2Points-1:0] in_scale,
    input  logic                     in_flag,
    input  logic    [ Log2Block-1:0] in_count,
    output logic                     out_valid,
    output sample_t                  out_re,
    output sample_t                  out_im,
    output logic                     out_inverse,
    output logic    [Log2Points-1:0] out_scale,
    output logic                     out_flag
);

  localparam int unsigned LaterStages = Log2Block - 2;
  localparam int unsigned PayloadWidth = 2 * SampleWidth + 1 + LaterStages + 1;
  localparam int unsigned MultiplyLatency = 2;
  localparam int unsigned ProductWidth = SampleWidth + TwiddleWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 1;

  typedef struct packed {
    sample_t re;
    sample_t im;
    logic inverse;
    logic [LaterStages-1:0] scale;
    logic flag;
  } payload_t;

  // Carry only the schedule bits of the stages after this one
  logic [LaterStages-1:0] later_scale;
  logic unused_scale;

  assign later_scale  = in_scale[Log2Points-1-:LaterStages];
  assign unused_scale = ^in_scale[Log2Points-LaterStages-1:0];

  logic [1:0] quarter;
  logic [1:0] step;
  logic [Log2Block-3:0] offset;
  logic [Log2Block-1:0] exponent;
  logic exponent_valid;
  payload_t exponent_payload;

  // Form the exponent r * bitrev(a) of the sample's quarter a and offset r
  assign quarter = in_count[Log2Block-1:Log2Block-2] + 2'd1;
  assign step = {quarter[0], quarter[1]};
  assign offset = in_count[Log2Block-3:0];

  always_ff @(posedge clk) begin
    if (rst) begin
      exponent_valid <= 1'b0;
    end else begin
      exponent_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    exponent_payload <= '{in_re, in_im, in_inverse, later_scale, in_flag};
    unique case (step)
      2'd0: exponent <= '0;
      2'd1: exponent <= Log2Block'(offset);
      2'd2: exponent <= Log2Block'(offset) << 1;
      default: exponent <= Log2Block'(offset) + (Log2Block'(offset) << 1);
    endcase
  end

  logic operand_valid;
  payload_t operand_payload;
  logic operand_trivial;
  logic signed [SumWidth-1:0] sum_re;
  logic signed [SumWidth-1:0] sum_im;

  // Multiply by the twiddle table's values, or by the three twiddles of an 8-point block
  if (Log2Block > 3) begin : g_general
    logic twiddle_valid;
    payload_t twiddle_payload;
    logic trivial;
    logic signed [TwiddleWidth-1:0] twiddle_re;
    logic signed [TwiddleWidth-1:0] twiddle_im;
    logic signed [SampleWidth:0] sample_sum;
    logic signed [TwiddleWidth:0] twiddle_difference;
    logic signed [TwiddleWidth:0] twiddle_sum;
    logic signed [TwiddleWidth-1:0] operand_twiddle_re;
    logic signed [ProductWidth-1:0] product_common;
    logic signed [ProductWidth-1:0] product_real;
    logic signed [ProductWidth-1:0] product_imaginary;

    chp_acq_fft_twiddle #(
        .Log2Block(Log2Block),
        .PayloadWidth(PayloadWidth)
    ) twiddle (
        .clk(clk),
        .rst(rst),
        .in_valid(exponent_valid),
        .in_exponent(exponent),
        .in_payload(exponent_payload),
        .out_valid(twiddle_valid),
        .out_payload(twiddle_payload),
        .out_trivial(trivial),
        .out_re(twiddle_re),
        .out_im(twiddle_im)
    );

    // Form the operand sums of the three-multiplier product

    always_ff @(posedge clk) begin
      if (rst) begin
        operand_valid <= 1'b0;
      end else begin
        operand_valid <= twiddle_valid;
      end
    end

    always_ff @(posedge clk) begin
      operand_payload <= twiddle_payload;
      operand_trivial <= trivial;
      operand_twiddle_re <= twiddle_re;
      sample_sum <= (SampleWidth + 1)'(twiddle_payload.re) + (SampleWidth + 1)'(twiddle_payload.im);
      twiddle_difference <= (TwiddleWidth + 1)'(twiddle_im) - (TwiddleWidth + 1)'(twiddle_re);
      twiddle_sum <= (TwiddleWidth + 1)'(twiddle_re) + (TwiddleWidth + 1)'(twiddle_im);
    end

    // Multiply: k1 = wr (xr + xi), k2 = xr (wi - wr), k3 = xi (wr + wi)

    chp_acq_fft_multiply #(
        .AWidth(TwiddleWidth),
        .BWidth(SampleWidth + 1)
    ) multiply_common (
        .clk(clk),
        .a(operand_twiddle_re),
        .b(sample_sum),
        .product(product_common)
    );

    chp_acq_fft_multiply #(
        .AWidth(SampleWidth),
        .BWidth(TwiddleWidth + 1)
    ) multiply_real (
        .clk(clk),
        .a(operand_payload.re),
        .b(twiddle_difference),
        .product(product_real)
    );

    chp_acq_fft_multiply #(
        .AWidth(SampleWidth),
        .BWidth(TwiddleWidth + 1)
    ) multiply_imaginary (
        .clk(clk),
        .a(operand_payload.im),
        .b(twiddle_sum),
        .product(product_imaginary)
    );

    assign sum_re = SumWidth'(product_common) - SumWidth'(product_imaginary);
    assign sum_im = SumWidth'(product_common) + SumWidth'(product_real);

  end else begin : g_eighth
    localparam int unsigned TwiddleDelay = twiddle_latency(Log2Block);

    logic [TwiddleDelay-1:0] delay_valid;
    payload_t delay_payload[TwiddleDelay];
    logic [1:0] delay_exponent[TwiddleDelay];
    logic [1:0] operand_exponent;
    logic signed [SampleWidth:0] operand_sum;
    logic signed [SampleWidth:0] operand_difference;
    logic signed [ProductWidth-1:0] upper_sum;
    logic signed [ProductWidth-1:0] lower_sum;
    logic signed [ProductWidth-1:0] upper_difference;
    logic signed [ProductWidth-1:0] lower_difference;
    logic signed [ProductWidth-1:0] scaled_sum;
    logic signed [ProductWidth-1:0] scaled_difference;
    sample_t late_re[MultiplyLatency];
    sample_t late_im[MultiplyLatency];
    logic [1:0] late_exponent[MultiplyLatency];
    logic unused;

    // Exponents of an 8-point block stay below 4
    assign unused = exponent[2];

    // Wait as long as a twiddle table would, so every block size has the same latency
    always_ff @(posedge clk) begin
      if (rst) begin
        delay_valid <= '0;
      end else begin
        delay_valid <= {delay_valid[TwiddleDelay-2:0], exponent_valid};
      end
    end

    always_ff @(posedge clk) begin
      delay_payload[0]  <= exponent_payload;
      delay_exponent[0] <= exponent[1:0];
      for (int unsigned i = 1; i < TwiddleDelay; i++) begin
        delay_payload[i]  <= delay_payload[i-1];
        delay_exponent[i] <= delay_exponent[i-1];
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        operand_valid <= 1'b0;
      end else begin
        operand_valid <= delay_valid[TwiddleDelay-1];
      end
    end

    // Form xr + xi and xi - xr, the only sums the twiddles of an 8-point block need
    always_ff @(posedge clk) begin
      operand_payload <= delay_payload[TwiddleDelay-1];
      operand_trivial <= delay_exponent[TwiddleDelay-1] == 2'd0;
      operand_exponent <= delay_exponent[TwiddleDelay-1];
      operand_sum <= (SampleWidth + 1)'(delay_payload[TwiddleDelay-1].re)
          + (SampleWidth + 1)'(delay_payload[TwiddleDelay-1].im);
      operand_difference <= (SampleWidth + 1)'(delay_payload[TwiddleDelay-1].im)
          - (SampleWidth + 1)'(delay_payload[TwiddleDelay-1].re);
    end

    // Multiply both by 23,170, the table's cos(pi/4), as shifts and adds over two stages
    always_ff @(posedge clk) begin
      upper_sum <= (ProductWidth'(operand_sum) <<< 14) + (ProductWidth'(operand_sum) <<< 12)
          + (ProductWidth'(operand_sum) <<< 11);
      lower_sum <= (ProductWidth'(operand_sum) <<< 9) + (ProductWidth'(operand_sum) <<< 7)
          + (ProductWidth'(operand_sum) <<< 1);
      upper_difference <= (ProductWidth'(operand_difference) <<< 14)
          + (ProductWidth'(operand_difference) <<< 12) + (ProductWidth'(operand_difference) <<< 11);
      lower_difference <= (ProductWidth'(operand_difference) <<< 9)
          + (ProductWidth'(operand_difference) <<< 7) + (ProductWidth'(operand_difference) <<< 1);
      scaled_sum <= upper_sum + lower_sum;
      scaled_difference <= upper_difference + lower_difference;
    end

    always_ff @(posedge clk) begin
      late_re[0] <= operand_payload.re;
      late_im[0] <= operand_payload.im;
      late_exponent[0] <= operand_exponent;
      for (int unsigned i = 1; i < MultiplyLatency; i++) begin
        late_re[i] <= late_re[i-1];
        late_im[i] <= late_im[i-1];
        late_exponent[i] <= late_exponent[i-1];
      end
    end

    // Select the products by W = (1 - j) c, -j and -(1 + j) c as the general path forms them
    always_comb begin
      unique case (late_exponent[MultiplyLatency-1])
        2'd1: begin
          sum_re = SumWidth'(scaled_sum);
          sum_im = SumWidth'(scaled_difference);
        end
        2'd2: begin
          sum_re = SumWidth'(late_im[MultiplyLatency-1]) <<< TwiddleFraction;
          sum_im = -(SumWidth'(late_re[MultiplyLatency-1]) <<< TwiddleFraction);
        end
        default: begin
          sum_re = SumWidth'(scaled_difference);
          sum_im = -SumWidth'(scaled_sum);
        end
      endcase
    end
  end

  logic [MultiplyLatency-1:0] product_valid;
  payload_t product_payload[MultiplyLatency];
  logic product_trivial[MultiplyLatency];

  always_ff @(posedge clk) begin
    if (rst) begin
      product_valid <= '0;
    end else begin
      product_valid <= {product_valid[MultiplyLatency-2:0], operand_valid};
    end
  end

  always_ff @(posedge clk) begin
    product_payload[0] <= operand_payload;
    product_trivial[0] <= operand_trivial;
    for (int unsigned i = 1; i < MultiplyLatency; i++) begin
      product_payload[i] <= product_payload[i-1];
      product_trivial[i] <= product_trivial[i-1];
    end
  end

  // Round half to even, saturate, and pass samples of twiddle one unchanged
  function automatic shaped_t round_product(logic signed [SumWidth-1:0] value);
    logic signed [SumWidth-1:0] rounded;
    logic [TwiddleFraction-1:0] dropped;
    logic up;
    logic signed [SumWidth-TwiddleFraction-1:0] quotient;
    shaped_t result;
    dropped = value[TwiddleFraction-1:0];
    quotient = value[SumWidth-1:TwiddleFraction];
    up = dropped[TwiddleFraction-1] && (dropped[TwiddleFraction-2:0] != '0 || quotient[0]);
    rounded = SumWidth'(quotient) + SumWidth'(up);
    result.saturated = rounded > SumWidth'(2 ** (SampleWidth - 1) - 1)
        || rounded < -SumWidth'(2 ** (SampleWidth - 1));
    if (!result.saturated) begin
      result.value = SampleWidth'(rounded);
    end else if (rounded < 0) begin
      result.value = {1'b1, {(SampleWidth - 1) {1'b0}}};
    end else begin
      result.value = {1'b0, {(SampleWidth - 1) {1'b1}}};
    end
    return result;
  endfunction

  shaped_t rotated_re;
  shaped_t rotated_im;
  payload_t last_payload;
  logic last_trivial;

  assign last_payload = product_payload[MultiplyLatency-1];
  assign last_trivial = product_trivial[MultiplyLatency-1];
  assign rotated_re   = round_product(sum_re);
  assign rotated_im   = round_product(sum_im);

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= product_valid[MultiplyLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    out_inverse <= last_payload.inverse;
    out_scale   <= {last_payload.scale, (Log2Points - LaterStages)'(0)};
    if (last_trivial) begin
      out_re   <= last_payload.re;
      out_im   <= last_payload.im;
      out_flag <= last_payload.flag;
    end else begin
      out_re   <= rotated_re.value;
      out_im   <= rotated_im.value;
      out_flag <= last_payload.flag | rotated_re.saturated | rotated_im.saturated;
    end
  end

endmodule
