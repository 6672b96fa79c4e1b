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

  // Dumps of each channel produced and not yet consumed or flushed
  count_t outstanding[NumChannels];
  logic [NumChannels-1:0] produced;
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

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int channel = 0; channel < NumChannels; channel++) outstanding[channel] <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        outstanding[channel] <= outstanding[channel] + count_t'(produced[channel])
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

  // Only the channel of the output dump is needed
  logic unused;
  assign unused = ^out_payload;

  // Dumps stay in order, and each is consumed before its channel's next one
  dump_consumed_in_order: assert property (@(posedge clk) disable iff (rst) dumps_ok);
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
