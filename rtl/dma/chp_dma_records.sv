// Record buffer of the DMA sources

module chp_dma_records
  import chp_pkg::*;
#(
    parameter int unsigned NumSources = 7,
    parameter int unsigned Depths[NumSources] = '{8, 4, 8, 4, 2, 2, 4},
    // Sources whose records belong to one channel, and so die with its abort
    parameter logic [NumSources-1:0] ChannelSources = '1,
    // Sources whose records with the after-abort flag belong to work begun after the abort
    parameter logic [NumSources-1:0] AfterAbortSources = '0,
    // Sources whose records carry the slave bit in flag 0
    parameter logic [NumSources-1:0] SlaveSources = '0,
    // Sources that hold a record until ready, so that a full landing register drops nothing
    parameter logic [NumSources-1:0] HeldSources = '0,
    // Shortest spacing of each source's records in cycles, the time its landing register has to
    // empty before the next record
    parameter int unsigned Spacings[NumSources] = '{default: 32},
    // Wide enough for the deepest source and one record in the mover
    parameter int unsigned OccupancyWidth = 5,
    // Snapshot export beats held behind the record regions
    parameter int unsigned ExportDepth = 16,
    localparam int unsigned SourceWidth = $clog2(NumSources),
    localparam int unsigned ExportIndexWidth = $clog2(ExportDepth)
) (
    input logic clk,
    input logic rst,
    input logic local_rst,
    input logic accepting,

    // Records presented by the sources
    input  logic    [NumSources-1:0] source_valid,
    input  record_t [NumSources-1:0] source_record,
    output logic    [NumSources-1:0] source_ready,
    output logic    [NumSources-1:0] source_dropped,
    output logic    [NumSources-1:0] full_drop,

    // Queued records, per source
    output logic [NumSources-1:0] queued,
    output logic [NumSources-1:0] queued_two,
    output logic [NumSources-1:0] region_full,
    input  logic [NumSources-1:0] release_head,

    // Export beats, written while the mover leaves the RAM free
    input  logic                        export_write,
    input  logic [ExportIndexWidth-1:0] export_write_index,
    input  logic [ MasterDataWidth-1:0] export_write_data,
    output logic                        export_write_free,

    // Beat of the head record of one source or of the export buffer, one cycle after the read
    input  logic                        read,
    input  logic                        read_export,
    input  logic [ExportIndexWidth-1:0] read_export_index,
    input  logic [     SourceWidth-1:0] read_source,
    input  logic [                 2:0] read_beat,
    output logic [ MasterDataWidth-1:0] read_data,

    // Channels whose queued records are discarded, and this cycle's changes to them
    input  logic     [MaxChannels-1:0]                     kill,
    input  logic                                           kill_set_valid,
    input  channel_t                                       kill_set_channel,
    input  logic                                           kill_clear_valid,
    input  channel_t                                       kill_clear_channel,
    // Slave records of a channel are discarded only until its abort is acknowledged
    input  logic     [MaxChannels-1:0]                     slave_kill,
    input  logic                                           slave_clear_valid,
    input  channel_t                                       slave_clear_channel,
    output logic     [ NumSources-1:0]                     head_killed,
    output logic     [ NumSources-1:0]                     next_killed,
    output logic     [ NumSources-1:0][OccupancyWidth-1:0] occupancy,
    output logic     [ NumSources-1:0]                     move_killed,
    output logic                                           move_busy,
    output logic     [SourceWidth-1:0]                     move_source_out,

    output logic empty
);

  localparam int unsigned BeatsPerRecord = RecordWords;
  localparam int unsigned Slots = total_slots();
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned RecordBeats = Slots * BeatsPerRecord;
  localparam int unsigned Words = RecordBeats + ExportDepth;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned CountWidth = $clog2(max_depth() + 1);
  localparam int unsigned SlackWidth = 7;
  localparam int unsigned SlackLimit = (1 << SlackWidth) - 1;

  typedef logic [BeatsPerRecord-1:0][MasterDataWidth-1:0] record_beats_t;
  typedef logic [SlotWidth-1:0] slot_t;

  function automatic int unsigned total_slots();
    int unsigned sum = 0;
    for (int unsigned s = 0; s < NumSources; s++) sum += Depths[s];
    return sum;
  endfunction

  function automatic int unsigned max_depth();
    int unsigned most = 1;
    for (int unsigned s = 0; s < NumSources; s++) most = Depths[s] > most ? Depths[s] : most;
    return most;
  endfunction

  function automatic int unsigned region_base(int unsigned source);
    int unsigned sum = 0;
    for (int unsigned s = 0; s < source; s++) sum += Depths[s];
    return sum;
  endfunction

  // Landing registers and mover
  logic [NumSources-1:0] landing_full;
  record_t [NumSources-1:0] landing;
  logic [NumSources-1:0] landing_take;
  logic [NumSources-1:0] move_done;
  logic [NumSources-1:0] landing_killed;
  logic [NumSources-1:0] landing_spared;
  logic [NumSources-1:0] landing_slave;
  logic [NumSources-1:0] landing_marked;
  logic [NumSources-1:0] landing_free;
  logic moving;
  logic [SourceWidth-1:0] move_source;
  logic [2:0] move_beat;
  logic [NumSources-1:0][SlackWidth-1:0] slack;
  logic [NumSources-1:0] move_candidate;
  logic move_found;
  logic [SourceWidth-1:0] move_pick;
  logic move_start;
  channel_t move_channel;
  logic move_channel_valid;
  record_beats_t move_record;

  // Regions
  logic [NumSources-1:0][CountWidth-1:0] count;
  slot_t [NumSources-1:0] write_slot;
  slot_t [NumSources-1:0] read_slot;
  slot_t [NumSources-1:0] next_slot;
  logic [NumSources-1:0] room;
  channel_t tag[Slots];
  logic [Slots-1:0] tag_channel;
  logic [Slots-1:0] tag_slave;
  logic [Slots-1:0] slot_killed;

  // RAM ports
  logic ram_write;
  logic [MasterDataWidth-1:0] ram_write_data;
  logic [WordWidth-1:0] ram_write_address;
  logic [WordWidth-1:0] ram_read_address;

  // Take a record into a free landing register, or one that empties this cycle
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    localparam int unsigned Base = region_base(s);
    localparam int unsigned Last = Base + Depths[s] - 1;

    // A killed record leaves its landing register in the cycle it is looked at. A record of work
    // begun after an abort is never killed.
    assign landing_spared[s] = AfterAbortSources[s] && landing[s].header.flags[SeqAfterAbortBit];
    assign landing_slave[s] = SlaveSources[s] && landing[s].header.flags[0];
    assign landing_marked[s] = landing_slave[s] ? slave_kill[channel_t'(landing[s].header.channel)]
                             : kill[channel_t'(landing[s].header.channel)];
    assign landing_killed[s] = landing_full[s] && ChannelSources[s] && !landing_spared[s]
                               && !(moving && move_source == SourceWidth'(s))
                               && 32'(landing[s].header.channel) < MaxChannels
                               && landing_marked[s];
    assign move_killed[s] = landing_killed[s];
    assign landing_free[s] = !landing_full[s] || move_done[s] || landing_killed[s];
    assign landing_take[s] = source_valid[s] && accepting
                             && (HeldSources[s] ? source_ready[s] : landing_free[s]);
    assign head_killed[s] = ChannelSources[s] && slot_killed[read_slot[s]];
    assign next_slot[s] = read_slot[s] == slot_t'(Last) ? slot_t'(Base) : read_slot[s] + 1'b1;
    assign next_killed[s] = ChannelSources[s] && slot_killed[next_slot[s]];
    assign occupancy[s] = OccupancyWidth'(count[s])
                          + OccupancyWidth'(moving && move_source == SourceWidth'(s));
    assign full_drop[s] = source_valid[s] && accepting && !landing_take[s] && !HeldSources[s];
    assign move_done[s] = moving && move_source == SourceWidth'(s) && move_beat == 3'(BeatsPerRecord - 1);
    assign room[s] = count[s] != CountWidth'(Depths[s]);
    assign queued[s] = count[s] != '0;
    assign region_full[s] = !room[s];
    assign queued_two[s] = count[s] >= CountWidth'(2);

    // Offer a held source the landing register only while it is empty, which keeps ready off the
    // kill lookup. In soft reset ready stays set, and the record is dropped as for any source.
    assign source_ready[s] = !landing_full[s] || !accepting;

    always_ff @(posedge clk) begin
      if (rst) begin
        source_dropped[s] <= 1'b0;
      end else begin
        source_dropped[s] <= source_valid[s] && !landing_take[s]
                             && (!HeldSources[s] || source_ready[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (local_rst) begin
        landing_full[s] <= 1'b0;
      end else if (landing_take[s]) begin
        landing_full[s] <= 1'b1;
      end else if (move_done[s] || landing_killed[s]) begin
        landing_full[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (landing_take[s]) landing[s] <= source_record[s];
    end

    // Region pointers and fill
    always_ff @(posedge clk) begin
      if (local_rst) begin
        count[s] <= '0;
        write_slot[s] <= slot_t'(Base);
        read_slot[s] <= slot_t'(Base);
      end else begin
        count[s] <= count[s] + CountWidth'(move_done[s]) - CountWidth'(release_head[s]);
        if (move_done[s]) begin
          write_slot[s] <= write_slot[s] == slot_t'(Last) ? slot_t'(Base) : write_slot[s] + 1'b1;
        end
        if (release_head[s]) begin
          read_slot[s] <= read_slot[s] == slot_t'(Last) ? slot_t'(Base) : read_slot[s] + 1'b1;
        end
      end
    end
  end

  // Count down the cycles left before each source may present its next record
  always_ff @(posedge clk) begin
    if (local_rst) begin
      slack <= '{default: SlackWidth'(SlackLimit)};
    end else begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (landing_take[s]) begin
          slack[s] <= SlackWidth'(Spacings[s] < SlackLimit ? Spacings[s] : SlackLimit);
        end else if (slack[s] != '0) begin
          slack[s] <= slack[s] - 1'b1;
        end
      end
    end
  end

  // Move the landing register that must empty first. A held source waits for the others until its
  // own spacing has passed, because its record stays on its port and costs nothing by waiting.
  for (genvar s = 0; s < NumSources; s++) begin : g_candidate
    assign move_candidate[s] = landing_full[s] && !landing_killed[s] && room[s]
                               && !(moving && move_source == SourceWidth'(s));
  end

  always_comb begin
    logic [SlackWidth:0] best;
    move_found = 1'b0;
    move_pick  = '0;
    best       = '1;
    for (int unsigned s = 0; s < NumSources; s++) begin
      logic [SlackWidth:0] key;
      key = {HeldSources[s] && slack[s] != '0, slack[s]};
      if (move_candidate[s] && (!move_found || key < best)) begin
        move_found = 1'b1;
        move_pick  = SourceWidth'(s);
        best       = key;
      end
    end
  end

  // Copy one beat a cycle from the landing register into the record RAM
  always_ff @(posedge clk) begin
    if (local_rst) begin
      moving <= 1'b0;
      move_source <= '0;
      move_beat <= '0;
    end else if (!moving || move_beat == 3'(BeatsPerRecord - 1)) begin
      moving <= move_found;
      move_source <= move_pick;
      move_beat <= '0;
    end else begin
      move_beat <= move_beat + 1'b1;
    end
  end

  // Tag each slot with the channel of its record when the move starts
  assign move_start = (!moving || move_beat == 3'(BeatsPerRecord - 1)) && move_found;
  assign move_channel = channel_t'(landing[move_pick].header.channel);
  assign move_channel_valid = 32'(landing[move_pick].header.channel) < MaxChannels
                              && !landing_spared[move_pick];

  always_ff @(posedge clk) begin
    if (move_start) begin
      tag[write_slot[move_pick]] <= move_channel;
      tag_channel[write_slot[move_pick]] <= move_channel_valid;
      tag_slave[write_slot[move_pick]] <= landing_slave[move_pick];
    end
  end

  // Kill state of a channel once this cycle's abort, start and acknowledge have reached the marks
  function automatic logic killed_next(channel_t channel, logic slave, logic killed_now);
    if (kill_set_valid && kill_set_channel == channel) return 1'b1;
    if (kill_clear_valid && kill_clear_channel == channel) return 1'b0;
    if (slave && slave_clear_valid && slave_clear_channel == channel) return 1'b0;
    return killed_now;
  endfunction

  // Follow the kill state of every slot's channel, so that a head needs no channel lookup.
  // Each bit equals kill[tag], or slave_kill[tag] for a slave record, of its slot at all times,
  // which aborts, starts and acknowledges keep true.
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (rst) begin
        slot_killed[slot] <= 1'b0;
      end else if (move_start && write_slot[move_pick] == slot_t'(slot)) begin
        slot_killed[slot] <= move_channel_valid
            && killed_next(move_channel, landing_slave[move_pick], landing_marked[move_pick]);
      end else begin
        slot_killed[slot] <= tag_channel[slot]
            && killed_next(tag[slot], tag_slave[slot], slot_killed[slot]);
      end
    end
  end

  assign move_busy = moving;
  assign move_source_out = move_source;
  assign move_record = record_beats_t'(landing[move_source]);

  // Share the RAM ports between record moves and export beats, moves first
  assign export_write_free = !moving;
  assign ram_write = moving || export_write;
  assign ram_write_address = moving ? WordWidth'({write_slot[move_source], move_beat})
                           : WordWidth'(RecordBeats) + WordWidth'(export_write_index);
  assign ram_write_data = moving ? move_record[move_beat] : export_write_data;
  assign ram_read_address = read_export ? WordWidth'(RecordBeats) + WordWidth'(read_export_index)
                          : WordWidth'({read_slot[read_source], read_beat});

  chp_ram_2p #(
      .Words(Words),
      .Width(MasterDataWidth)
  ) storage (
      .clk(clk),
      .write_enable(ram_write),
      .write_address(ram_write_address),
      .write_data(ram_write_data),
      .read_enable(read),
      .read_address(ram_read_address),
      .read_data(read_data)
  );

  assign empty = landing_full == '0 && count == '0;

endmodule
