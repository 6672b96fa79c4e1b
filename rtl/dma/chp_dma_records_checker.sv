// Record mover checker

module chp_dma_records_checker #(
    parameter int unsigned NumSources = 7,
    parameter logic [NumSources-1:0] HeldSources = '0,
    parameter logic [NumSources-1:0] TwoLandingSources = '0,
    parameter int unsigned Spacings[NumSources] = '{default: 32},
    parameter int unsigned HeldDeadline = 192,
    parameter int unsigned SlackWidth = 8,
    // Cycles of kept spacings and free regions after which no landing register may be late
    parameter int unsigned CalmCycles = 2048,
    localparam int unsigned SourceWidth = $clog2(NumSources)
) (
    input logic clk,
    input logic local_rst,
    input logic accepting,

    input logic [NumSources-1:0] source_valid,
    input logic [NumSources-1:0] landing_take,
    input logic [NumSources-1:0] landing_full,
    input logic [NumSources-1:0] landing_free,
    input logic [NumSources-1:0] move_done,
    input logic [NumSources-1:0] landing_killed,
    input logic [NumSources-1:0] room,

    input logic [NumSources-1:0][SlackWidth-1:0] slack,
    input logic [NumSources-1:0][SlackWidth-1:0] spare_slack,
    input logic [NumSources-1:0][SlackWidth-1:0] since_last,
    input logic [NumSources-1:0][SlackWidth-1:0] pick_slack,

    input logic [NumSources-1:0] move_candidate,
    input logic [NumSources-1:0] turn,
    input logic [NumSources-1:0] due,
    input logic [NumSources-1:0] others_busy,
    input logic                  move_start,
    input logic [SourceWidth-1:0] move_pick
);

  localparam int unsigned SlackLimit = (1 << SlackWidth) - 1;
  localparam int unsigned CalmWidth = $clog2(CalmCycles + 1);

  // Count the cycles since a source last came before its spacing or a region was full. A source
  // with a second landing register may send two records in one spacing.
  logic [NumSources-1:0][15:0] since_record;
  logic [NumSources-1:0][15:0] since_before;
  logic [NumSources-1:0] early;
  logic [CalmWidth-1:0] calm;

  for (genvar s = 0; s < NumSources; s++) begin : g_spacing
    assign early[s] = !HeldSources[s] && source_valid[s] && accepting
        && (TwoLandingSources[s] ? since_before[s] : since_record[s]) < 16'(Spacings[s]);

    always_ff @(posedge clk) begin
      if (local_rst) begin
        since_record[s] <= '1;
        since_before[s] <= '1;
      end else if (source_valid[s] && accepting && !HeldSources[s]) begin
        since_record[s] <= 16'd1;
        since_before[s] <= since_record[s] == '1 ? '1 : since_record[s] + 1'b1;
      end else begin
        since_record[s] <= since_record[s] == '1 ? '1 : since_record[s] + 1'b1;
        since_before[s] <= since_before[s] == '1 ? '1 : since_before[s] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (local_rst || early != '0 || (~room & ~HeldSources) != '0) begin
      calm <= '0;
    end else if (calm != CalmWidth'(CalmCycles)) begin
      calm <= calm + 1'b1;
    end
  end

  // Least time left of the movable registers
  function automatic logic [SlackWidth-1:0] min_slack();
    logic [SlackWidth-1:0] least;
    least = '1;
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (move_candidate[s] && due[s] && pick_slack[s] < least) least = pick_slack[s];
    end
    return least;
  endfunction

  // Check the picks
  a_pick_full :
  assert property (@(posedge clk) disable iff (local_rst)
    move_start |-> move_candidate[move_pick] && landing_full[move_pick])
  else $error("%m: move of source %0d, whose landing register is empty or not movable", move_pick);

  a_late_first :
  assert property (@(posedge clk) disable iff (local_rst)
    move_start && turn != '0 |-> turn[move_pick])
  else $error("%m: source %0d moved while a late landing register waits", move_pick);

  a_least_time_left :
  assert property (@(posedge clk) disable iff (local_rst)
    move_start && turn == '0 && due[move_pick] |-> pick_slack[move_pick] == min_slack())
  else $error("%m: source %0d moved before a register with less time left", move_pick);

  a_held_waits :
  assert property (@(posedge clk) disable iff (local_rst)
    move_start && HeldSources[move_pick] |-> due[move_pick] || !others_busy[move_pick]
                                             || turn[move_pick])
  else $error("%m: held source %0d moved before its spacing while the DMA holds other records",
              move_pick);

  for (genvar s = 0; s < NumSources; s++) begin : g_source
    localparam int unsigned Load = HeldSources[s] ? Spacings[s] + HeldDeadline - 1 : Spacings[s] - 1;
    localparam int unsigned Reload = Load < SlackLimit ? Load : SlackLimit;

    // Check the countdowns of sources whose spacing fits them
    if (Reload < SlackLimit) begin : g_bounded
      a_slack_bound :
      assert property (@(posedge clk) disable iff (local_rst)
        32'(slack[s]) <= Reload && 32'(spare_slack[s]) <= Reload
        && 32'(since_last[s]) <= Reload)
      else $error("%m: countdown of source %0d beyond its spacing", s);
    end

    a_counts_down :
    assert property (@(posedge clk) disable iff (local_rst)
      !(source_valid[s] && accepting) && !landing_take[s]
      |=> since_last[s] <= $past(since_last[s]) && spare_slack[s] <= $past(spare_slack[s]))
    else $error("%m: countdown of source %0d rose without a record", s);

    // Check that a full landing register is never written
    a_no_overwrite :
    assert property (@(posedge clk) disable iff (local_rst)
      landing_take[s] |-> HeldSources[s] ? !landing_full[s] : landing_free[s])
    else $error("%m: record of source %0d taken into a full landing register", s);

    // Check the bound: with every source at its spacing and no region full for a while, every
    // landing register empties before its source's next record can come
    a_no_late_register :
    assert property (@(posedge clk) disable iff (local_rst)
      calm == CalmWidth'(CalmCycles) && !HeldSources[s] && landing_full[s] && !landing_killed[s]
      |-> slack[s] != '0 || move_done[s])
    else $error("%m: landing register of source %0d past its deadline within the spacings", s);
  end

endmodule

bind chp_dma_records chp_dma_records_checker #(
    .NumSources(NumSources),
    .HeldSources(HeldSources),
    .TwoLandingSources(TwoLandingSources),
    .Spacings(Spacings),
    .HeldDeadline(HeldDeadline),
    .SlackWidth(SlackWidth)
) records_checker (
    .clk(clk),
    .local_rst(local_rst),
    .accepting(accepting),
    .source_valid(source_valid),
    .landing_take(landing_take),
    .landing_full(landing_full),
    .landing_free(landing_free),
    .move_done(move_done),
    .landing_killed(landing_killed),
    .room(room),
    .slack(slack),
    .spare_slack(spare_slack),
    .since_last(since_last),
    .pick_slack(pick_slack),
    .move_candidate(move_candidate),
    .turn(turn),
    .due(due),
    .others_busy(others_busy),
    .move_start(move_start),
    .move_pick(move_pick)
);
