// Correlator dump spacing

module chp_corr_dump_spacing_checker
  import chp_pkg::*;
#(
    parameter  int unsigned MinCodeLength = 48,
    localparam int unsigned CountWidth    = $clog2(MinCodeLength + 1),
    localparam int unsigned TickSpacing   = 4,
    localparam int unsigned DumpSpacing   = TickSpacing * (MinCodeLength - 1),
    localparam int unsigned AgeWidth      = 8,
    localparam int unsigned PipeDepth     = 3
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  tick,
    input logic                  proc_valid,
    input logic [           1:0] proc_slot,
    input logic                  boundary,
    input logic [CountWidth-1:0] since_epoch [SlotsPerSlice],
    input logic                  stage1_valid,
    input logic                  stage1_dump,
    input logic [           1:0] stage1_slot,
    input logic                  stage2_valid,
    input logic                  stage2_dump,
    input logic [           1:0] stage2_slot,
    input logic                  stage3_valid,
    input logic                  stage3_dump,
    input logic [           1:0] stage3_slot,
    input logic                  dump_valid,
    input logic [           1:0] dump_slot
);

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [2:0] phase_t;

  localparam age_t AgeMax = '1;
  localparam phase_t PhaseMax = phase_t'(TickSpacing);

  // Cycles since the last tick, since each slot's own cycle, since each slot's last code epoch and
  // since its last dump, each saturating
  phase_t tick_age;
  phase_t slot_age[SlotsPerSlice];
  age_t boundary_age[SlotsPerSlice];
  age_t dump_age[SlotsPerSlice];

  always_ff @(posedge clk) begin
    if (rst) begin
      tick_age <= PhaseMax;
      for (int slot = 0; slot < SlotsPerSlice; slot++) begin
        slot_age[slot] <= PhaseMax;
        boundary_age[slot] <= AgeMax;
        dump_age[slot] <= AgeMax;
      end
    end else begin
      tick_age <= tick ? phase_t'(1) : (tick_age == PhaseMax ? PhaseMax : tick_age + 1'b1);
      for (int slot = 0; slot < SlotsPerSlice; slot++) begin
        if (proc_valid && int'(proc_slot) == slot) slot_age[slot] <= phase_t'(1);
        else if (slot_age[slot] != PhaseMax) slot_age[slot] <= slot_age[slot] + 1'b1;
        if (boundary && int'(proc_slot) == slot) boundary_age[slot] <= age_t'(1);
        else if (boundary_age[slot] != AgeMax) boundary_age[slot] <= boundary_age[slot] + 1'b1;
        if (dump_valid && int'(dump_slot) == slot) dump_age[slot] <= age_t'(1);
        else if (dump_age[slot] != AgeMax) dump_age[slot] <= dump_age[slot] + 1'b1;
      end
    end
  end

  // Restate the environment's tick spacing on this counter. Both follow the same ticks from the
  // same reset, so this adds no constraint, and the proof need not relate the two counters.
  slice_tick_spacing :
  assume property (@(posedge clk) rst || !tick || tick_age == PhaseMax);

  // Check the tick phase, each slot's place in it, and the epoch and dump ages
  logic phase_ok;
  logic slot_ok;
  logic epoch_age_ok;
  logic pipe_ok;
  logic dump_age_ok;
  logic spacing_ok;

  always_comb begin
    phase_ok = tick_age != '0 && tick_age <= PhaseMax;
    if (proc_valid) begin
      if (tick_age != phase_t'(proc_slot) + 1'b1) phase_ok = 1'b0;
    end else if (tick_age != PhaseMax) begin
      phase_ok = 1'b0;
    end
  end

  // A slot whose cycle passed k cycles ago sits k slots back in the same tick window, or in an
  // earlier one
  always_comb begin
    slot_ok = 1'b1;
    for (int slot = 0; slot < SlotsPerSlice; slot++) begin
      if (slot_age[slot] == '0 || slot_age[slot] > PhaseMax) slot_ok = 1'b0;
      if (slot_age[slot] < PhaseMax) begin
        if (slot + int'(slot_age[slot]) < SlotsPerSlice) begin
          if (!proc_valid || int'(proc_slot) != slot + int'(slot_age[slot])) slot_ok = 1'b0;
        end else if (proc_valid
            && int'(proc_slot) > slot + int'(slot_age[slot]) - SlotsPerSlice) begin
          slot_ok = 1'b0;
        end
      end
    end
  end

  // Every processed sample of a slot lies at least one tick spacing after the previous one
  always_comb begin
    epoch_age_ok = 1'b1;
    for (int slot = 0; slot < SlotsPerSlice; slot++) begin
      if (since_epoch[slot] != '0 && {1'b0, boundary_age[slot]} < (AgeWidth + 1)'(TickSpacing)
          * (AgeWidth + 1)'(since_epoch[slot] - 1'b1) + (AgeWidth + 1)'(slot_age[slot])) begin
        epoch_age_ok = 1'b0;
      end
    end
  end

  // A code epoch reaches the collector as a dump exactly three cycles later
  always_comb begin
    pipe_ok = 1'b1;
    if (stage1_valid && stage1_dump && boundary_age[stage1_slot] != age_t'(1)) pipe_ok = 1'b0;
    if (stage2_valid && stage2_dump && boundary_age[stage2_slot] != age_t'(2)) pipe_ok = 1'b0;
    if (stage3_valid && stage3_dump && boundary_age[stage3_slot] != age_t'(3)) pipe_ok = 1'b0;
    for (int slot = 0; slot < SlotsPerSlice; slot++) begin
      if (boundary_age[slot] == age_t'(1)
          && !(stage1_valid && stage1_dump && int'(stage1_slot) == slot)) begin
        pipe_ok = 1'b0;
      end
      if (boundary_age[slot] == age_t'(2)
          && !(stage2_valid && stage2_dump && int'(stage2_slot) == slot)) begin
        pipe_ok = 1'b0;
      end
      if (boundary_age[slot] == age_t'(3)
          && !(stage3_valid && stage3_dump && int'(stage3_slot) == slot)) begin
        pipe_ok = 1'b0;
      end
    end
    if (dump_valid != (stage3_valid && stage3_dump) || dump_slot != stage3_slot) pipe_ok = 1'b0;
  end

  // Relate the dump age to the epoch age, before and after the epoch's dump leaves
  always_comb begin
    dump_age_ok = 1'b1;
    for (int slot = 0; slot < SlotsPerSlice; slot++) begin
      if (boundary_age[slot] == '0 || dump_age[slot] == '0) dump_age_ok = 1'b0;
      if (boundary_age[slot] > age_t'(PipeDepth)) begin
        if ({1'b0, dump_age[slot]} + (AgeWidth + 1)'(PipeDepth) < {1'b0, boundary_age[slot]}) begin
          dump_age_ok = 1'b0;
        end
      end else if ({1'b0, dump_age[slot]}
          < (AgeWidth + 1)'(DumpSpacing - PipeDepth) + {1'b0, boundary_age[slot]}) begin
        dump_age_ok = 1'b0;
      end
    end
  end

  assign spacing_ok = !dump_valid || dump_age[dump_slot] >= age_t'(DumpSpacing);

  // Dumps of one channel leave the slice at least DumpSpacing cycles apart. The phase, age and
  // pipeline terms are lemmas that make the property inductive, so they are proved with it.
  dump_spacing :
  assert property (@(posedge clk) disable iff (rst)
    spacing_ok && phase_ok && slot_ok && epoch_age_ok && pipe_ok && dump_age_ok);

endmodule

bind chp_corr_slice chp_corr_dump_spacing_checker spacing_invariants (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .proc_valid(proc_valid),
    .proc_slot(proc_slot),
    .boundary(boundary),
    .since_epoch(code_env.since_epoch),
    .stage1_valid(stage1_valid),
    .stage1_dump(stage1.dump),
    .stage1_slot(stage1.slot),
    .stage2_valid(datapath.stage2_valid),
    .stage2_dump(datapath.stage2.dump),
    .stage2_slot(datapath.stage2.slot),
    .stage3_valid(datapath.stage3_valid),
    .stage3_dump(datapath.stage3.dump),
    .stage3_slot(datapath.stage3.slot),
    .dump_valid(dump_valid),
    .dump_slot(dump_slot)
);
