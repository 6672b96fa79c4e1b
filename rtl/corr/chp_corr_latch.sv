// Measurement latch registers and stream

module chp_corr_latch
  import chp_pkg::*;
#(
    parameter  int unsigned NumSlices   = 12,
    localparam int unsigned NumChannels = SlotsPerSlice * NumSlices
) (
    input logic clk,
    input logic rst,

    input logic   [NumSlices-1:0]      latch_valid,
    input logic   [NumSlices-1:0][1:0] latch_slot,
    input latch_t [NumSlices-1:0]      latch,

    // Every slot has latched the epoch sample
    input  logic start,
    output logic overrun,

    chp_stream_if.source latches
);

  localparam int unsigned IndexWidth = $clog2(NumChannels);

  // Kept packed so that synthesis builds flops, not a memory the flow would refuse
  latch_t [NumChannels-1:0] registers;
  logic streaming;
  logic [IndexWidth-1:0] index;
  logic [NumChannels-1:0] index_select;
  latch_t selected;

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int slot = 0; slot < SlotsPerSlice; slot++) begin
        if (latch_valid[slice] && int'(latch_slot[slice]) == slot) begin
          registers[slice*SlotsPerSlice+slot] <= latch[slice];
        end
      end
    end
  end

  // Select the register being sent with a one-hot select kept beside the index. It comes from flops,
  // because each of its bits fans out to a whole register.
  always_comb begin
    selected = '0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      selected |= index_select[channel] ? registers[channel] : '0;
    end
  end

  // Send one record per channel in channel order
  always_ff @(posedge clk) begin
    if (rst) begin
      streaming <= 1'b0;
      index <= '0;
      index_select <= NumChannels'(1);
      overrun <= 1'b0;
    end else begin
      overrun <= start && streaming;
      if (start) begin
        streaming <= 1'b1;
        index <= '0;
        index_select <= NumChannels'(1);
      end else if (streaming && latches.ready) begin
        if (index == IndexWidth'(NumChannels - 1)) streaming <= 1'b0;
        index <= index + 1'b1;
        index_select <= index_select << 1;
      end
    end
  end

  assign latches.valid   = streaming;
  assign latches.payload = selected;

endmodule
