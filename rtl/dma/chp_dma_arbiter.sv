// Record DMA source arbiter

module chp_dma_arbiter
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter  int unsigned NumSources       = DmaSources,
    parameter  int unsigned NumRings         = DmaRings,
    // Sources served only while no other source has a record queued or their FIFO is full
    parameter  logic [NumSources-1:0] LowSources = '0,
    localparam int unsigned SourceWidth      = $clog2(NumSources),
    localparam int unsigned RingWidth        = $clog2(NumRings),
    localparam int unsigned IndexWidth       = DmaRingIndexWidth,
    localparam int unsigned RecordBytesLog2  = 6,
    localparam int unsigned SlotAddressWidth = MasterAddrWidth - RecordBytesLog2
) (
    input logic clk,
    input logic local_rst,
    input logic accepting,

    // Head records of the source FIFOs
    input  logic [NumSources-1:0] queued,
    input  logic [NumSources-1:0] queued_two,
    input  logic [NumSources-1:0] region_full,
    input  logic [NumSources-1:0] head_killed,
    input  logic [NumSources-1:0] next_killed,
    output logic [NumSources-1:0] release_head,

    // Ring of each source and the state of every ring
    input logic [NumSources-1:0][     RingWidth-1:0] ring_map,
    input logic [  NumRings-1:0]                     ring_running,
    input logic [  NumRings-1:0][31:RecordBytesLog2] ring_base_low,
    input logic [  NumRings-1:0][               7:0] ring_base_high,
    input logic [  NumRings-1:0][    IndexWidth-1:0] ring_size,
    input logic [  NumRings-1:0][    IndexWidth-1:0] ring_issue,
    input logic [  NumRings-1:0][    IndexWidth-1:0] ring_read,

    // Write engine
    input logic                   engine_busy,
    input logic                   engine_record_done,
    input logic [SourceWidth-1:0] engine_source,
    input logic                   address_waiting,
    input logic                   outstanding_room,
    input logic                   export_valid,

    // Decision of this cycle
    output logic [     SourceWidth-1:0] chosen_source,
    output logic [       RingWidth-1:0] chosen_ring,
    output logic [SlotAddressWidth-1:0] chosen_slot,
    output logic                        chosen_double,
    output logic [      IndexWidth-1:0] issue_next,
    output logic                        decide_issue,
    output logic                        decide_drop,
    output logic                        decide_kill,
    output logic                        export_issue
);

  localparam int unsigned PageSlotBits = 6;

  typedef logic [IndexWidth-1:0] ring_index_t;
  typedef logic [SlotAddressWidth-1:0] slot_address_t;

  logic [SourceWidth-1:0] last_source;
  logic [NumSources-1:0] eligible;
  logic chosen_valid;
  logic chosen_ring_open;
  logic decide;
  ring_index_t chosen_issue;
  ring_index_t chosen_size;
  ring_index_t chosen_read;
  slot_address_t chosen_base;
  ring_index_t issue_plus_one;
  ring_index_t issue_plus_two;
  logic wraps_one;
  logic wraps_two;
  ring_index_t next_one;
  ring_index_t next_two;
  logic chosen_room_one;
  logic chosen_room_two;
  logic chosen_contiguous;

  // Pick the next source round robin, a low source only when no other waits or its FIFO is full
  assign eligible = (queued & ~LowSources) != '0 ? queued & (~LowSources | region_full) : queued;

  always_comb begin
    chosen_valid  = 1'b0;
    chosen_source = last_source;
    for (int unsigned offset = 1; offset <= NumSources; offset++) begin
      logic [SourceWidth:0] candidate;
      candidate = {1'b0, last_source} + (SourceWidth + 1)'(offset);
      if (candidate >= (SourceWidth + 1)'(NumSources)) begin
        candidate = candidate - (SourceWidth + 1)'(NumSources);
      end
      if (!chosen_valid && eligible[candidate[SourceWidth-1:0]]) begin
        chosen_valid  = 1'b1;
        chosen_source = candidate[SourceWidth-1:0];
      end
    end
  end

  // Look one and two slots ahead of the chosen ring's issue index
  assign chosen_ring = ring_map[chosen_source];
  assign chosen_issue = ring_issue[chosen_ring];
  assign chosen_size = ring_size[chosen_ring];
  assign chosen_read = ring_read[chosen_ring];
  assign chosen_base = {ring_base_high[chosen_ring], ring_base_low[chosen_ring]};
  assign issue_plus_one = chosen_issue + 1'b1;
  assign issue_plus_two = chosen_issue + ring_index_t'(2);
  assign wraps_one = issue_plus_one == chosen_size;
  assign wraps_two = issue_plus_two == chosen_size;
  assign next_one = wraps_one ? '0 : issue_plus_one;
  assign next_two = wraps_two ? '0 : issue_plus_two;

  // A slot is free unless the read index follows it, which keeps the decision free of
  // a subtract and compare chain
  assign chosen_room_one = chosen_size >= ring_index_t'(2) && next_one != chosen_read;
  assign chosen_room_two = chosen_room_one && next_two != chosen_read;
  assign chosen_contiguous = !wraps_one && chosen_slot[PageSlotBits-1:0] != '1;

  // Add the slot address once here rather than keep one per ring
  assign chosen_slot = chosen_base + SlotAddressWidth'(chosen_issue);

  // Move the chosen ring past the burst
  assign issue_next = chosen_double ? next_two : next_one;

  // Decide between a burst and a discard
  assign chosen_ring_open = ring_running[chosen_ring] && chosen_room_one;
  assign chosen_double = queued_two[chosen_source] && chosen_room_two && chosen_contiguous
                         && !next_killed[chosen_source];
  assign decide = accepting && chosen_valid && !engine_busy;
  assign decide_kill = decide && head_killed[chosen_source];
  assign decide_drop = decide && !head_killed[chosen_source] && !chosen_ring_open;
  assign decide_issue = decide && !head_killed[chosen_source] && chosen_ring_open && !address_waiting
                        && outstanding_room;

  // Export bursts take the cycles that no record wants
  assign export_issue = accepting && !chosen_valid && !engine_busy && export_valid
                        && !address_waiting && outstanding_room;

  always_ff @(posedge clk) begin
    if (local_rst) begin
      last_source <= '0;
    end else if (decide_drop || decide_issue || decide_kill) begin
      last_source <= chosen_source;
    end
  end

  // Release records written or discarded
  always_comb begin
    for (int unsigned s = 0; s < NumSources; s++) begin
      release_head[s] = ((decide_drop || decide_kill) && chosen_source == SourceWidth'(s))
                        || (engine_record_done && engine_source == SourceWidth'(s));
    end
  end

endmodule
