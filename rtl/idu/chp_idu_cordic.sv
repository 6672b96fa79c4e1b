// Vectoring CORDIC on a ring of stages

module chp_idu_cordic #(
    parameter int unsigned InputWidth = 24,
    parameter int unsigned TagWidth   = 8
) (
    input logic clk,
    input logic rst,

    input  logic                         in_valid,
    output logic                         in_ready,
    input  logic                         in_linear,
    input  logic signed [InputWidth-1:0] in_x,
    input  logic signed [InputWidth-1:0] in_y,
    input  logic        [  TagWidth-1:0] in_tag,

    output logic                         out_valid,
    output logic        [  TagWidth-1:0] out_tag,
    output logic signed [          15:0] out_angle,
    output logic signed [InputWidth-1:0] out_magnitude,
    output logic signed [          17:0] out_ratio
);

  localparam int unsigned Iterations = 16;
  localparam int unsigned Stages = 8;
  localparam int unsigned Passes = Iterations / Stages;
  localparam int unsigned PassWidth = $clog2(Passes);
  localparam int unsigned GuardBits = 2;
  localparam int unsigned PathWidth = InputWidth + GuardBits;
  localparam int unsigned AngleWidth = 18;
  localparam int unsigned AngleFraction = 2;

  typedef logic signed [PathWidth-1:0] path_t;
  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic [PassWidth-1:0] pass_t;

  typedef struct packed {
    pass_t pass;
    logic linear;
    logic [TagWidth-1:0] tag;
    path_t x;
    path_t y;
    angle_t z;
  } step_t;

  localparam pass_t LastPass = pass_t'(Passes - 1);

  // Angles of atan(2^-i) in 2^-18 cycle
  localparam angle_t AtanTable[Iterations] = '{
      18'd32768,
      18'd19344,
      18'd10221,
      18'd5188,
      18'd2604,
      18'd1303,
      18'd652,
      18'd326,
      18'd163,
      18'd81,
      18'd41,
      18'd20,
      18'd10,
      18'd5,
      18'd3,
      18'd1
  };
  localparam angle_t HalfCycle = angle_t'(1) << (AngleWidth - 1);

  // Register 0 holds a new operation, register i the input of stage i, register Stages the output
  logic valid_q[Stages+1];
  step_t step_q[Stages+1];
  logic take_back;
  logic stage_valid[Stages];
  step_t stage_in[Stages];

  // Stage 0 takes an operation back from the end of the ring until its last pass. A new operation
  // must not land in register 0 in that cycle, so in_ready is low in the cycle before.
  assign take_back = valid_q[Stages] && step_q[Stages].pass != LastPass;
  assign in_ready  = !(valid_q[Stages-1] && step_q[Stages-1].pass != LastPass);

  always_comb begin
    for (int i = 0; i < Stages; i++) begin
      stage_valid[i] = valid_q[i];
      stage_in[i] = step_q[i];
    end
    if (take_back) begin
      stage_valid[0] = 1'b1;
      stage_in[0] = step_q[Stages];
      stage_in[0].pass = step_q[Stages].pass + 1'b1;
    end
  end

  // Fold the left half plane and add guard bits
  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    path_t x_wide;
    path_t y_wide;
    x_wide = path_t'(in_x) <<< GuardBits;
    y_wide = path_t'(in_y) <<< GuardBits;
    step_q[0].pass <= '0;
    step_q[0].linear <= in_linear;
    step_q[0].tag <= in_tag;
    if (!in_linear && in_x < 0) begin
      step_q[0].x <= -x_wide;
      step_q[0].y <= -y_wide;
      step_q[0].z <= HalfCycle;
    end else begin
      step_q[0].x <= x_wide;
      step_q[0].y <= y_wide;
      step_q[0].z <= '0;
    end
  end

  // Run iteration pass * Stages + i in stage i
  for (genvar i = 0; i < Stages; i++) begin : gen_stage
    always_ff @(posedge clk) begin
      if (rst) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= stage_valid[i];
      end
    end

    // Linear vectoring never moves x, so x is its own divisor and both modes share the y update
    always_ff @(posedge clk) begin
      step_t  current;
      path_t  x_shifted;
      path_t  y_shifted;
      angle_t angle_step;
      logic   down;
      current = stage_in[i];
      x_shifted = current.x >>> i;
      y_shifted = current.y >>> i;
      angle_step = current.linear ? angle_t'(1) << (Iterations - 1 - i) : AtanTable[i];
      for (int unsigned pass = 1; pass < Passes; pass++) begin
        if (current.pass == pass_t'(pass)) begin
          x_shifted = current.x >>> (pass * Stages + i);
          y_shifted = current.y >>> (pass * Stages + i);
          angle_step = current.linear ? angle_t'(1) << (Iterations - 1 - pass * Stages - i)
                                      : AtanTable[pass*Stages+i];
        end
      end
      down = !current.y[PathWidth-1];
      step_q[i+1].pass <= current.pass;
      step_q[i+1].linear <= current.linear;
      step_q[i+1].tag <= current.tag;
      if (current.linear) begin
        step_q[i+1].x <= current.x;
      end else begin
        step_q[i+1].x <= down ? current.x + y_shifted : current.x - y_shifted;
      end
      step_q[i+1].y <= down ? current.y - x_shifted : current.y + x_shifted;
      step_q[i+1].z <= down ? current.z + angle_step : current.z - angle_step;
    end
  end

  // Round the angle and drop the guard bits after the last pass
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[Stages] && step_q[Stages].pass == LastPass;
    end
  end

  always_ff @(posedge clk) begin
    out_tag <= step_q[Stages].tag;
    out_angle <= 16'((step_q[Stages].z + (angle_t'(1) << (AngleFraction - 1))) >> AngleFraction);
    out_magnitude <= InputWidth'(step_q[Stages].x >>> GuardBits);
    out_ratio <= step_q[Stages].z;
  end

endmodule
