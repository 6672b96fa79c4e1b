// Symbol and FEC unit

module chp_fec
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_fec_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,

    chp_stream_if.sink    symbols,
    chp_unit_ctrl_if.unit ctrl,
    chp_record_if.source  bit_records,
    chp_csr_if.unit       csr,

    // Code polynomials from RegViterbi
    input logic [ConstraintLength-1:0] viterbi_g1,
    input logic [ConstraintLength-1:0] viterbi_g2
);

  localparam int unsigned FifoWords = NumChannels * FifoDepth;
  localparam int unsigned FifoAddressWidth = $clog2(FifoWords);
  localparam int unsigned PointerWidth = FifoIndexWidth + 1;

  typedef logic [PointerWidth-1:0] pointer_t;

  // Per-channel state
  logic [NumChannels-1:0] open;
  logic [NumChannels-1:0] fresh;
  logic [NumChannels-1:0] half;
  logic [NumChannels-1:0] flush;
  logic [NumChannels-1:0] ack_pending;
  task_num_t task_of[NumChannels];
  pointer_t write_pointer[NumChannels];
  pointer_t read_pointer[NumChannels];
  logic [NumChannels-1:0][PointerWidth-1:0] counts;
  logic [FecOverflowWidth-1:0] overflow[NumChannels];

  // Input stage
  symbol_t held;
  logic held_valid;
  logic second_write;
  logic accept;
  logic held_known;
  pointer_t held_count;
  logic held_open;
  logic has_room;
  logic write_enable;
  logic fifo_write;
  logic [FifoAddressWidth-1:0] write_address;
  fifo_entry_t write_entry;
  logic write_erasure;
  logic drop_overflow;
  logic drop_stale;
  logic slip;

  // Fetch and decode
  typedef enum logic [1:0] {
    FetchIdle,
    FetchFirst,
    FetchSecond,
    FetchStart
  } fetch_e;

  fetch_e fetch;
  channel_t scan;
  logic scan_ready;
  fec_job_t job;
  logic read_enable;
  logic [FifoAddressWidth-1:0] read_address;
  fifo_entry_t read_entry;
  logic [FifoIndexWidth-1:0] job_slot;
  logic decoder_idle;
  logic job_active;
  logic job_killed;
  logic decoder_start;
  logic decoder_busy;
  logic decoder_done;
  logic bit_valid;
  logic [FecCycleWidth-1:0] job_cycles;
  logic [FecCycleWidth-1:0] max_cycles;

  // Acknowledge pick
  channel_t ack_pick;
  logic ack_pick_valid;

  // Registers
  logic [DepthWidth-1:0] depth;
  logic [BitCountWidth-1:0] record_bits;
  logic [FecStatusBits-1:0] status_bits;
  logic [FecStatusBits-1:0] irq_enable;
  logic [31:0] symbol_count;
  logic [31:0] bit_count;
  logic [FecCounterWidth-1:0] slips;
  logic [FecCounterWidth-1:0] stale;
  logic [FecCounterWidth-1:0] record_drops;
  logic record_sent;
  logic [7:0] word;
  logic [31:0] read_value;
  logic [31:0] written;
  logic read_only;
  logic known;
  logic out_of_range;
  logic write_ok;
  logic response;
  logic [FecStatusBits-1:0] status_set;
  logic [FecStatusBits-1:0] status_clear;
  logic [FecStatusBits-1:0] status_next;
  logic soft_reset;

  // Register the soft reset, which fans out to most of the unit's flops
  always_ff @(posedge clk) begin
    if (rst) soft_reset <= 1'b0;
    else soft_reset <= csr.soft_reset;
  end

  // Flush a channel on abort, on start or retask, and on soft reset
  always_comb begin
    flush = soft_reset ? '1 : '0;
    if (ctrl.abort_valid && 32'(ctrl.abort_channel) < NumChannels) begin
      flush[ctrl.abort_channel] = 1'b1;
    end
    if (ctrl.switch_valid && ctrl.switch_event.started
        && 32'(ctrl.switch_event.channel) < NumChannels) begin
      flush[ctrl.switch_event.channel] = 1'b1;
    end
  end

  // Channel task and open state follow starts and aborts
  always_ff @(posedge clk) begin
    if (rst) begin
      open <= '0;
      for (int unsigned c = 0; c < NumChannels; c++) task_of[c] <= '0;
    end else begin
      if (ctrl.switch_valid && ctrl.switch_event.started
          && 32'(ctrl.switch_event.channel) < NumChannels) begin
        open[ctrl.switch_event.channel] <= 1'b1;
        task_of[ctrl.switch_event.channel] <= ctrl.switch_event.task_num;
      end
      if (ctrl.abort_valid && 32'(ctrl.abort_channel) < NumChannels) begin
        open[ctrl.abort_channel] <= 1'b0;
      end
    end
  end

  // Report every commit done at once, since the unit keeps no per-channel configuration
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.done_valid   <= 1'b0;
      ctrl.done_channel <= '0;
    end else begin
      ctrl.done_valid   <= ctrl.switch_valid;
      ctrl.done_channel <= ctrl.switch_event.channel;
    end
  end

  // Hold one symbol, for a second write cycle when its partner is missing. The input is not ready
  // from the first cycle of a soft reset to the last cycle of its registered copy.
  assign symbols.ready = !rst && !csr.soft_reset && !soft_reset && !held_valid;
  assign accept = symbols.valid && symbols.ready;

  always_ff @(posedge clk) begin
    if (rst || soft_reset) begin
      held_valid   <= 1'b0;
      second_write <= 1'b0;
    end else if (accept) begin
      held_valid   <= 1'b1;
      second_write <= 1'b0;
    end else if (held_valid) begin
      if (write_erasure && !flush[held.channel]) begin
        second_write <= 1'b1;
      end else begin
        held_valid   <= 1'b0;
        second_write <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) held <= symbols.payload;
  end

  // Decide the writes for the held symbol
  assign held_known = 32'(held.channel) < NumChannels;
  assign held_open  = held_known && open[held.channel] && task_of[held.channel] == held.task_num;
  assign held_count = held_known ? counts[held.channel] : '0;
  assign has_room   = held_count <= pointer_t'(FifoDepth - 2);

  always_comb begin
    fifo_write = 1'b0;
    write_erasure = 1'b0;
    drop_overflow = 1'b0;
    drop_stale = 1'b0;
    slip = 1'b0;
    if (held_valid && !second_write) begin
      if (!held_open) begin
        drop_stale = 1'b1;
      end else if (held.nh20_start && half[held.channel]) begin
        // Close the open pair with an erased second symbol, because its own was lost
        fifo_write = 1'b1;
        write_erasure = 1'b1;
        slip = 1'b1;
      end else if (!held.nh20_start && !half[held.channel]) begin
        // Open a pair with an erased first symbol, if both fit
        if (has_room) begin
          fifo_write = 1'b1;
          write_erasure = 1'b1;
          slip = 1'b1;
        end else begin
          drop_overflow = 1'b1;
        end
      end else if (held.nh20_start && !has_room) begin
        drop_overflow = 1'b1;
      end else begin
        fifo_write = 1'b1;
      end
    end else if (held_valid && second_write) begin
      if (held.nh20_start && !has_room) begin
        drop_overflow = 1'b1;
      end else begin
        fifo_write = 1'b1;
      end
    end

    // Write the macro without the flush, which keeps the abort, switch and soft reset off its pins.
    // A word written in the cycle that flushes its channel is written again before any read reaches
    // it, because the flush clears the channel's pointers.
    write_enable = fifo_write;
    if (held_known && flush[held.channel]) begin
      write_enable = 1'b0;
      drop_overflow = 1'b0;
      slip = 1'b0;
    end
  end

  assign write_address = FifoAddressWidth'({
    held.channel, write_pointer[held.channel][FifoIndexWidth-1:0]
  });

  always_comb begin
    write_entry.generation = held.generation;
    write_entry.task_num = held.task_num;
    write_entry.sample_time = held.sample_time;
    write_entry.erasure = held.erasure || write_erasure;
    write_entry.value = write_erasure ? '0 : held.value;
  end

  // Track pairs, pointers and overflow counts per channel
  always_ff @(posedge clk) begin
    if (rst) begin
      half  <= '0;
      fresh <= '1;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        write_pointer[c] <= '0;
        read_pointer[c]  <= '0;
        overflow[c]      <= '0;
      end
    end else begin
      if (write_enable) begin
        write_pointer[held.channel] <= write_pointer[held.channel] + 1'b1;
        half[held.channel] <= !half[held.channel];
      end
      if (drop_overflow && overflow[held.channel] != '1) begin
        overflow[held.channel] <= overflow[held.channel] + 1'b1;
      end
      if (fetch == FetchFirst) begin
        read_pointer[job.channel] <= read_pointer[job.channel] + pointer_t'(2);
        fresh[job.channel] <= 1'b0;
      end
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (flush[c]) begin
          write_pointer[c] <= '0;
          read_pointer[c]  <= '0;
          half[c]          <= 1'b0;
          fresh[c]         <= 1'b1;
        end
        if (soft_reset) overflow[c] <= '0;
      end
    end
  end

  chp_ram_2p #(
      .Words(FifoWords),
      .Width($bits(fifo_entry_t))
  ) fifo (
      .clk(clk),
      .write_enable(fifo_write),
      .write_address(write_address),
      .write_data(write_entry),
      .read_enable(read_enable),
      .read_address(read_address),
      .read_data(read_entry)
  );

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) counts[c] = write_pointer[c] - read_pointer[c];
  end

  // Scan the channels for a complete pair, one channel a cycle
  assign scan_ready = open[scan] && !flush[scan] && !ack_pending[scan]
                      && counts[scan] >= pointer_t'(2);
  assign decoder_idle = !decoder_busy && !decoder_start;

  always_ff @(posedge clk) begin
    if (rst || soft_reset) begin
      fetch <= FetchIdle;
      scan  <= '0;
    end else begin
      case (fetch)
        FetchIdle: begin
          if (decoder_idle && scan_ready) begin
            fetch <= FetchFirst;
          end
          scan <= 32'(scan) == NumChannels - 1 ? '0 : scan + 1'b1;
        end
        FetchFirst:  fetch <= FetchSecond;
        FetchSecond: fetch <= FetchStart;
        FetchStart:  fetch <= FetchIdle;
        default:     fetch <= FetchIdle;
      endcase
    end
  end

  // Read the pair from the slots taken at the scan, unless a flush killed the job. A read in the
  // cycle of the flush itself goes ahead, so that the flush stays off the macro's enable, and its job
  // is killed.
  always_comb begin
    read_enable = fetch == FetchFirst || (fetch == FetchSecond && !job_killed);
    read_address = FifoAddressWidth'({
      job.channel, job_slot + FifoIndexWidth'(fetch == FetchSecond)
    });
  end

  // Gather the pair into a job
  always_ff @(posedge clk) begin
    if (fetch == FetchIdle && decoder_idle && scan_ready) begin
      job.channel <= scan;
      job.fresh   <= fresh[scan];
      job_slot    <= read_pointer[scan][FifoIndexWidth-1:0];
    end
    if (fetch == FetchSecond) begin
      job.generation <= read_entry.generation;
      job.task_num <= read_entry.task_num;
      job.sample_time <= read_entry.sample_time;
      job.first_erasure <= read_entry.erasure;
      job.first <= read_entry.value;
    end
    if (fetch == FetchStart) begin
      job.second_erasure <= read_entry.erasure;
      job.second <= read_entry.value;
    end
  end

  // Mark a job whose channel was flushed under it
  assign job_active = fetch != FetchIdle || decoder_busy || decoder_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_killed <= 1'b0;
      decoder_start <= 1'b0;
    end else begin
      decoder_start <= fetch == FetchStart && !soft_reset;
      if (fetch == FetchFirst) begin
        job_killed <= flush[job.channel];
      end else if (job_active && flush[job.channel]) begin
        job_killed <= 1'b1;
      end
    end
  end

  chp_fec_viterbi #(
      .NumChannels(NumChannels)
  ) decoder (
      .clk(clk),
      .rst(rst || soft_reset),
      .g1(viterbi_g1),
      .g2(viterbi_g2),
      .depth(depth),
      .record_bits(record_bits),
      .start(decoder_start),
      .job(job),
      .kill(job_killed),
      .busy(decoder_busy),
      .done(decoder_done),
      .bit_valid(bit_valid),
      .record_valid(bit_records.valid),
      .record(bit_records.record)
  );

  // Measure the longest step, fetch to completion
  always_ff @(posedge clk) begin
    if (rst || soft_reset) begin
      job_cycles <= '0;
      max_cycles <= '0;
    end else begin
      if (fetch == FetchFirst) begin
        job_cycles <= FecCycleWidth'(1);
      end else if (job_active && job_cycles != '1) begin
        job_cycles <= job_cycles + 1'b1;
      end
      if (decoder_done && job_cycles > max_cycles) max_cycles <= job_cycles;
    end
  end

  // Acknowledge aborts once no job holds the channel, lowest channel first
  always_comb begin
    ack_pick = '0;
    ack_pick_valid = 1'b0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (ack_pending[c] && !(job_active && job.channel == channel_t'(c))) begin
        ack_pick = channel_t'(c);
        ack_pick_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ack_pending <= '0;
      ctrl.abort_ack_valid <= 1'b0;
      ctrl.abort_ack_channel <= '0;
    end else begin
      ctrl.abort_ack_valid   <= ack_pick_valid;
      ctrl.abort_ack_channel <= ack_pick;
      if (ack_pick_valid) ack_pending[ack_pick] <= 1'b0;
      if (ctrl.abort_valid && 32'(ctrl.abort_channel) < NumChannels) begin
        ack_pending[ctrl.abort_channel] <= 1'b1;
      end
    end
  end

  // Count symbols, bits, slips, stale symbols and dropped records
  always_ff @(posedge clk) begin
    if (rst || soft_reset) begin
      symbol_count <= '0;
      bit_count <= '0;
      slips <= '0;
      stale <= '0;
      record_drops <= '0;
      record_sent <= 1'b0;
    end else begin
      record_sent <= bit_records.valid;
      if (write_enable && !write_erasure) symbol_count <= symbol_count + 1'b1;
      if (bit_valid) bit_count <= bit_count + 1'b1;
      if (slip && slips != '1) slips <= slips + 1'b1;
      if (drop_stale && stale != '1) stale <= stale + 1'b1;
      if (record_sent && bit_records.dropped && record_drops != '1) begin
        record_drops <= record_drops + 1'b1;
      end
    end
  end

  // Decode the register window
  assign word = csr.address;

  always_comb begin
    read_value = '0;
    read_only = 1'b1;
    known = 1'b1;
    case (word)
      FecStatus[9:2]: begin
        read_value = 32'(status_bits);
        read_only  = 1'b0;
      end
      FecIrqEnable[9:2]: begin
        read_value = 32'(irq_enable);
        read_only  = 1'b0;
      end
      FecTraceback[9:2]: begin
        read_value = 32'(depth);
        read_only  = 1'b0;
      end
      FecRecordBits[9:2]: begin
        read_value = 32'(record_bits);
        read_only  = 1'b0;
      end
      FecSymbols[9:2]: read_value = symbol_count;
      FecBits[9:2]: read_value = bit_count;
      FecSlips[9:2]: read_value = 32'(slips);
      FecStale[9:2]: read_value = 32'(stale);
      FecRecordDrops[9:2]: read_value = 32'(record_drops);
      FecStepCycles[9:2]: read_value = 32'(max_cycles);
      default: begin
        known = 1'b0;
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (word == FecOverflowBase[9:2] + 8'(c)) begin
            read_value = 32'(overflow[c]);
            known = 1'b1;
          end
        end
      end
    endcase
  end

  // Merge the strobed bytes into the current value and check the limits
  always_comb begin
    written = read_value;
    for (int unsigned b = 0; b < 4; b++) begin
      if (csr.write_strobe[b]) written[8*b+:8] = csr.write_data[8*b+:8];
    end
    case (word)
      FecTraceback[9:2]: out_of_range = written < 1 || written > FecTracebackMax;
      FecRecordBits[9:2]: out_of_range = written < 1 || written > RecordBitsMax;
      default: out_of_range = 1'b0;
    endcase
  end

  assign write_ok = csr.request && csr.write && known && !read_only && !out_of_range;

  // Gather sticky status events, where a set wins over a clear in the same cycle
  assign status_set[FecStatusOverflow] = drop_overflow;
  assign status_set[FecStatusRecordDrop] = record_sent && bit_records.dropped;
  assign status_set[FecStatusSlip] = slip;
  assign status_set[FecStatusStale] = drop_stale;
  assign status_clear = write_ok && word == FecStatus[9:2]
                        ? csr.write_data[FecStatusBits-1:0] & {FecStatusBits{csr.write_strobe[0]}}
                        : '0;
  assign status_next = status_bits & ~status_clear | status_set;

  // Hold back a response in the first cycle of a reset, which would answer a request made before it
  assign csr.response = response && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      depth <= DepthWidth'(FecTracebackReset);
      record_bits <= BitCountWidth'(FecRecordBitsReset);
      status_bits <= '0;
      irq_enable <= '0;
      response <= 1'b0;
      csr.error <= 1'b0;
      csr.read_data <= '0;
      csr.interrupt <= 1'b0;
    end else begin
      status_bits   <= soft_reset ? '0 : status_next;
      csr.interrupt <= !soft_reset && |(status_next & ~status_bits & irq_enable);

      if (write_ok) begin
        case (word)
          FecIrqEnable[9:2]: irq_enable <= written[FecStatusBits-1:0];
          FecTraceback[9:2]: depth <= written[DepthWidth-1:0];
          FecRecordBits[9:2]: record_bits <= written[BitCountWidth-1:0];
          default: ;
        endcase
      end

      response <= csr.request;
      csr.error <= csr.request && (!known || csr.write && (read_only || out_of_range));
      csr.read_data <= csr.request && !csr.write ? read_value : '0;
    end
  end

endmodule
