// Dump registers and collector

module chp_corr_collector
  import chp_pkg::*;
#(
    parameter  int unsigned NumSlices   = 12,
    localparam int unsigned NumChannels = SlotsPerSlice * NumSlices
) (
    input logic clk,
    input logic rst,

    // Finished dumps and flushes, one of each per slice and cycle
    input logic  [NumSlices-1:0]      dump_valid,
    input logic  [NumSlices-1:0][1:0] dump_slot,
    input dump_t [NumSlices-1:0]      dump,
    input logic  [NumSlices-1:0]      flush_valid,
    input logic  [NumSlices-1:0][1:0] flush_slot,

    // Dump dropped because the channel's register was full
    output logic [NumChannels-1:0] overrun,
    // Channel whose register is full, for the checkers
    output logic [NumChannels-1:0] full,

    chp_stream_if.source dumps
);

  localparam int unsigned IndexWidth = $clog2(NumChannels);

  // Kept packed so that synthesis builds flops, not a memory the flow would refuse
  dump_t [NumChannels-1:0] registers;
  logic [IndexWidth-1:0] last_served;
  logic found;
  logic [IndexWidth-1:0] pick;
  logic take;
  logic copy_valid;
  logic [NumChannels-1:0] copy_select;
  dump_t out_payload;
  dump_t picked;
  logic out_valid;
  logic [NumChannels-1:0] arriving;
  logic [NumChannels-1:0] accepted;

  chp_corr_pick #(
      .Width(NumChannels)
  ) picker (
      .requests(full),
      .last(last_served),
      .found(found),
      .index(pick)
  );

  // Take the next full register only into an empty output stage. The sink's ready must not reach the
  // register enables, because it would drive a fan-out of several hundred flops late in the cycle.
  // One dump every three cycles is far above what the integration unit takes.
  assign take = found && !out_valid && !copy_valid;

  // Find the dumps arriving this cycle and those that get a register, which must be free
  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int slot = 0; slot < SlotsPerSlice; slot++) begin
        arriving[slice*SlotsPerSlice+slot] = dump_valid[slice] && int'(dump_slot[slice]) == slot;
      end
    end
  end

  assign accepted = arriving & ~full;

  always_ff @(posedge clk) begin
    if (rst) begin
      full <= '0;
      overrun <= '0;
      out_valid <= 1'b0;
      copy_valid <= 1'b0;
      last_served <= IndexWidth'(NumChannels - 1);
    end else begin
      if (dumps.ready) out_valid <= 1'b0;
      if (copy_valid) out_valid <= 1'b1;
      copy_valid <= take;
      if (take) begin
        full[pick]  <= 1'b0;
        last_served <= pick;
      end

      // Flush aborted channels
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (flush_valid[slice]) full[slice*SlotsPerSlice+int'(flush_slot[slice])] <= 1'b0;
      end

      // Mark stored dumps, and count those that find the register still full
      overrun <= arriving & ~accepted;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (accepted[channel]) full[channel] <= 1'b1;
      end
    end
  end

  // Copy the taken register one cycle after its take, with a registered one-hot select. The select
  // then comes from flops rather than the picker, because it fans out to every register bit. The
  // register cannot be written again before the copy, since it was full in the take cycle.
  always_ff @(posedge clk) copy_select <= NumChannels'(1) << pick;

  always_comb begin
    picked = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      picked |= copy_select[channel] ? registers[channel] : '0;
    end
  end

  // Capture dumps into free registers and hand the taken one out
  always_ff @(posedge clk) begin
    if (copy_valid) out_payload <= picked;
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int slot = 0; slot < SlotsPerSlice; slot++) begin
        if (accepted[slice*SlotsPerSlice+slot]) registers[slice*SlotsPerSlice+slot] <= dump[slice];
      end
    end
  end

  assign dumps.valid   = out_valid;
  assign dumps.payload = out_payload;

endmodule
