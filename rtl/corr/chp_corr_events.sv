// Switch and abort-done events

module chp_corr_events
  import chp_pkg::*;
#(
    parameter  int unsigned NumSlices   = 12,
    localparam int unsigned NumChannels = SlotsPerSlice * NumSlices
) (
    input logic clk,
    input logic rst,

    input logic    [NumSlices-1:0] switch_in_valid,
    input switch_t [NumSlices-1:0] switch_in,
    input logic    [NumSlices-1:0] abort_in_valid,
    input switch_t [NumSlices-1:0] abort_in,

    output logic    switch_valid,
    output switch_t switch_event,
    output logic    abort_done_valid,
    output switch_t abort_done,

    // An event found its channel's previous event still waiting, for the checkers
    output logic lost
);

  localparam int unsigned IndexWidth = $clog2(NumChannels);

  logic [NumChannels-1:0] switch_pending;
  logic [NumChannels-1:0] abort_pending;
  switch_t switch_store[NumChannels];
  switch_t abort_store[NumChannels];
  logic [IndexWidth-1:0] switch_last;
  logic [IndexWidth-1:0] abort_last;
  logic switch_found;
  logic abort_found;
  logic [IndexWidth-1:0] switch_pick;
  logic [IndexWidth-1:0] abort_pick;

  chp_corr_pick #(
      .Width(NumChannels)
  ) switch_picker (
      .requests(switch_pending),
      .last(switch_last),
      .found(switch_found),
      .index(switch_pick)
  );

  // Hold a channel's abort-done behind its own earlier switch
  chp_corr_pick #(
      .Width(NumChannels)
  ) abort_picker (
      .requests(abort_pending & ~switch_pending),
      .last(abort_last),
      .found(abort_found),
      .index(abort_pick)
  );

  // Index each event by its slice and slot. A slice only reports its own channels, so the slice part
  // of the channel number is known, and each store entry has one possible writer.
  logic [IndexWidth-1:0] switch_index[NumSlices];
  logic [IndexWidth-1:0] abort_index[NumSlices];

  always_comb begin
    for (int slice = 0; slice < NumSlices; slice++) begin
      switch_index[slice] = IndexWidth'(slice * SlotsPerSlice) + IndexWidth'(switch_in[slice].channel[1:0]);
      abort_index[slice] = IndexWidth'(slice * SlotsPerSlice) + IndexWidth'(abort_in[slice].channel[1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      switch_pending <= '0;
      abort_pending <= '0;
      switch_valid <= 1'b0;
      abort_done_valid <= 1'b0;
      switch_last <= IndexWidth'(NumChannels - 1);
      abort_last <= IndexWidth'(NumChannels - 1);
      lost <= 1'b0;
    end else begin
      switch_valid <= switch_found;
      abort_done_valid <= abort_found;
      lost <= 1'b0;
      if (switch_found) begin
        switch_pending[switch_pick] <= 1'b0;
        switch_last <= switch_pick;
      end
      if (abort_found) begin
        abort_pending[abort_pick] <= 1'b0;
        abort_last <= abort_pick;
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (switch_in_valid[slice]) begin
          switch_pending[switch_index[slice]] <= 1'b1;
          if (switch_pending[switch_index[slice]]) lost <= 1'b1;
        end
        if (abort_in_valid[slice]) begin
          abort_pending[abort_index[slice]] <= 1'b1;
          if (abort_pending[abort_index[slice]]) lost <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (switch_found) switch_event <= switch_store[switch_pick];
    if (abort_found) abort_done <= abort_store[abort_pick];
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (switch_in_valid[slice]) switch_store[switch_index[slice]] <= switch_in[slice];
      if (abort_in_valid[slice]) abort_store[abort_index[slice]] <= abort_in[slice];
    end
  end

endmodule
