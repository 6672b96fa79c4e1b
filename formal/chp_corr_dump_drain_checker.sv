// Correlator dump drain bounds

module chp_corr_dump_drain_checker
  import chp_pkg::*;
#(
    parameter  int unsigned NumSlices     = 1,
    parameter  int unsigned MinCodeLength = 48,
    localparam int unsigned NumChannels   = SlotsPerSlice * NumSlices,
    localparam int unsigned IndexWidth    = $clog2(NumChannels),
    localparam int unsigned ReadyWindow   = 32,
    localparam int unsigned WaitWidth     = $clog2(ReadyWindow),
    localparam int unsigned TickSpacing   = 4,
    localparam int unsigned DumpSpacing   = TickSpacing * (MinCodeLength - 1),
    localparam int unsigned AgeWidth      = 8
) (
    input logic                            clk,
    input logic                            rst,
    input logic     [  NumSlices-1:0]      dump_valid,
    input logic     [  NumSlices-1:0][1:0] dump_slot,
    input logic     [NumChannels-1:0]      full,
    input dump_t    [NumChannels-1:0]      registers,
    input logic     [ IndexWidth-1:0]      last_served,
    input logic                            copy_valid,
    input logic     [NumChannels-1:0]      copy_select,
    input logic                            out_valid,
    input channel_t                        out_channel,
    input logic     [  WaitWidth-1:0]      ready_wait,
    input logic                            dumps_ok,
    input logic                            tracked_ok
);

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [AgeWidth+1:0] bound_t;

  localparam age_t AgeMax = '1;

  // A dump waits for at most one output stage and one pick of every channel, each within the ready
  // window plus the take and copy cycles
  localparam int unsigned PickCycles = ReadyWindow + 3;
  localparam int unsigned DrainBound = 1 + ReadyWindow + PickCycles * NumChannels;

  if (DrainBound >= DumpSpacing) begin : gen_bound_check
    $error("chp_corr_dump_drain_checker: the drain bound does not fit within the dump spacing");
  end

  // Cycles since each channel's last dump, saturating
  age_t age[NumChannels];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < NumChannels; channel++) age[channel] <= AgeMax;
    end else begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int slot = 0; slot < SlotsPerSlice; slot++) begin
          if (dump_valid[slice] && int'(dump_slot[slice]) == slot) begin
            age[slice*SlotsPerSlice+slot] <= age_t'(1);
          end else if (age[slice*SlotsPerSlice+slot] != AgeMax) begin
            age[slice*SlotsPerSlice+slot] <= age[slice*SlotsPerSlice+slot] + 1'b1;
          end
        end
      end
    end
  end

  // Take the slices' dump spacing as given, proved on its own in the dump_spacing task
  logic spacing_ok;

  always_comb begin
    spacing_ok = 1'b1;
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (dump_valid[slice]
          && age[slice*SlotsPerSlice+int'(dump_slot[slice])] < age_t'(DumpSpacing)) begin
        spacing_ok = 1'b0;
      end
    end
  end

  dump_spacing_assumed :
  assume property (@(posedge clk) rst || spacing_ok);

  // Bound the time each stored dump still needs: the rest of the output stage, then one pick for
  // every channel up to and including its own in round-robin order
  bound_t stage_left;
  logic   copy_ok;
  logic   stage_ok;
  logic   registers_ok;
  logic   drain_ok;

  always_comb begin
    if (out_valid) stage_left = bound_t'(ReadyWindow) - bound_t'(ready_wait);
    else if (copy_valid) stage_left = bound_t'(ReadyWindow + 1);
    else stage_left = '0;
    stage_ok = !out_valid || (out_channel == channel_t'(last_served)
        && bound_t'(age[last_served]) + stage_left <= bound_t'(DrainBound - 1));
    copy_ok = !copy_valid || (!out_valid && copy_select == NumChannels'(1) << last_served
        && registers[last_served].channel == channel_t'(last_served)
        && bound_t'(age[last_served]) + stage_left <= bound_t'(DrainBound - 1));
    registers_ok = 1'b1;
    drain_ok = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      logic [IndexWidth-1:0] distance;
      distance = IndexWidth'(channel) - last_served - 1'b1;
      if (full[channel]) begin
        if (registers[channel].channel != channel_t'(channel)) registers_ok = 1'b0;
        if (bound_t'(age[channel]) + stage_left
            + bound_t'(PickCycles) * (bound_t'(distance) + 1'b1) > bound_t'(DrainBound)) begin
          drain_ok = 1'b0;
        end
      end
    end
  end

  // Only the channel of each stored dump is needed
  logic unused;
  assign unused = ^registers;

  // Prove the order invariant together with the drain bounds that make it inductive
  dump_order_inductive :
  assert property (@(posedge clk) disable iff (rst)
    dumps_ok && tracked_ok && stage_ok && copy_ok && registers_ok && drain_ok);

endmodule

bind chp_corr chp_corr_dump_drain_checker #(
    .NumSlices(NumSlices)
) drain_invariants (
    .clk(clk),
    .rst(rst),
    .dump_valid(dump_valid),
    .dump_slot(dump_slot),
    .full(dump_full),
    .registers(collector.registers),
    .last_served(collector.last_served),
    .copy_valid(collector.copy_valid),
    .copy_select(collector.copy_select),
    .out_valid(dumps.valid),
    .out_channel(dumps.payload.channel),
    .ready_wait(formal_env.ready_wait),
    .dumps_ok(dump_invariants.dumps_ok),
    .tracked_ok(dump_invariants.tracked_ok)
);
