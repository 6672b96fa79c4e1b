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
    // empty before the next record. For a held source, the wait after a take.
    parameter int unsigned Spacings[NumSources] = '{default: 32},
    // Cycles a held source may wait once its own spacing has passed
    parameter int unsigned HeldDeadline = 192,
    // Sources with a second landing register, whose records are spaced by two per spacing
    parameter logic [NumSources-1:0] TwoLandingSources = '0,
    // Sources whose pair records are moved in four beats, the rest of a pair record being zero
    parameter logic [NumSources-1:0] PairSources = '0,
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
  localparam int unsigned SlackWidth = 8;
  localparam int unsigned SlackLimit = (1 << SlackWidth) - 1;
  localparam int unsigned ShortBeats = 4;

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
  logic [NumSources-1:0] head_leave;
  logic [NumSources-1:0] spare_killed;
  logic [NumSources-1:0] spare_keep;
  record_t [NumSources-1:0] spare_record;
  logic [NumSources-1:0][SlackWidth-1:0] since_last;
  logic [NumSources-1:0][SlackWidth-1:0] since_before;
  logic [NumSources-1:0] outran;
  logic [NumSources-1:0][SlackWidth-1:0] slack;
  logic [NumSources-1:0][SlackWidth-1:0] spare_slack;
  logic [NumSources-1:0] move_candidate;
  logic [NumSources-1:0] pick_next;
  record_header_t [NumSources-1:0] pick_header;
  logic [NumSources-1:0] pick_spared;
  logic [NumSources-1:0] pick_slave;
  logic [NumSources-1:0] pick_marked;
  logic [NumSources-1:0][SlackWidth-1:0] pick_slack;
  logic [NumSources-1:0] late;
  logic [NumSources-1:0] due;
  logic [NumSources-1:0] others_busy;
  logic [NumSources-1:0] turn;
  logic overload;
  logic move_found;
  logic [SourceWidth-1:0] move_pick;
  logic [SourceWidth-1:0] last_moved;
  logic move_start;
  logic move_short;
  logic [2:0] move_last_beat;
  channel_t move_channel;
  logic move_channel_valid;
  record_beats_t move_record;

  // Regions
  logic [NumSources-1:0][CountWidth-1:0] count;
  slot_t [NumSources-1:0] write_slot;
  slot_t [NumSources-1:0] read_slot;
  slot_t [NumSources-1:0] next_slot;
  slot_t [NumSources-1:0] pick_slot;
  slot_t move_slot;
  logic [NumSources-1:0] room;
  channel_t tag[Slots];
  logic [Slots-1:0] tag_channel;
  logic [Slots-1:0] tag_slave;
  logic [Slots-1:0] tag_short;
  logic [Slots-1:0] slot_killed;
  logic read_short;
  logic read_zero;
  logic [MasterDataWidth-1:0] ram_read_data;

  // RAM ports
  logic ram_write;
  logic [MasterDataWidth-1:0] ram_write_data;
  logic [WordWidth-1:0] ram_write_address;
  logic [WordWidth-1:0] ram_read_address;

  // Take a record into a free landing register, or one that empties this cycle
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    localparam int unsigned Base = region_base(s);
    localparam int unsigned Last = Base + Depths[s] - 1;
    localparam bit Two = TwoLandingSources[s];
    // Countdown loaded at a take, the spacing less one, or the wait and deadline of a held source
    localparam int unsigned Load = HeldSources[s] ? Spacings[s] + HeldDeadline - 1 : Spacings[s] - 1;
    localparam logic [SlackWidth-1:0] Reload = SlackWidth'(Load < SlackLimit ? Load : SlackLimit);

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
    assign head_leave[s] = move_done[s] || landing_killed[s];
    assign move_killed[s] = landing_killed[s] || spare_killed[s];
    assign landing_free[s] = !landing_full[s] || head_leave[s] || (Two && !spare_keep[s]);
    assign landing_take[s] = source_valid[s] && accepting
                             && (HeldSources[s] ? source_ready[s] : landing_free[s]);
    assign head_killed[s] = ChannelSources[s] && slot_killed[read_slot[s]];
    assign next_slot[s] = read_slot[s] == slot_t'(Last) ? slot_t'(Base) : read_slot[s] + 1'b1;
    assign next_killed[s] = ChannelSources[s] && slot_killed[next_slot[s]];
    assign pick_slot[s] = !pick_next[s] ? write_slot[s]
                        : write_slot[s] == slot_t'(Last) ? slot_t'(Base) : write_slot[s] + 1'b1;
    assign occupancy[s] = OccupancyWidth'(count[s])
                          + OccupancyWidth'(moving && move_source == SourceWidth'(s));
    assign full_drop[s] = source_valid[s] && accepting && !landing_take[s] && !HeldSources[s];
    assign move_done[s] = moving && move_source == SourceWidth'(s) && move_beat == move_last_beat;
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

    // Shift the second landing register forward when the first empties
    always_ff @(posedge clk) begin
      if (local_rst) begin
        landing_full[s] <= 1'b0;
      end else if (!landing_full[s] || head_leave[s]) begin
        landing_full[s] <= spare_keep[s] || landing_take[s];
      end
    end

    always_ff @(posedge clk) begin
      if ((!landing_full[s] || head_leave[s]) && spare_keep[s]) begin
        landing[s] <= spare_record[s];
      end else if ((!landing_full[s] || head_leave[s]) && landing_take[s]) begin
        landing[s] <= source_record[s];
      end
    end

    if (Two) begin : g_spare
      logic spare_full;
      record_t spare;
      logic spare_slave;
      logic spare_marked;

      // A killed second record waits for the first to leave, so that one kill a cycle is counted
      assign spare_slave = SlaveSources[s] && spare.header.flags[0];
      assign spare_marked = spare_slave ? slave_kill[channel_t'(spare.header.channel)]
                          : kill[channel_t'(spare.header.channel)];
      assign spare_killed[s] = spare_full && ChannelSources[s] && !landing_killed[s]
          && !(AfterAbortSources[s] && spare.header.flags[SeqAfterAbortBit])
          && 32'(spare.header.channel) < MaxChannels && spare_marked;
      assign spare_keep[s] = spare_full && !spare_killed[s];
      assign spare_record[s] = spare;

      // The second record can be picked in the last beat of the first one's move
      assign pick_next[s] = moving && move_source == SourceWidth'(s);
      assign pick_header[s] = pick_next[s] ? spare.header : landing[s].header;
      assign pick_marked[s] = pick_next[s] ? spare_marked : landing_marked[s];
      assign pick_slack[s] = pick_next[s] ? spare_slack[s] : slack[s];

      always_ff @(posedge clk) begin
        if (local_rst) begin
          spare_full <= 1'b0;
        end else if (!landing_full[s] || head_leave[s]) begin
          spare_full <= spare_keep[s] && landing_take[s];
        end else begin
          spare_full <= spare_keep[s] || landing_take[s];
        end
      end

      always_ff @(posedge clk) begin
        if (landing_take[s]) spare <= source_record[s];
      end
    end else begin : g_no_spare
      assign spare_killed[s] = 1'b0;
      assign spare_keep[s] = 1'b0;
      assign spare_record[s] = '0;
      assign pick_next[s] = 1'b0;
      assign pick_header[s] = landing[s].header;
      assign pick_marked[s] = landing_marked[s];
      assign pick_slack[s] = slack[s];
    end
    assign pick_spared[s] = AfterAbortSources[s] && pick_header[s].flags[SeqAfterAbortBit];
    assign pick_slave[s] = SlaveSources[s] && pick_header[s].flags[0];

    // Count down from each record presented, taken or dropped. A record that comes before its
    // source's spacing has passed is late at once, so that sources running too fast share the
    // mover round robin.
    assign outran[s] = !HeldSources[s] && (Two ? since_before[s] : since_last[s]) != '0;

    always_ff @(posedge clk) begin
      if (local_rst) begin
        since_last[s]   <= '0;
        since_before[s] <= '0;
      end else if (source_valid[s] && accepting && !HeldSources[s] || landing_take[s]) begin
        since_last[s]   <= Reload;
        since_before[s] <= Two ? since_last[s] - SlackWidth'(since_last[s] != '0) : '0;
      end else begin
        since_last[s]   <= since_last[s] - SlackWidth'(since_last[s] != '0);
        since_before[s] <= since_before[s] - SlackWidth'(since_before[s] != '0);
      end
    end

    // Count down the time left to each landing register's deadline. A held source's countdown
    // stops while its region is full, so that it never becomes late for want of room.
    always_ff @(posedge clk) begin
      if (local_rst) begin
        slack[s] <= '0;
        spare_slack[s] <= '0;
      end else begin
        if ((!landing_full[s] || head_leave[s]) && spare_keep[s]) begin
          slack[s] <= spare_slack[s] - SlackWidth'(spare_slack[s] != '0);
        end else if ((!landing_full[s] || head_leave[s]) && landing_take[s]) begin
          slack[s] <= outran[s] ? '0 : Reload;
        end else if (!(HeldSources[s] && !room[s])) begin
          slack[s] <= slack[s] - SlackWidth'(slack[s] != '0);
        end
        if (!Two) begin
          spare_slack[s] <= '0;
        end else if (landing_take[s]) begin
          spare_slack[s] <= outran[s] ? '0 : Reload;
        end else begin
          spare_slack[s] <= spare_slack[s] - SlackWidth'(spare_slack[s] != '0);
        end
      end
    end

    assign late[s] = pick_slack[s] == '0;
    assign due[s] = !HeldSources[s] || slack[s] < SlackWidth'(HeldDeadline);
    assign others_busy[s] = ((landing_full | queued) & ~(NumSources'(1) << s)) != '0;
    assign move_candidate[s] = landing_full[s] && !landing_killed[s] && room[s]
                               && !(moving && move_source == SourceWidth'(s))
                               || move_done[s] && spare_keep[s]
                               && 32'(count[s]) + 1 < Depths[s];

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

  // Serve late landing registers round robin. A held source joins them while another register is
  // late, so that a flood shares the mover evenly.
  assign overload = (move_candidate & late & ~HeldSources) != '0;
  assign turn = move_candidate & (late | (HeldSources & {NumSources{overload}}));

  // Otherwise move the register that must empty first, the lowest index on a tie. A held source
  // waits for its spacing, or moves earlier only while the DMA holds no other record, because its
  // record waits on its port at no cost.
  always_comb begin
    logic [SlackWidth-1:0] best;
    logic [SourceWidth:0] candidate;
    move_found = 1'b0;
    move_pick  = last_moved;
    best       = '1;
    candidate  = '0;
    if (turn != '0) begin
      for (int unsigned offset = 1; offset <= NumSources; offset++) begin
        candidate = {1'b0, last_moved} + (SourceWidth + 1)'(offset);
        if (candidate >= (SourceWidth + 1)'(NumSources)) begin
          candidate = candidate - (SourceWidth + 1)'(NumSources);
        end
        if (!move_found && turn[candidate[SourceWidth-1:0]]) begin
          move_found = 1'b1;
          move_pick  = candidate[SourceWidth-1:0];
        end
      end
    end else begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (move_candidate[s] && due[s] && (!move_found || pick_slack[s] < best)) begin
          move_found = 1'b1;
          move_pick  = SourceWidth'(s);
          best       = pick_slack[s];
        end
      end
      for (int unsigned s = 0; s < NumSources; s++) begin
        if (!move_found && move_candidate[s] && !others_busy[s]) begin
          move_found = 1'b1;
          move_pick  = SourceWidth'(s);
        end
      end
    end
  end

  // Copy one beat a cycle from the landing register into the record RAM, four for a pair record
  assign move_short = PairSources[move_pick]
                      && pick_header[move_pick].record_type == RecordPair;

  always_ff @(posedge clk) begin
    if (local_rst) begin
      moving <= 1'b0;
      move_source <= '0;
      move_beat <= '0;
      move_last_beat <= 3'(BeatsPerRecord - 1);
      last_moved <= SourceWidth'(NumSources - 1);
    end else if (!moving || move_beat == move_last_beat) begin
      moving <= move_found;
      move_source <= move_pick;
      move_beat <= '0;
      move_last_beat <= move_short ? 3'(ShortBeats - 1) : 3'(BeatsPerRecord - 1);
      if (move_found) last_moved <= move_pick;
    end else begin
      move_beat <= move_beat + 1'b1;
    end
  end

  // Tag each slot with the channel of its record when the move starts
  assign move_start = (!moving || move_beat == move_last_beat) && move_found;
  assign move_channel = channel_t'(pick_header[move_pick].channel);
  assign move_channel_valid = 32'(pick_header[move_pick].channel) < MaxChannels
                              && !pick_spared[move_pick];

  assign move_slot = pick_slot[move_pick];

  always_ff @(posedge clk) begin
    if (move_start) begin
      tag[move_slot] <= move_channel;
      tag_channel[move_slot] <= move_channel_valid;
      tag_slave[move_slot] <= pick_slave[move_pick];
      tag_short[move_slot] <= move_short;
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
      end else if (move_start && move_slot == slot_t'(slot)) begin
        slot_killed[slot] <= move_channel_valid
            && killed_next(move_channel, pick_slave[move_pick], pick_marked[move_pick]);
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
      .read_enable(read && !read_short),
      .read_address(ram_read_address),
      .read_data(ram_read_data)
  );

  // Give the beats that a pair record's move left out as zero, without reading them
  assign read_short = PairSources != '0 && !read_export && tag_short[read_slot[read_source]]
                      && read_beat >= 3'(ShortBeats);

  always_ff @(posedge clk) begin
    if (read) read_zero <= read_short;
  end

  assign read_data = PairSources != '0 && read_zero ? '0 : ram_read_data;

  assign empty = landing_full == '0 && count == '0;

endmodule
