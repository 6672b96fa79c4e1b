// Correlator dump invariants

module chp_corr_dump_invariant_checker
  import chp_pkg::*;
#(
  parameter int unsigned NumSlices = 12,
  localparam int unsigned NumChannels = SlotsPerSlice * NumSlices,
  localparam int unsigned IndexWidth = $clog2(NumChannels)
) (
  input logic                        clk,
  input logic                        rst,
  input logic [NumSlices-1:0]        dump_valid,
  input logic [NumSlices-1:0][1:0]   dump_slot,
  input logic [NumSlices-1:0]        flush_valid,
  input logic [NumSlices-1:0][1:0]   flush_slot,
  input logic [NumChannels-1:0]      full,
  input logic                        take,
  input logic [IndexWidth-1:0]       pick,
  input logic                        copy_valid,
  input logic [NumChannels-1:0]      copy_select,
  input logic                        out_valid,
  input logic                        out_ready,
  input dump_t                       out_payload
);

  typedef logic [1:0] count_t;

  // The integration unit takes a dump at most every 32 cycles, and the collector offers the next
  // one 3 cycles after an accept, so the unit accepts an offered dump within 29 cycles
  localparam int unsigned TakeCycles = 32;
  localparam int unsigned OfferWait = TakeCycles - 3;
  localparam int unsigned SpacingBound = TakeCycles * NumChannels;
  localparam int unsigned AgeWidth = $clog2(SpacingBound + 1);

  typedef logic [AgeWidth-1:0] age_t;

  // Dumps of each channel stored and not yet consumed or flushed
  count_t outstanding[NumChannels];
  logic [NumChannels-1:0] produced;
  logic [NumChannels-1:0] stored;
  logic [NumChannels-1:0] consumed;
  logic [NumChannels-1:0] dropped;
  logic dumps_ok;

  always_comb begin
    produced = '0;
    dropped = '0;
    consumed = '0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      int channel;
      channel = slice * SlotsPerSlice + int'(dump_slot[slice]);
      if (dump_valid[slice]) produced[channel] = 1'b1;
      channel = slice * SlotsPerSlice + int'(flush_slot[slice]);
      if (flush_valid[slice] && full[channel] && !(take && int'(pick) == channel)) begin
        dropped[channel] = 1'b1;
      end
    end
    if (out_valid && out_ready && int'(out_payload.channel) < NumChannels) begin
      consumed[IndexWidth'(out_payload.channel)] = 1'b1;
    end
  end

  // A dump that finds its register full is dropped and counted by the collector
  assign stored = produced & ~full;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < NumChannels; channel++) outstanding[channel] <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        outstanding[channel] <= outstanding[channel] + count_t'(stored[channel])
            - count_t'(consumed[channel]) - count_t'(dropped[channel]);
      end
    end
  end

  // Accept a new dump only once the previous one of its channel is consumed, at the latest in the
  // same cycle, and consume only a dump that is outstanding
  always_comb begin
    dumps_ok = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (consumed[channel] && outstanding[channel] != 2'd1) dumps_ok = 1'b0;
      if (produced[channel] && outstanding[channel] != 2'd0
          && !(outstanding[channel] == 2'd1 && consumed[channel])) begin
        dumps_ok = 1'b0;
      end
      if (outstanding[channel] > 2'd1) dumps_ok = 1'b0;
    end
  end

  // Cycles since each channel's last dump and since its register was last taken, and whether the
  // sink has kept a dump waiting longer than the integration unit does
  age_t dump_age[NumChannels];
  age_t take_age[NumChannels];
  logic [$clog2(OfferWait+1)-1:0] offer_wait;
  logic sink_late;
  logic [NumChannels-1:0] late_since;
  logic [NumChannels-1:0] settled;
  logic [NumChannels-1:0] relaxed;
  logic [NumChannels-1:0] promised;

  assign sink_late = out_valid && !out_ready && 32'(offer_wait) >= OfferWait;

  always_ff @(posedge clk) begin
    if (rst) begin
      offer_wait <= '0;
    end else if (out_valid && !out_ready) begin
      if (32'(offer_wait) < OfferWait) offer_wait <= offer_wait + 1'b1;
    end else begin
      offer_wait <= '0;
    end
  end

  // A dump is promised to leave before its channel's next one when the channel's previous dump had
  // been taken at least 32 cycles before it came, the next one comes at least SpacingBound cycles
  // after it, and the sink keeps its rate meanwhile. The promise then holds for the next dump too.
  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      promised[channel] = settled[channel] && 32'(dump_age[channel]) >= SpacingBound
          && !late_since[channel];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        dump_age[channel] <= age_t'(SpacingBound);
        take_age[channel] <= age_t'(TakeCycles);
      end
      late_since <= '0;
      settled <= '1;
      relaxed <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (produced[channel]) begin
          dump_age[channel] <= age_t'(1);
          late_since[channel] <= sink_late;
          settled[channel] <= !full[channel] && 32'(take_age[channel]) >= TakeCycles;
          relaxed[channel] <= !promised[channel];
        end else begin
          if (32'(dump_age[channel]) < SpacingBound) dump_age[channel] <= dump_age[channel] + 1'b1;
          if (sink_late) late_since[channel] <= 1'b1;
        end
        if (take && int'(pick) == channel) begin
          take_age[channel] <= age_t'(1);
        end else if (32'(take_age[channel]) < TakeCycles) begin
          take_age[channel] <= take_age[channel] + 1'b1;
        end
      end
    end
  end

  // Hold the strict order where it is promised, and elsewhere let a dump wait behind its channel's
  // next one or be dropped
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (consumed[channel] && outstanding[channel] == 2'd0) order_ok = 1'b0;
      if (outstanding[channel] > 2'd2 || (outstanding[channel] > 2'd1 && !relaxed[channel])) begin
        order_ok = 1'b0;
      end
      if (produced[channel] && promised[channel] && outstanding[channel] != 2'd0
          && !(outstanding[channel] == 2'd1 && consumed[channel])) begin
        order_ok = 1'b0;
      end
    end
  end

  // Count a channel's dump in its register, in the copy cycle and in the output stage
  logic tracked_ok;

  always_comb begin
    tracked_ok = 1'b1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (outstanding[channel] != count_t'(full[channel])
          + count_t'(copy_valid && copy_select[channel])
          + count_t'(out_valid && int'(out_payload.channel) == channel)) begin
        tracked_ok = 1'b0;
      end
    end
  end

  // Only the channel of the output dump is needed, and the strict order is read by the drain
  // checker of the proofs
  logic unused;
  assign unused = ^{out_payload, dumps_ok};

  // Dumps stay in order, and each is consumed before its channel's next one
  dump_consumed_in_order: assert property (@(posedge clk) disable iff (rst) order_ok);
  dump_held_once: assert property (@(posedge clk) disable iff (rst) tracked_ok);

endmodule

bind chp_corr chp_corr_dump_invariant_checker #(
  .NumSlices(NumSlices)
) dump_invariants (
  .clk(clk),
  .rst(rst),
  .dump_valid(dump_valid),
  .dump_slot(dump_slot),
  .flush_valid(flush_valid),
  .flush_slot(flush_slot),
  .full(dump_full),
  .take(collector.take),
  .pick(collector.pick),
  .copy_valid(collector.copy_valid),
  .copy_select(collector.copy_select),
  .out_valid(dumps.valid),
  .out_ready(dumps.ready),
  .out_payload(dumps.payload)
);
