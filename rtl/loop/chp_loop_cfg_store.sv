// Loop configuration slots

module chp_loop_cfg_store
  import chp_pkg::*;
  import chp_loop_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic           clk,
    input logic           rst,
          chp_cfg_if.sink cfg,

    // Job reads, which never wait for a copy
    input  logic              read_enable,
    input  channel_t          read_channel,
    input  logic              read_slot,
    input  slot_word_t        read_word,
    output logic       [31:0] read_data,

    // Slot of the job in progress, which no access may change
    input  logic     lock_valid,
    input  channel_t lock_channel,
    input  logic     lock_slot,

    // Slot of the job that may be taken, which must wait for a copy into it
    input  channel_t take_channel,
    input  logic     take_slot,
    output logic     lock_copying,

    output logic [NumChannels-1:0][1:0] filled,
    output logic [NumChannels-1:0][1:0] pair
);

  localparam int unsigned Words = NumChannels * 2 * SlotWords;
  localparam int unsigned AddressWidth = $clog2(Words);
  localparam int unsigned CopyCountWidth = $clog2(StoredSlotWords + 1);

  // Loop words 54 and 55 are reserved and not kept, and their slot words hold the integration
  // control word and the NH phase word
  localparam page_word_t KeptLoopLast = 6'd53;

  typedef logic [AddressWidth-1:0] address_t;

  logic write_enable;
  address_t write_address;
  logic [31:0] write_data;
  logic ram_read_enable;
  address_t ram_read_address;

  logic accept;
  logic fill_needed;
  logic fill_start;
  logic copy_start;
  logic copy_active;
  logic copy_from_reset;
  channel_t copy_channel;
  logic copy_slot;
  logic [CopyCountWidth-1:0] copy_read_count;
  logic [CopyCountWidth-1:0] copy_write_count;
  logic copy_read;
  logic copy_write;
  logic copy_data_valid;

  logic map_valid;
  slot_word_t map_word;
  logic locked;

  function automatic address_t slot_address(channel_t channel, logic slot, slot_word_t word);
    return address_t'({channel, slot, word});
  endfunction

  // Page word held in each slot word
  function automatic page_word_t page_word_of(slot_word_t word);
    if (word == SlotCarrierFreq) begin
      return PageCarrierFreq;
    end else if (word == SlotCodeRate) begin
      return PageCodeRate;
    end else if (word == SlotCorrCtrl) begin
      return PageCorrCtrl;
    end else if (word == SlotSeqStage) begin
      return PageSeqStage;
    end else if (word == SlotIntegCtrl) begin
      return PageIntegCtrl;
    end else if (word == SlotNhPhase) begin
      return PageSeqNhPhase;
    end
    return GroupLoopFirst + page_word_t'(word);
  endfunction

  // Slot word of a page word on the bus
  always_comb begin
    map_valid = 1'b1;
    map_word  = '0;
    if (cfg.access.word >= GroupLoopFirst && cfg.access.word <= KeptLoopLast) begin
      map_word = slot_word_t'(cfg.access.word - GroupLoopFirst);
    end else if (cfg.access.word == PageCarrierFreq) begin
      map_word = SlotCarrierFreq;
    end else if (cfg.access.word == PageCodeRate) begin
      map_word = SlotCodeRate;
    end else if (cfg.access.word == PageCorrCtrl) begin
      map_word = SlotCorrCtrl;
    end else if (cfg.access.word == PageSeqStage) begin
      map_word = SlotSeqStage;
    end else if (cfg.access.word == PageIntegCtrl) begin
      map_word = SlotIntegCtrl;
    end else if (cfg.access.word == PageSeqNhPhase) begin
      map_word = SlotNhPhase;
    end else begin
      map_valid = 1'b0;
    end
  end

  // Hold an access to the slot of the job in progress until the job ends. Jobs read their slot
  // over many cycles, and a write that landed between two reads would mix two configurations.
  assign locked = cfg.valid && lock_valid && cfg.access.channel == lock_channel
                  && cfg.access.slot == lock_slot && (cfg.access.op == CfgCopy || map_valid);

  // Keep a job off a slot that a copy is still writing or starts to write in this cycle
  assign copy_start = (accept && cfg.access.op == CfgCopy) || fill_start;
  assign lock_copying = (copy_active && copy_channel == take_channel && copy_slot == take_slot)
                        || (copy_start && cfg.access.channel == take_channel
                            && cfg.access.slot == take_slot);

  // Fill a slot with reset values before its first write. An idle-channel commit writes the active
  // slot without a copy, and the next start copies that slot forward.
  assign fill_needed = cfg.valid && cfg.access.op == CfgWrite && map_valid
                       && !filled[cfg.access.channel][cfg.access.slot];
  assign fill_start = !rst && !copy_active && !locked && fill_needed;

  assign cfg.ready = !rst && !copy_active && !locked && !fill_needed;
  assign accept = cfg.valid && cfg.ready;

  // Copy one word per cycle, yielding the read port to jobs
  assign copy_read = !rst && copy_active && !copy_from_reset && copy_read_count != CopyCountWidth'(StoredSlotWords)
                     && !read_enable;
  assign copy_write = !rst && copy_active && (copy_from_reset ? copy_write_count != CopyCountWidth'(StoredSlotWords)
                                                      : copy_data_valid);

  always_ff @(posedge clk) begin
    if (rst) begin
      copy_active <= 1'b0;
      copy_data_valid <= 1'b0;
      filled <= '0;
      pair <= '0;
    end else begin
      copy_data_valid <= copy_read;
      if (accept && cfg.access.op == CfgCopy) begin
        copy_active <= 1'b1;
        copy_from_reset <= !filled[cfg.access.channel][!cfg.access.slot];
        filled[cfg.access.channel][cfg.access.slot] <= 1'b1;
        pair[cfg.access.channel][cfg.access.slot] <= filled[cfg.access.channel][!cfg.access.slot]
                                                     && pair[cfg.access.channel][!cfg.access.slot];
      end else if (fill_start) begin
        copy_active <= 1'b1;
        copy_from_reset <= 1'b1;
        filled[cfg.access.channel][cfg.access.slot] <= 1'b1;
        pair[cfg.access.channel][cfg.access.slot] <= 1'b0;
      end else if (accept && cfg.access.word == PageCorrCtrl) begin
        pair[cfg.access.channel][cfg.access.slot] <= cfg.access.data[PairBit];
      end
      if (copy_write && copy_write_count == CopyCountWidth'(StoredSlotWords - 1)) begin
        copy_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (copy_start) begin
      copy_channel <= cfg.access.channel;
      copy_slot <= cfg.access.slot;
      copy_read_count <= '0;
      copy_write_count <= '0;
    end else begin
      if (copy_read) begin
        copy_read_count <= copy_read_count + 1'b1;
      end
      if (copy_write) begin
        copy_write_count <= copy_write_count + 1'b1;
      end
    end
  end

  // Share the write port between bus writes and the copy
  always_comb begin
    write_enable = 1'b0;
    write_address = slot_address(copy_channel, copy_slot, slot_word_t'(copy_write_count));
    write_data = read_data;
    if (copy_write) begin
      write_enable = 1'b1;
      if (copy_from_reset) begin
        write_data = page_reset_value(page_word_of(slot_word_t'(copy_write_count)));
      end
    end else if (accept && cfg.access.op == CfgWrite && map_valid) begin
      write_enable = 1'b1;
      write_address = slot_address(cfg.access.channel, cfg.access.slot, map_word);
      write_data = cfg.access.data;
    end
  end

  assign ram_read_enable = (read_enable && !rst) || copy_read;
  assign ram_read_address = read_enable ? slot_address(
      read_channel, read_slot, read_word
  ) : slot_address(
      copy_channel, !copy_slot, slot_word_t'(copy_read_count)
  );

  chp_ram_2p #(
      .Words(Words),
      .Width(32)
  ) slots (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data),
      .read_enable(ram_read_enable),
      .read_address(ram_read_address),
      .read_data(read_data)
  );

endmodule
