// Record DMA reference model

package ref_dma_pkg;
  import chp_pkg::*;

  localparam int NumSources = 7;
  localparam int NumRings = 4;
  localparam int SlotBytes = 64;
  localparam int BeatsPerRecord = 8;
  localparam int PageBytes = 4096;

  // Register offsets in the DMA window
  localparam int DmaStatus = 'h000;
  localparam int DmaIrqStatus = 'h004;
  localparam int DmaIrqEnable = 'h008;
  localparam int DmaRingMap = 'h00C;
  localparam int DmaSourceDrops = 'h040;
  localparam int DmaAbortDrops = 'h010;
  localparam int RingRegisters = 'h100;
  localparam int RingStride = 32;
  localparam int RingBaseLo = 'h00;
  localparam int RingBaseHi = 'h04;
  localparam int RingSize = 'h08;
  localparam int RingControl = 'h0C;
  localparam int RingWriteIndex = 'h10;
  localparam int RingReadIndex = 'h14;
  localparam int RingThreshold = 'h18;
  localparam int RingDrops = 'h1C;

  localparam logic [31:0] RingMapReset = 32'h3F9C;
  localparam logic [31:0] StatusReset = 32'h100;
  localparam int DropLimit = 16'hFFFF;
  localparam int AfterAbortFlag = 0;

  // Cycles after a ring's error response in which a burst of the ring may still be presented,
  // counted to the cycle its address is first presented. The record of such a burst may have been
  // chosen before the response arrived, and its address can be accepted much later.
  localparam int StopSlackCycles = 3;

  // Source index of each record type
  function automatic int source_of(record_t record);
    case (record.header.record_type)
      RecordMeasurement: return 0;
      // Time-base and sequencer events share the record type, and only the sequencer sends stage changes
      RecordEvent: return record.payload[0][3:0] == 4'(EventStageChange) ? 6 : 1;
      RecordDump, RecordPair: return 2;
      RecordLoop: return 3;
      RecordBitStream: return 4;
      RecordAcquisition: return 5;
      default: return -1;
    endcase
  endfunction

  function automatic string record_image(record_t record);
    return $sformatf("type %02h ch %0d gen %0d task %0d seq %0d time %0d", record.header.record_type,
                     record.header.channel, record.header.generation, record.header.task_num,
                     record.header.sequence_num, record.time_stamp);
  endfunction

  // One burst as seen at the write master
  class ref_dma_burst;
    logic [MasterAddrWidth-1:0] address;
    logic [7:0] length;
    logic [63:0] beats[$];
    longint address_cycle;
    int ring;
    int first_slot;
    int records;
  endclass

  class ref_dma_ring;
    logic [MasterAddrWidth-1:0] base;
    int size;
    int threshold;
    bit enabled;
    bit stopped;
    int write_index;
    int read_index;
    int issue_index;
    int drops;
    int outstanding;
    longint stop_cycle;
    int error_slot;
    record_t slots[int];

    function void reset();
      base = 0;
      size = 0;
      threshold = 0;
      enabled = 0;
      stopped = 0;
      write_index = 0;
      read_index = 0;
      issue_index = 0;
      drops = 0;
      outstanding = 0;
      stop_cycle = -1;
      error_slot = -1;
      slots.delete();
    endfunction

    function bit running();
      return enabled && !stopped && size >= 2;
    endfunction

    function int free_slots();
      if (size < 2) return 0;
      return (read_index - issue_index - 1 + 2 * size) % size;
    endfunction

    function int fill();
      if (size < 2) return 0;
      return (write_index - read_index + size) % size;
    endfunction

    function bit holds(logic [MasterAddrWidth-1:0] address);
      return size > 0 && address >= base && address < base + 40'(SlotBytes) * 40'(size);
    endfunction
  endclass

  class ref_dma_model;
    logic [31:0] ring_map;
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    ref_dma_ring rings[NumRings];
    record_t accepted[NumSources][$];
    int source_drops[NumSources];

    // Aborts: a record of a channel aborted since it arrived, or arriving while its channel aborts, may
    // be written or discarded, and a discarded one counts in DMA_ABORT_DROPS
    int abort_count[MaxChannels];
    bit aborting[MaxChannels];
    int accepted_aborts[NumSources][$];
    int abort_drops;
    // With this set, a channel's mark ends once every unit has acknowledged its abort, so that the
    // records of a paired slave, which reports no switch of its own, are kept after its abort
    bit marks_end_with_abort;
    int presented[NumSources];
    int written[NumSources];
    ref_dma_burst in_flight[$];
    int errors;
    string name;

    // A record presented last cycle waits for its dropped flag
    bit waiting[NumSources];
    record_t waiting_record[NumSources];
    bit in_soft_reset;
    int pre_reset[NumSources];

    // Snapshot export: the next beat's address, the beats not yet seen in a burst, and the beats
    // seen in order
    bit export_running;
    bit export_error;
    longint export_stop_cycle;
    logic [MasterAddrWidth-1:0] export_base;
    logic [MasterAddrWidth-1:0] export_next;
    int export_left;
    int export_in_flight;
    int export_bursts;
    logic [63:0] export_beats[$];
    int records_in_export;

    function new(string name = "dma");
      this.name = name;
      foreach (rings[ring]) rings[ring] = new();
      reset();
    endfunction

    function void error(string message);
      errors++;
      $display("[%s] MISMATCH %s", name, message);
    endfunction

    function void reset();
      ring_map = RingMapReset;
      irq_status = 0;
      irq_enable = 0;
      foreach (rings[ring]) rings[ring].reset();
      foreach (accepted[source]) begin
        accepted[source].delete();
        accepted_aborts[source].delete();
        source_drops[source] = 0;
        waiting[source] = 0;
      end
      foreach (abort_count[channel]) begin
        abort_count[channel] = 0;
        aborting[channel] = 0;
      end
      abort_drops = 0;
      in_flight.delete();
      in_soft_reset = 0;
      export_running = 0;
      export_error = 0;
      export_stop_cycle = -1;
      export_left = 0;
      export_in_flight = 0;
      export_bursts = 0;
      export_beats.delete();
      records_in_export = 0;
    endfunction

    static function bit per_channel(int source);
      return source == 0 || source == 2 || source == 3 || source == 4 || source == 6;
    endfunction

    // A sequencer record of work begun after an abort is written whatever the channel's marks
    static function bit after_abort(int source, record_t record);
      return source == 6 && record.header.flags[AfterAbortFlag];
    endfunction

    function void abort(int channel);
      abort_count[channel]++;
      aborting[channel] = 1;
    endfunction

    // A switch that starts a task clears the channel's abort mark
    function void started(int channel);
      aborting[channel] = 0;
    endfunction

    function void abort_finished(int channel);
      if (marks_end_with_abort) aborting[channel] = 0;
    endfunction

    // Abort count of the record's channel at arrival, or -1 when it arrived during an abort
    function int arrival_mark(int source, record_t record);
      int channel = int'(record.header.channel);
      if (!per_channel(source) || channel >= MaxChannels || after_abort(source, record)) return 0;
      return aborting[channel] ? -1 : abort_count[channel];
    endfunction

    function bit abortable(int source, record_t record, int mark);
      int channel = int'(record.header.channel);
      if (!per_channel(source) || channel >= MaxChannels || after_abort(source, record)) return 0;
      return mark < 0 || mark != abort_count[channel];
    endfunction

    function void drop_queued(int source, record_t record, int mark);
      if (abortable(source, record, mark)) abort_drops++;
      else discard(ring_of_source(source));
    endfunction

    function int ring_of_source(int source);
      return int'((ring_map >> (2 * source)) & 32'h3);
    endfunction

    // Register writes that the DMA answered OKAY, and the response the model expects
    function bit write_allowed(int offset, logic [31:0] data);
      int ring;
      int field;
      if (in_soft_reset) return 0;
      if (offset < RingRegisters) begin
        return offset inside {DmaIrqStatus, DmaIrqEnable, DmaRingMap, DmaAbortDrops} ||
               (offset >= DmaSourceDrops && offset < DmaSourceDrops + 4 * NumSources && offset % 4 == 0);
      end
      ring = (offset - RingRegisters) / RingStride;
      field = (offset - RingRegisters) % RingStride;
      if (ring >= NumRings) return 0;
      case (field)
        RingBaseLo, RingBaseHi, RingSize: return !rings[ring].enabled && rings[ring].outstanding == 0;
        RingControl: return !(data[0] && !rings[ring].enabled && rings[ring].outstanding != 0);
        RingWriteIndex: return 0;
        RingReadIndex, RingThreshold, RingDrops: return 1;
        default: return 0;
      endcase
    endfunction

    function void write_register(int offset, logic [31:0] data);
      int ring;
      if (offset == DmaIrqStatus) irq_status &= ~data;
      else if (offset == DmaIrqEnable) irq_enable = data & 32'hFF;
      else if (offset == DmaRingMap) ring_map = data & 32'h3FFF;
      else if (offset == DmaAbortDrops) abort_drops = 0;
      else if (offset >= DmaSourceDrops && offset < DmaSourceDrops + 4 * NumSources)
        source_drops[(offset - DmaSourceDrops) / 4] = 0;
      else if (offset >= RingRegisters) begin
        ring = (offset - RingRegisters) / RingStride;
        case ((offset - RingRegisters) % RingStride)
          RingBaseLo: rings[ring].base = {rings[ring].base[39:32], data[31:6], 6'd0};
          RingBaseHi: rings[ring].base = {data[7:0], rings[ring].base[31:0]};
          RingSize: rings[ring].size = int'(data[15:0]);
          RingControl: begin
            if (data[0] && !rings[ring].enabled) begin
              rings[ring].write_index = 0;
              rings[ring].read_index = 0;
              rings[ring].issue_index = 0;
              rings[ring].slots.delete();
            end
            if (!data[0]) rings[ring].stopped = 0;
            rings[ring].enabled = data[0];
          end
          RingReadIndex: rings[ring].read_index = int'(data[15:0]);
          RingThreshold: rings[ring].threshold = int'(data[15:0]);
          RingDrops: rings[ring].drops = 0;
          default: ;
        endcase
      end
    endfunction

    // Expected read value of the registers whose value the model knows exactly
    function bit read_expected(int offset, output logic [31:0] value);
      int ring;
      value = 0;
      if (offset == DmaStatus) begin
        // Valid only once the DMA is idle
        value = StatusReset;
        foreach (rings[ring]) value[ring] = rings[ring].stopped;
        value[10] = export_error;
      end else if (offset == DmaIrqStatus) begin
        value = irq_status;
        foreach (rings[ring])
          if (rings[ring].running() && rings[ring].threshold != 0 && rings[ring].fill() >= rings[ring].threshold)
            value[ring] = 1;
      end else if (offset == DmaRingMap) value = ring_map;
      else if (offset == DmaIrqEnable) value = irq_enable;
      else if (offset == DmaAbortDrops) value = 32'(abort_drops > DropLimit ? DropLimit : abort_drops);
      else if (offset >= DmaSourceDrops && offset < DmaSourceDrops + 4 * NumSources)
        value = 32'(source_drops[(offset - DmaSourceDrops) / 4]);
      else if (offset >= RingRegisters && offset < RingRegisters + NumRings * RingStride) begin
        ring = (offset - RingRegisters) / RingStride;
        case ((offset - RingRegisters) % RingStride)
          RingBaseLo: value = {rings[ring].base[31:6], 6'd0};
          RingBaseHi: value = 32'(rings[ring].base[39:32]);
          RingSize: value = 32'(rings[ring].size);
          RingControl: value = 32'(rings[ring].enabled);
          RingWriteIndex: value = 32'(rings[ring].write_index);
          RingReadIndex: value = 32'(rings[ring].read_index);
          RingThreshold: value = 32'(rings[ring].threshold);
          RingDrops: value = 32'(rings[ring].drops);
          default: return 0;
        endcase
      end else return 0;
      return 1;
    endfunction

    // Sample the four record interfaces once per cycle
    function void observe_sources(logic [NumSources-1:0] valid, record_t records[NumSources],
                                  logic [NumSources-1:0] dropped);
      for (int source = 0; source < NumSources; source++) begin
        if (dropped[source] && !waiting[source])
          error($sformatf("source %0d dropped asserted without a record in the cycle before", source));
        if (waiting[source]) begin
          int mark = arrival_mark(source, waiting_record[source]);
          if (dropped[source]) begin
            if (!in_soft_reset && source_drops[source] < DropLimit) source_drops[source]++;
          end else begin
            accepted[source].push_back(waiting_record[source]);
            accepted_aborts[source].push_back(mark);
          end
        end
        waiting[source] = valid[source];
        waiting_record[source] = records[source];
        if (valid[source]) presented[source]++;
      end
    endfunction

    // A burst whose address and data have both been seen
    function void observe_burst(ref_dma_burst burst);
      ref_dma_ring target;
      int offset;
      burst.ring = -1;
      if ((export_running || export_error) && export_left > 0 && burst.address == export_next) begin
        observe_export(burst);
        return;
      end
      burst.records = (int'(burst.length) + 1) / BeatsPerRecord;
      if (export_running && export_bursts > 0 && export_left > 0) records_in_export++;

      // Check the burst's shape
      if (!(burst.length inside {8'd7, 8'd15}) || burst.beats.size() != int'(burst.length) + 1)
        error($sformatf("burst at %h has length %0d and %0d beats", burst.address, burst.length,
                        burst.beats.size()));
      if (burst.address[5:0] != 0) error($sformatf("burst at %h is not 64-byte aligned", burst.address));
      if ((burst.address % PageBytes) + 40'(8 * burst.beats.size()) > PageBytes)
        error($sformatf("burst at %h crosses a 4 KB boundary", burst.address));

      // Find its ring and slot
      foreach (rings[ring])
        if (rings[ring].enabled && rings[ring].holds(burst.address)) burst.ring = ring;
      if (burst.ring < 0) begin
        error($sformatf("burst at %h lies in no enabled ring", burst.address));
        return;
      end
      target = rings[burst.ring];
      offset = int'(burst.address - target.base);
      burst.first_slot = offset / SlotBytes;
      if (burst.first_slot != target.issue_index)
        error($sformatf("ring %0d burst at slot %0d, expected slot %0d", burst.ring, burst.first_slot,
                        target.issue_index));
      if (burst.first_slot + burst.records > target.size)
        error($sformatf("ring %0d burst at slot %0d wraps or runs past the ring", burst.ring, burst.first_slot));
      if (target.stopped && burst.address_cycle > target.stop_cycle + StopSlackCycles)
        error($sformatf("ring %0d written at cycle %0d after its error at cycle %0d", burst.ring,
                        burst.address_cycle, target.stop_cycle));
      if (target.free_slots() < burst.records)
        error($sformatf("ring %0d written with %0d free slots", burst.ring, target.free_slots()));

      // Match each record to its source in arrival order
      for (int index = 0; index < burst.records; index++) begin
        record_t record;
        for (int beat = 0; beat < BeatsPerRecord; beat++)
          record[64*beat+:64] = burst.beats[BeatsPerRecord*index+beat];
        take_record(burst.ring, record);
        target.slots[(burst.first_slot + index) % target.size] = record;
      end

      target.issue_index = (burst.first_slot + burst.records) % target.size;
      target.outstanding++;
      in_flight.push_back(burst);
    endfunction

    // Records ahead of the written one in its source's FIFO were discarded by the ring
    function void take_record(int ring, record_t record);
      int source = source_of(record);
      int position = -1;
      if (source < 0) begin
        error($sformatf("ring %0d holds a record of unknown type: %s", ring, record_image(record)));
        return;
      end
      if (ring_of_source(source) != ring)
        error($sformatf("source %0d record written to ring %0d, mapped to ring %0d", source, ring,
                        ring_of_source(source)));
      foreach (accepted[source][index]) begin
        if (accepted[source][index] == record) begin
          position = index;
          break;
        end
      end
      if (position < 0) begin
        error($sformatf("ring %0d record was never accepted from source %0d: %s", ring, source,
                        record_image(record)));
        return;
      end
      for (int index = 0; index < position; index++)
        drop_queued(source, accepted[source][index], accepted_aborts[source][index]);
      repeat (position + 1) begin
        void'(accepted[source].pop_front());
        void'(accepted_aborts[source].pop_front());
      end
      pre_reset[source] = pre_reset[source] > position + 1 ? pre_reset[source] - position - 1 : 0;
      written[source]++;
    endfunction

    function void discard(int ring);
      if (rings[ring].drops < DropLimit) rings[ring].drops++;
    endfunction

    // The snapshot memory handed an export of a number of words at a host address to the DMA. After
    // an error response a burst at the next address is still taken as the export's, and judged by
    // its cycle, because it may have been started before the response arrived.
    function void start_export(logic [MasterAddrWidth-1:0] address, int words);
      export_running = words > 0;
      export_error = 0;
      export_stop_cycle = -1;
      export_base = {address[MasterAddrWidth-1:3], 3'd0};
      export_next = export_base;
      export_left = words;
      export_bursts = 0;
      export_beats.delete();
      records_in_export = 0;
    endfunction

    // Beats of an export burst in address order, 16 a burst unless the export or the 4 KB page ends first
    function void observe_export(ref_dma_burst burst);
      int room = (PageBytes - int'(burst.address % PageBytes)) / 8;
      int expected = export_left < 16 ? export_left : 16;
      if (room < expected) expected = room;
      burst.records = 0;
      if (int'(burst.length) + 1 != expected || burst.beats.size() != int'(burst.length) + 1)
        error($sformatf("export burst at %h has length %0d and %0d beats, expected %0d beats", burst.address,
                        burst.length, burst.beats.size(), expected));
      if (export_stop_cycle >= 0 && burst.address_cycle > export_stop_cycle + StopSlackCycles)
        error($sformatf("export burst at %h at cycle %0d after its error at cycle %0d", burst.address,
                        burst.address_cycle, export_stop_cycle));
      export_running = 1;
      foreach (burst.beats[beat]) export_beats.push_back(burst.beats[beat]);
      export_next += MasterAddrWidth'(8 * burst.beats.size());
      export_left -= burst.beats.size();
      export_in_flight++;
      export_bursts++;
      in_flight.push_back(burst);
    endfunction

    // The export has ended once every beat was sent or an error stopped it, and every burst was answered
    function bit export_done();
      return export_in_flight == 0 && (export_left == 0 || export_error);
    endfunction

    // Write responses return in issue order
    function void observe_response(logic [1:0] response, longint cycle);
      ref_dma_burst burst;
      ref_dma_ring target;
      if (in_flight.size() == 0) begin
        error("write response without an outstanding burst");
        return;
      end
      burst = in_flight.pop_front();
      if (burst.ring < 0) begin
        export_in_flight--;
        if (response != 2'b00 && !export_error) begin
          export_error = 1;
          export_stop_cycle = cycle;
        end
        if (export_done()) export_running = 0;
        return;
      end
      target = rings[burst.ring];
      target.outstanding--;
      if (!target.enabled || target.stopped) return;
      if (response == 2'b00) begin
        target.write_index = (target.write_index + burst.records) % target.size;
      end else begin
        target.stopped = 1;
        target.stop_cycle = cycle;
        target.error_slot = burst.first_slot;
        irq_status[4+burst.ring] = 1;
      end
    endfunction

    // Once the DMA is idle, every accepted record that was not written was discarded by its ring
    function void settle();
      for (int source = 0; source < NumSources; source++) begin
        foreach (accepted[source][index]) drop_queued(source, accepted[source][index], accepted_aborts[source][index]);
        accepted[source].delete();
        accepted_aborts[source].delete();
      end
    endfunction

    // Forget the records in the source FIFOs once the DMA is idle, after a soft reset left their
    // fate open, so that the counts are exact again from here on
    function void resync();
      foreach (accepted[source]) begin
        accepted[source].delete();
        accepted_aborts[source].delete();
      end
    endfunction

    function int queued();
      int total = 0;
      foreach (accepted[source]) total += accepted[source].size();
      return total;
    endfunction

    // Records already queued may still leave in bursts the DMA had started, so the queues are
    // kept until the reset has ended. Every record offered during the reset is dropped, so one
    // accepted after this call arrived once the DMA had left reset and survives it.
    function void soft_reset_seen();
      in_soft_reset = 1;
      foreach (accepted[source]) pre_reset[source] = accepted[source].size();
    endfunction

    function void soft_reset_done();
      record_t kept[NumSources][$];
      int kept_aborts[NumSources][$];
      foreach (accepted[source]) begin
        repeat (pre_reset[source]) begin
          void'(accepted[source].pop_front());
          void'(accepted_aborts[source].pop_front());
        end
        kept[source] = accepted[source];
        kept_aborts[source] = accepted_aborts[source];
      end
      reset();
      foreach (accepted[source]) begin
        accepted[source] = kept[source];
        accepted_aborts[source] = kept_aborts[source];
        pre_reset[source] = 0;
      end
    endfunction
  endclass

endpackage
