// CORDIC unit test

module tb_idu_cordic;

  localparam int unsigned InputWidth = 24;
  localparam int unsigned TagWidth = 16;
  localparam real Pi = 3.14159265358979323846;
  localparam real CordicGain = 1.6467602581210654;

  // Error bounds stated in doc/tracking.rst
  localparam real AngleBound = 3.0;
  localparam real MagnitudeRelativeBound = 1.0 / 16384.0;
  localparam real MagnitudeAbsoluteBound = 4.0;
  localparam real RatioBound = 1.25;

  // An operation comes back to the ring entry this many cycles after it is taken
  localparam int unsigned RingCycles = 8;

  typedef struct {
    logic linear;
    int x;
    int y;
    int tag;
  } operation_t;

  typedef struct {
    int angle;
    int magnitude;
    int ratio;
  } result_t;

  logic clk = 1'b0;
  logic rst;
  logic in_valid;
  logic in_ready;
  logic in_linear;
  logic signed [InputWidth-1:0] in_x;
  logic signed [InputWidth-1:0] in_y;
  logic [TagWidth-1:0] in_tag;
  logic out_valid;
  logic [TagWidth-1:0] out_tag;
  logic signed [15:0] out_angle;
  logic signed [InputWidth-1:0] out_magnitude;
  logic signed [17:0] out_ratio;

  operation_t pending[$];
  int operations;
  int checked;
  int errors;
  int total_operations;
  logic [RingCycles-1:0] taken_history;
  int busy_cycles;
  real worst_angle;
  real worst_magnitude;
  real worst_ratio;

  always #5 clk = ~clk;

  chp_idu_cordic #(
    .InputWidth(InputWidth),
    .TagWidth(TagWidth)
  ) dut (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_linear(in_linear),
    .in_x(in_x),
    .in_y(in_y),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_tag(out_tag),
    .out_angle(out_angle),
    .out_magnitude(out_magnitude),
    .out_ratio(out_ratio)
  );

  // Bit-exact model of the iteration
  function automatic result_t model(operation_t op);
    longint x;
    longint y;
    longint divisor;
    longint z;
    longint x_next;
    longint table_angle[16] = '{32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41, 20,
                                10, 5, 3, 1};
    result_t result;
    x = longint'(op.x) * 4;
    y = longint'(op.y) * 4;
    divisor = x;
    z = 0;
    if (!op.linear && x < 0) begin
      x = -x;
      y = -y;
      z = 131072;
    end
    for (int i = 0; i < 16; i++) begin
      if (op.linear) begin
        if (y >= 0) begin
          y = y - (divisor >>> i);
          z = z + (longint'(1) << (15 - i));
        end else begin
          y = y + (divisor >>> i);
          z = z - (longint'(1) << (15 - i));
        end
      end else if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        x = x_next;
        z = z + table_angle[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        x = x_next;
        z = z - table_angle[i];
      end
    end
    result.ratio = int'(z);
    z = ((z + 2) >>> 2) & 64'hFFFF;
    result.angle = (z >= 32768) ? int'(z) - 65536 : int'(z);
    result.magnitude = int'(x >>> 2);
    return result;
  endfunction

  // Normalized operand, largest magnitude between 2^19 and 2^20
  function automatic operation_t random_operation(int tag);
    operation_t op;
    int longer;
    int shorter;
    op.tag = tag;
    op.linear = ($urandom_range(1, 0) == 1);
    longer = $urandom_range(1 << 20 - 1, 1 << 19);
    shorter = $urandom_range(1 << 20 - 1, 0);
    if (op.linear) begin
      op.x = longer;
      op.y = $urandom_range(longer, 0);
      if ($urandom_range(1, 0) == 1) op.y = -op.y;
    end else begin
      op.x = longer;
      op.y = shorter;
      if ($urandom_range(1, 0) == 1) begin
        op.x = shorter;
        op.y = longer;
      end
      if ($urandom_range(1, 0) == 1) op.x = -op.x;
      if ($urandom_range(1, 0) == 1) op.y = -op.y;
      // Axis and diagonal corners
      case ($urandom_range(15, 0))
        0: begin
          op.x = ($urandom_range(1, 0) == 1) ? longer : -longer;
          op.y = 0;
        end
        1: begin
          op.x = 0;
          op.y = ($urandom_range(1, 0) == 1) ? longer : -longer;
        end
        2: begin
          op.x = ($urandom_range(1, 0) == 1) ? longer : -longer;
          op.y = op.x;
        end
        3: begin
          op.x = ($urandom_range(1, 0) == 1) ? longer : -longer;
          op.y = -op.x;
        end
        default: ;
      endcase
    end
    return op;
  endfunction

  function automatic real absolute(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED: %s", message);
  endtask

  // Compare against the bit-exact model and real arithmetic
  task automatic check_result(operation_t op);
    result_t expected;
    real exact;
    real error;
    expected = model(op);
    if (out_tag != TagWidth'(op.tag)) begin
      fail($sformatf("tag %0d seen, %0d expected", out_tag, op.tag));
      return;
    end
    if (op.linear) begin
      if (int'(out_ratio) != expected.ratio) begin
        fail($sformatf("ratio of %0d/%0d: %0d seen, model %0d", op.y, op.x, out_ratio, expected.ratio));
      end
      exact = real'(op.y) / real'(op.x) * 32768.0;
      error = absolute(real'(out_ratio) - exact);
      if (error > worst_ratio) worst_ratio = error;
      if (error > RatioBound) begin
        fail($sformatf("ratio of %0d/%0d off by %f LSB", op.y, op.x, error));
      end
    end else begin
      if (int'(out_angle) != expected.angle || int'(out_magnitude) != expected.magnitude) begin
        fail($sformatf("vector (%0d, %0d): angle %0d magnitude %0d seen, model %0d %0d", op.x, op.y,
                       out_angle, out_magnitude, expected.angle, expected.magnitude));
      end
      exact = $atan2(real'(op.y), real'(op.x)) / (2.0 * Pi) * 65536.0;
      error = real'(out_angle) - exact;
      while (error > 32768.0) error = error - 65536.0;
      while (error < -32768.0) error = error + 65536.0;
      error = absolute(error);
      if (error > worst_angle) worst_angle = error;
      if (error > AngleBound) begin
        fail($sformatf("angle of (%0d, %0d) off by %f LSB", op.x, op.y, error));
      end
      exact = CordicGain * $sqrt(real'(op.x) * real'(op.x) + real'(op.y) * real'(op.y));
      error = absolute(real'(out_magnitude) - exact);
      if (error > worst_magnitude) worst_magnitude = error;
      if (error > MagnitudeRelativeBound * exact + MagnitudeAbsoluteBound) begin
        fail($sformatf("magnitude of (%0d, %0d) off by %f", op.x, op.y, error));
      end
    end
    checked++;
  endtask

  // Check every result in issue order
  always @(posedge clk) begin
    if (!rst && out_valid) begin
      if (pending.size() == 0) begin
        fail("result with no operation outstanding");
      end else begin
        check_result(pending.pop_front());
      end
    end
  end

  // Check that the ring refuses exactly the cycles in which an operation taken 8 cycles earlier
  // comes back to its entry
  always @(posedge clk) begin
    if (rst) begin
      taken_history <= '0;
    end else begin
      if (in_ready !== !taken_history[RingCycles-1]) begin
        fail($sformatf("in_ready %b with an operation %staken %0d cycles earlier", in_ready,
                       taken_history[RingCycles-1] ? "" : "not ", RingCycles));
      end
      if (!in_ready) busy_cycles++;
      taken_history <= {taken_history[RingCycles-2:0], in_valid && in_ready};
    end
  end

  // Offer an operation in every cycle that the ring takes one, less the gaps
  task automatic drive(int count, int gap_percent);
    int n;
    n = 0;
    while (n < count) begin
      operation_t op;
      @(negedge clk);
      if (!in_ready || $urandom_range(99, 0) < gap_percent) begin
        in_valid = 1'b0;
        in_x = InputWidth'($urandom);
        in_y = InputWidth'($urandom);
      end else begin
        n++;
        op = random_operation(operations);
        operations++;
        in_valid = 1'b1;
        in_linear = op.linear;
        in_x = InputWidth'(op.x);
        in_y = InputWidth'(op.y);
        in_tag = TagWidth'(op.tag);
        pending.push_back(op);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  initial begin
    int seed_operations;
    total_operations = 200_000;
    if ($value$plusargs("operations=%d", seed_operations)) total_operations = seed_operations;
    worst_angle = 0.0;
    worst_magnitude = 0.0;
    worst_ratio = 0.0;
    rst = 1'b1;
    in_valid = 1'b0;
    in_linear = 1'b0;
    in_x = '0;
    in_y = '0;
    in_tag = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Back-to-back operations
    $display("cordic: %0d operations at the ring's full rate", total_operations / 2);
    drive(total_operations / 2, 0);
    repeat (24) @(negedge clk);

    // Reset with operations in flight, then an operation in the first cycle after it
    $display("cordic: reset in mid-traffic");
    drive(10, 0);
    rst = 1'b1;
    pending.delete();
    @(negedge clk);
    rst = 1'b0;
    if (in_ready !== 1'b1) fail("operation refused in the first cycle after reset");
    drive(total_operations / 2, 30);
    repeat (24) @(negedge clk);

    if (pending.size() != 0) fail($sformatf("%0d operations never returned", pending.size()));
    $display("cordic: %0d cycles refused while an operation came back", busy_cycles);
    $display("cordic: %0d results checked, worst angle %f LSB, magnitude %f, ratio %f LSB", checked,
             worst_angle, worst_magnitude, worst_ratio);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (4_000_000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
