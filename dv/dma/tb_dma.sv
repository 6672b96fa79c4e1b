// Record DMA testbench

module tb_dma
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    // The dump source also sends pair records, as in the dual-antenna build
    parameter bit PairRecords = 1'b0
);

  localparam int unsigned NumSources = DmaSources;
  localparam int unsigned NumRings = DmaRings;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlaveError = 2'b10;
  localparam logic [1:0] RespDecodeError = 2'b11;
  localparam int unsigned CounterLimit = 16'hFFFF;
  localparam logic [63:0] IdMarker = 64'hD0A0_0000_0000_0000;
  localparam record_type_e SourceTypes[NumSources] = '{
      RecordMeasurement,
      RecordEvent,
      RecordDump,
      RecordLoop,
      RecordBitStream,
      RecordAcquisition,
      RecordEvent
  };
  localparam bit SourceChannels[NumSources] = '{1, 0, 1, 1, 1, 0, 1};
  localparam logic [39:0] ExportBase = 40'h80_0000_0000;
  localparam logic [39:0] ExportSpan = 40'h00_0010_0000;

  // Clock, reset and test settings
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;
  string test_name = "dma_random";
  int unsigned errors = 0;
  int unsigned traffic_cycles = 20_000;
  int unsigned watchdog_cycles = 2_000_000;
  int unsigned source_permille = 12;
  int unsigned aw_ready_percent = 70;
  int unsigned w_ready_percent = 80;
  int unsigned response_latency = 20;
  int unsigned service_gap = 200;
  int unsigned ring_size_max = 64;
  int unsigned ring_size_min = 2;
  bit remap = 1'b0;
  logic [7:0] irq_mask = 8'hFF;
  bit exports = 1'b0;
  int unsigned export_valid_percent = 60;
  int unsigned export_beats_max = 700;
  int unsigned export_error_burst = 0;
  int unsigned abort_wait_limit = 0;
  int unsigned abort_permille = 4;

  always #5 clk = !clk;
  always_comb chp_ram_check_pkg::hardware_reset = rst;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == longint'(watchdog_cycles)) begin
      $display("ERROR watchdog: %0d cycles", watchdog_cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // Report a mismatch
  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
  endfunction

  // Interfaces and design
  chp_record_if sources[NumSources] ();
  chp_export_if snapshot_export ();
  chp_csr_if csr ();
  chp_unit_ctrl_if ctrl ();

  logic m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  logic [MasterIdWidth-1:0] m_axi_awid;
  logic [MasterAddrWidth-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [MasterDataWidth-1:0] m_axi_wdata;
  logic [MasterDataWidth/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid = 1'b0;
  logic m_axi_bready;
  logic [MasterIdWidth-1:0] m_axi_bid = '0;
  logic [1:0] m_axi_bresp = RespOkay;
  logic m_axi_arvalid;
  logic [MasterIdWidth-1:0] m_axi_arid;
  logic [MasterAddrWidth-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rready;

  chp_dma #(
      .PairRecords(PairRecords)
  ) dut (
      .clk(clk),
      .rst(rst),
      .measurement_records(sources[DmaSourceMeasurement]),
      .timebase_event_records(sources[DmaSourceEvent]),
      .dump_records(sources[DmaSourceDump]),
      .loop_records(sources[DmaSourceLoop]),
      .bit_stream_records(sources[DmaSourceBitStream]),
      .acquisition_records(sources[DmaSourceAcquisition]),
      .seq_event_records(sources[DmaSourceSeqEvent]),
      .snapshot_export(snapshot_export),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .ctrl(ctrl),
      .csr(csr)
  );

  // Ring configuration as programmed
  logic [39:0] ring_base[NumRings];
  int unsigned ring_size[NumRings];
  int unsigned ring_threshold[NumRings];
  bit ring_enabled[NumRings];
  int unsigned ring_read[NumRings];
  logic [2*NumSources-1:0] ring_map = DmaRingMapReset;

  // Scoreboard of records sent, dropped and received
  typedef struct {
    record_t record;
    int unsigned source;
    longint unsigned sent_cycle;
    bit dropped;
    bit received;
  } sent_t;

  sent_t sent[longint unsigned];
  longint unsigned next_id = 0;
  longint unsigned last_received[NumSources];
  bit have_received[NumSources];
  longint unsigned accounting_start = 0;
  int unsigned lost_in_error[NumRings];
  int unsigned received_count = 0;

  // Memory model state
  logic [63:0] memory[longint unsigned];
  longint unsigned memory_presented[longint unsigned];
  bit aw_waiting = 1'b0;
  longint unsigned aw_first_cycle = 0;
  typedef struct {
    logic [39:0] address;
    int unsigned length;
    bit error;
    int unsigned ring;
    bit export_burst;
    longint unsigned presented;
  } burst_t;
  typedef struct {
    logic [1:0] response;
    longint unsigned due;
  } response_t;
  burst_t address_queue[$];
  logic [64:0] data_queue[$];
  response_t response_queue[$];
  int unsigned beat_in_burst = 0;
  int unsigned bursts_accepted = 0;
  bit hold_responses = 1'b0;
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned bursts_two_records = 0;
  int unsigned error_burst = 0;
  bit error_seen = 1'b0;
  int unsigned error_ring = 0;
  int unsigned error_slot = 0;
  bit counting_lost[NumRings];
  int unsigned interrupts = 0;
  int unsigned irq_mark = 0;
  int unsigned error_irq_mark = 0;

  // Export state shared by the memory model and the export driver
  bit export_active = 1'b0;
  logic [39:0] export_start_address;
  int unsigned export_beats = 0;
  logic [39:0] export_next_address;
  int unsigned export_bursts = 0;
  int unsigned export_bursts_accepted = 0;
  bit export_error_injected = 1'b0;
  int unsigned record_bursts_during_export = 0;
  int unsigned export_boundary_bursts = 0;

  // Find the ring whose slots hold an address
  function automatic int ring_of(logic [39:0] address);
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (ring_size[r] != 0 && address >= ring_base[r]
          && address < ring_base[r] + 40'(64 * ring_size[r])) begin
        return int'(r);
      end
    end
    return -1;
  endfunction

  // Answer the AXI4 write channels
  always @(posedge clk) begin
    if (rst) begin
      address_queue.delete();
      data_queue.delete();
      response_queue.delete();
      beat_in_burst = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && !aw_waiting) aw_first_cycle = cycle;
      aw_waiting = m_axi_awvalid && !m_axi_awready;
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        int ring;
        burst.presented = aw_first_cycle;
        burst.address = m_axi_awaddr;
        burst.length  = int'(m_axi_awlen) + 1;
        bursts_accepted++;
        outstanding++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
        ring = ring_of(m_axi_awaddr);
        burst.ring = ring < 0 ? 0 : ring;
        burst.export_burst = m_axi_awaddr >= ExportBase;
        if (burst.export_burst) begin
          export_bursts_accepted++;
          burst.error = export_error_burst != 0 && export_bursts_accepted == export_error_burst;
        end else begin
          burst.error = error_burst != 0 && bursts_accepted == error_burst;
          if (export_active) record_bursts_during_export++;
        end
        if (m_axi_awsize != 3'd3 || m_axi_awburst != 2'b01 || m_axi_awid != '0
            || m_axi_awlock != 1'b0 || m_axi_awcache != 4'b0011 || m_axi_awprot != '0) begin
          fail($sformatf(
               "burst at %h: size %0d burst %0d id %0d lock %0d cache %b prot %0d",
               m_axi_awaddr,
               m_axi_awsize,
               m_axi_awburst,
               m_axi_awid,
               m_axi_awlock,
               m_axi_awcache,
               m_axi_awprot
               ));
        end
        if ((m_axi_awaddr & 40'hFFF) + 40'(8 * burst.length) > 40'h1000) begin
          fail($sformatf("burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, burst.length));
        end
        if (burst.export_burst) begin
          // Export bursts follow each other through the transfer, as long as the page allows
          if (!export_active || m_axi_awaddr != export_next_address) begin
            fail($sformatf("export burst at %h, expected %h", m_axi_awaddr, export_next_address));
          end
          if (m_axi_awaddr + 40'(8 * burst.length) > export_start_address + 40'(8 * export_beats)) begin
            fail($sformatf("export burst at %h of %0d beats runs past the transfer", m_axi_awaddr,
                           burst.length));
          end
          if (burst.length < 16 && m_axi_awaddr + 40'(8 * burst.length)
              != export_start_address + 40'(8 * export_beats)) begin
            if (((m_axi_awaddr + 40'(8 * burst.length)) & 40'hFFF) != 0) begin
              fail($sformatf("short export burst at %h of %0d beats", m_axi_awaddr, burst.length));
            end
            export_boundary_bursts++;
          end
          export_next_address = m_axi_awaddr + 40'(8 * burst.length);
          export_bursts++;
          if (burst.error) begin
            export_error_injected = 1'b1;
            $display("%0d: memory answers the export burst at %h with an error", cycle, m_axi_awaddr);
          end
        end else begin
          if (burst.length != 8 && burst.length != 16) begin
            fail($sformatf("burst at %h of %0d beats", m_axi_awaddr, burst.length));
          end
          if (ring < 0 || ring_of(m_axi_awaddr + 40'(8 * burst.length - 1)) != ring) begin
            fail($sformatf("burst at %h of %0d beats leaves its ring", m_axi_awaddr, burst.length));
          end
        end
        if (burst.length == 16 && !burst.export_burst) begin
          bursts_two_records++;
        end
        if (burst.error && !burst.export_burst) begin
          error_seen = 1'b1;
          error_ring = burst.ring;
          error_slot = int'((m_axi_awaddr - ring_base[burst.ring]) >> 6);
          counting_lost[burst.ring] = 1'b1;
          error_irq_mark = interrupts;
          $display("%0d: memory answers the burst at %h (ring %0d slot %0d) with an error", cycle,
                   m_axi_awaddr, burst.ring, error_slot);
        end
        if (counting_lost[burst.ring] && !burst.export_burst) begin
          lost_in_error[burst.ring] += burst.length / 8;
        end
        address_queue.push_back(burst);
      end

      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != '1) begin
          fail($sformatf("write strobes %h", m_axi_wstrb));
        end
        data_queue.push_back({m_axi_wlast, m_axi_wdata});
      end

      // Write the beats of the oldest burst
      while (address_queue.size() != 0 && data_queue.size() != 0) begin
        logic [64:0] beat;
        burst_t burst;
        beat  = data_queue.pop_front();
        burst = address_queue[0];
        if (beat[64] != (beat_in_burst == burst.length - 1)) begin
          fail($sformatf("wlast %b on beat %0d of %0d", beat[64], beat_in_burst, burst.length));
        end
        if (!burst.error) begin
          memory[(burst.address+40'(8*beat_in_burst))>>3] = beat[63:0];
          memory_presented[(burst.address+40'(8*beat_in_burst))>>3] = burst.presented;
        end
        beat_in_burst++;
        if (beat_in_burst == burst.length) begin
          response_t response;
          response.response = !burst.error ? RespOkay
              : error_burst % 2 == 1 ? RespDecodeError : RespSlaveError;
          response.due = cycle + longint'($urandom_range(response_latency));
          response_queue.push_back(response);
          void'(address_queue.pop_front());
          beat_in_burst = 0;
        end
      end

      // Return the responses in order once due
      if (m_axi_bvalid && m_axi_bready) begin
        void'(response_queue.pop_front());
        outstanding--;
      end
      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (response_queue.size() != 0 && response_queue[0].due <= cycle && !hold_responses) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= response_queue[0].response;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      m_axi_awready <= $urandom_range(99) < aw_ready_percent;
      m_axi_wready  <= $urandom_range(99) < w_ready_percent;
    end
  end

  // Drive the record sources
  bit traffic_on = 1'b0;
  bit flood = 1'b0;

  // Paced rounds: each source at its shortest spacing from a phase of its own, the sequencer's
  // source with a whole sweep queued behind its port. With pair records, 24 consecutive dump
  // records of a round are each followed by a pair record 31 cycles later, one cycle before the
  // next dump record.
  localparam int unsigned PacedSpacing[NumSources] = '{32, 1024, 32, 64, 100, 64, 1};
  localparam int unsigned PacedCount[NumSources] = '{48, 3, 48, 48, 30, 2, 48};
  localparam int unsigned PairDelay = 31;
  localparam int unsigned PairBurst = 24;
  // Longest wait of a held record while every source keeps its spacing (DMA document)
  localparam int unsigned HeldWaitLimit = 376;
  bit paced = 1'b0;
  longint unsigned paced_start[NumSources];
  int unsigned paced_held_left = 0;
  int unsigned paced_pair_first = 0;
  int unsigned paced_drops = 0;
  int unsigned paced_pairs = 0;
  longint unsigned held_take_last = 0;
  int unsigned held_wait_longest = 0;

  function automatic bit paced_due(int unsigned s);
    longint unsigned offset;
    if (!paced || cycle < paced_start[s]) return 1'b0;
    if (s == DmaSourceSeqEvent) return paced_held_left != 0;
    offset = cycle - paced_start[s];
    return offset % PacedSpacing[s] == 0 && offset / PacedSpacing[s] < PacedCount[s];
  endfunction

  function automatic bit paced_pair_due();
    longint unsigned offset;
    if (!PairRecords || !paced || cycle < paced_start[DmaSourceDump] + PairDelay) return 1'b0;
    offset = cycle - paced_start[DmaSourceDump] - PairDelay;
    return offset % PacedSpacing[DmaSourceDump] == 0
        && offset / PacedSpacing[DmaSourceDump] >= paced_pair_first
        && offset / PacedSpacing[DmaSourceDump] < paced_pair_first + PairBurst;
  endfunction

  // Directed records, one a source at a time
  bit directed_pending[NumSources];
  channel_t directed_channel[NumSources];
  bit directed_slave[NumSources];
  longint unsigned directed_id[NumSources];
  // A drop report reaches the testbench two edges after the record was driven
  longint unsigned sent_id_history[NumSources][2];
  bit sent_valid_history[NumSources][2];
  int unsigned dropped_seen[NumSources];
  int unsigned refused_seen = 0;

  for (genvar s = 0; s < NumSources; s++) begin : g_source
    // The sequencer's source holds each record until ready, and is told of a drop one cycle after
    // the record was taken
    localparam bit Held = s == DmaSourceSeqEvent;
    int unsigned burst_left = 0;
    longint unsigned held_id;
    bit held_taken = 1'b0;
    longint unsigned held_taken_id;

    initial begin
      sources[s].valid  = 1'b0;
      sources[s].record = '0;
    end

    always @(posedge clk) begin
      bit holding;

      // Check the drop report of the record sent or taken last cycle
      if (!rst && sources[s].dropped) begin
        if (Held ? !held_taken : !sent_valid_history[s][1]) begin
          fail($sformatf("source %0d dropped without a record", s));
        end else begin
          sent[Held ? held_taken_id : sent_id_history[s][1]].dropped = 1'b1;
          dropped_seen[s]++;
        end
      end
      if (rst && cycle > 1 && sources[s].dropped) begin
        fail($sformatf("source %0d dropped during hardware reset", s));
      end
      if (Held && !rst && sources[s].valid && !sources[s].ready && sent[held_id].dropped) begin
        fail($sformatf("source %0d: a held record was reported dropped", s));
      end
      held_taken = !rst && sources[s].valid && sources[s].ready;
      held_taken_id = held_id;
      if (Held && held_taken && paced) begin
        if (held_take_last != 0 && int'(cycle - held_take_last) > held_wait_longest) begin
          held_wait_longest = int'(cycle - held_take_last);
        end
        held_take_last = paced_held_left != 0 ? cycle : 0;
      end
      holding = Held && !rst && sources[s].valid && !sources[s].ready;

      sent_id_history[s][1] = sent_id_history[s][0];
      sent_valid_history[s][1] = sent_valid_history[s][0];
      sent_valid_history[s][0] = 1'b0;
      if (holding) begin
        // Keep the record until the DMA takes it
      end else if (directed_pending[s] || paced_due(s) || s == DmaSourceDump && paced_pair_due()
                   || (traffic_on || flood) && (flood || burst_left != 0 || $urandom_range(
              999
          ) < source_permille)) begin
        record_t record;
        sent_t   entry;
        bit      pair;
        if (directed_pending[s] || paced_due(s) || s == DmaSourceDump && paced_pair_due()) begin
          // Paced and directed records leave the random bursts alone
        end else if (burst_left == 0 && !flood && $urandom_range(9) == 0) begin
          burst_left = $urandom_range(12);
        end else if (burst_left != 0) begin
          burst_left--;
        end
        if (Held && paced_due(s)) paced_held_left--;

        // Make a pair record now and then on the dump source, with nothing past its first two
        // payload words, and keep its number there
        pair = PairRecords && s == DmaSourceDump && !directed_pending[s]
            && (paced_pair_due() || !paced_due(s) && $urandom_range(2) == 0);
        if (pair && paced) paced_pairs++;
        record.header.record_type = pair ? RecordPair : SourceTypes[s];
        record.header.channel = 8'($urandom_range(47));
        record.header.generation = 8'($urandom);
        record.header.task_num = 8'($urandom);
        record.header.sequence_num = 16'(next_id);
        record.header.flags = pair ? 16'd0 : 16'($urandom);
        if (directed_pending[s]) begin
          record.header.channel = 8'(directed_channel[s]);
          record.header.flags[0] = directed_slave[s];
          directed_id[s] = next_id;
          directed_pending[s] = 1'b0;
        end
        record.time_stamp = {$urandom, $urandom};
        for (int unsigned w = 0; w < 5; w++) begin
          record.payload[w] = {$urandom, $urandom};
        end
        record.payload[5] = IdMarker | 64'(next_id);
        if (pair) begin
          record.payload[1] = IdMarker | 64'(next_id);
          for (int unsigned w = 2; w < 6; w++) record.payload[w] = '0;
        end
        entry.record = record;
        entry.source = s;
        entry.sent_cycle = cycle;
        entry.dropped = 1'b0;
        entry.received = 1'b0;
        sent[next_id] = entry;
        sent_id_history[s][0] = next_id;
        sent_valid_history[s][0] = 1'b1;
        held_id = next_id;
        next_id++;
        sources[s].valid  <= 1'b1;
        sources[s].record <= record;
      end else begin
        sources[s].valid <= 1'b0;
      end
    end
  end

  // Keep the highest fill of every region
  int unsigned region_fill_most[NumSources];
  always @(posedge clk) begin
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (!rst && int'(dut.records.count[s]) > region_fill_most[s]) begin
        region_fill_most[s] = int'(dut.records.count[s]);
      end
    end
  end

  // Drive the snapshot export: random lengths and addresses, many of them a few beats short of a
  // 4 KB boundary, with random gaps between beats
  bit export_on = 1'b0;
  bit export_idle = 1'b1;
  bit soft_reset_window = 1'b0;
  int unsigned exports_done = 0;
  int unsigned exports_failed = 0;
  int unsigned exports_cut = 0;

  function automatic logic [63:0] export_word(int unsigned transfer, int unsigned beat);
    return {16'(transfer), 8'hE5, 40'(beat)};
  endfunction

  initial begin
    snapshot_export.start_valid = 1'b0;
    snapshot_export.address = '0;
    snapshot_export.beats = '0;
    snapshot_export.valid = 1'b0;
    snapshot_export.data = '0;
  end

  task automatic run_export(int unsigned transfer);
    int unsigned beats;
    logic [39:0] address;
    int unsigned accepted;
    int unsigned written;
    int unsigned waited;
    bit error;
    beats = $urandom_range(9) == 0 ? $urandom_range(16, 1) : $urandom_range(export_beats_max, 1);
    if ($urandom_range(1) == 0) begin
      address = ExportBase + (40'($urandom_range(200)) << 12) + 40'h1000 - 40'(8 * $urandom_range(40, 1));
    end else begin
      address = ExportBase + (40'($urandom_range(100_000)) << 3);
    end

    // Hand over the command
    snapshot_export.start_valid <= 1'b1;
    snapshot_export.address <= address;
    snapshot_export.beats <= 24'(beats);
    @(posedge clk);
    while (!snapshot_export.start_ready) @(posedge clk);
    snapshot_export.start_valid <= 1'b0;
    export_start_address = address;
    export_next_address = address;
    export_beats = beats;
    export_bursts = 0;
    export_error_injected = 1'b0;
    export_active = 1'b1;

    // Present the beats until the DMA reports the end
    accepted = 0;
    waited = 0;
    error = 1'b0;
    forever begin
      if (accepted < beats && (snapshot_export.valid || $urandom_range(99) < export_valid_percent)) begin
        snapshot_export.valid <= 1'b1;
        snapshot_export.data  <= export_word(transfer, accepted);
      end else begin
        snapshot_export.valid <= 1'b0;
      end
      @(posedge clk);
      if (snapshot_export.valid && snapshot_export.ready) accepted++;
      if (snapshot_export.done) begin
        error = snapshot_export.error;
        break;
      end
      if (++waited == 400_000) begin
        fail($sformatf("export %0d of %0d beats at %h not done, %0d beats taken", transfer, beats,
                       address, accepted));
        break;
      end
    end
    snapshot_export.valid <= 1'b0;
    export_active = 1'b0;

    // Check the memory: all beats after a clean end, a correct subset after an error
    written = 0;
    for (int unsigned b = 0; b < beats; b++) begin
      longint unsigned key = longint'((address + 40'(8 * b)) >> 3);
      if (memory.exists(key)) begin
        if (memory[key] != export_word(transfer, b)) begin
          fail($sformatf("export %0d beat %0d at %h holds %h", transfer, b, address + 40'(8 * b),
                         memory[key]));
        end
        memory.delete(key);
        written++;
      end
    end
    if (error) begin
      exports_failed++;
      if (soft_reset_window && !export_error_injected) exports_cut++;
      if (!export_error_injected && !soft_reset_window) begin
        fail($sformatf("export %0d ended with an error that was not injected", transfer));
      end
    end else begin
      exports_done++;
      if (export_error_injected) fail($sformatf("export %0d ended cleanly after an error", transfer));
      if (written != beats || accepted != beats) begin
        fail($sformatf("export %0d: %0d beats taken, %0d written of %0d", transfer, accepted, written,
                       beats));
      end
    end
    $display("%0d: export %0d of %0d beats at %h done, error %b, %0d bursts, %0d beats written", cycle,
             transfer, beats, address, error, export_bursts, written);
  endtask

  initial begin
    int unsigned transfer = 0;
    forever begin
      @(posedge clk);
      if (export_on && !rst) begin
        export_idle = 1'b0;
        run_export(transfer++);
        repeat ($urandom_range(300)) @(posedge clk);
        export_idle = 1'b1;
      end
    end
  end

  // Drive switches and aborts as the register file does: never a second abort of a channel
  // before its acknowledge, and no start of a channel with an abort pending. Every switch is done
  // in the next cycle, and every abort is acknowledged once the channel's queued records are gone.
  bit aborts = 1'b0;
  bit aborts_held = 1'b0;
  logic switch_previous = 1'b0;
  channel_t switch_channel_previous;
  bit abort_pending[MaxChannels];
  longint unsigned abort_cycles[MaxChannels][$];
  int unsigned aborts_sent = 0;
  int unsigned aborts_acknowledged = 0;
  int unsigned max_abort_wait = 0;
  longint unsigned abort_sent_cycle[MaxChannels];
  bit random_starts = 1'b1;
  bit directed_abort = 1'b0;
  bit directed_start = 1'b0;
  channel_t directed_control_channel;

  initial begin
    ctrl.switch_valid  = 1'b0;
    ctrl.switch_event  = '0;
    ctrl.abort_valid   = 1'b0;
    ctrl.abort_channel = '0;
    foreach (abort_pending[c]) abort_pending[c] = 1'b0;
  end

  always @(posedge clk) begin
    switch_t event_word;
    channel_t channel;
    if (rst) begin
      foreach (abort_pending[c]) abort_pending[c] = 1'b0;
    end else begin
      if (ctrl.done_valid != switch_previous
          || (switch_previous && ctrl.done_channel != switch_channel_previous)) begin
        fail("commit done does not follow the switch");
      end
      if (ctrl.abort_ack_valid) begin
        if (!abort_pending[ctrl.abort_ack_channel]) begin
          fail($sformatf("acknowledge of channel %0d without an abort", ctrl.abort_ack_channel));
        end else begin
          int unsigned waited;
          waited = int'(cycle - abort_sent_cycle[ctrl.abort_ack_channel]);
          abort_pending[ctrl.abort_ack_channel] = 1'b0;
          aborts_acknowledged++;
          if (waited > max_abort_wait) max_abort_wait = waited;
        end
      end
    end
    switch_previous <= ctrl.switch_valid && !rst;
    switch_channel_previous <= ctrl.switch_event.channel;

    event_word = switch_t'($urandom);
    event_word.channel = channel_t'($urandom_range(47));
    if (abort_pending[event_word.channel] || !aborts || !random_starts) event_word.started = 1'b0;
    ctrl.switch_valid <= $urandom_range(99) < 3;
    if (directed_start && !rst) begin
      event_word.channel = directed_control_channel;
      event_word.started = 1'b1;
      ctrl.switch_valid <= 1'b1;
      directed_start = 1'b0;
    end
    ctrl.switch_event <= event_word;

    channel = channel_t'($urandom_range(47));
    if (directed_abort && !rst) begin
      channel = directed_control_channel;
      directed_abort = 1'b0;
      abort_pending[channel] = 1'b1;
      abort_sent_cycle[channel] = cycle;
      abort_cycles[channel].push_back(cycle);
      aborts_sent++;
      ctrl.abort_valid <= 1'b1;
      ctrl.abort_channel <= channel;
    end else if (aborts && !aborts_held && !rst && $urandom_range(999) < abort_permille
        && !abort_pending[channel] && !(ctrl.switch_valid && ctrl.switch_event.channel == channel)) begin
      abort_pending[channel] = 1'b1;
      abort_sent_cycle[channel] = cycle;
      abort_cycles[channel].push_back(cycle);
      aborts_sent++;
      ctrl.abort_valid <= 1'b1;
      ctrl.abort_channel <= channel;
    end else begin
      ctrl.abort_valid <= 1'b0;
    end
  end

  // Count interrupt pulses
  always @(posedge clk) begin
    if (!rst && csr.interrupt) begin
      interrupts++;
    end
  end

  // Register access
  bit csr_busy = 1'b0;

  initial begin
    csr.request = 1'b0;
    csr.write = 1'b0;
    csr.address = '0;
    csr.write_data = '0;
    csr.write_strobe = '0;
    csr.soft_reset = 1'b0;
  end

  task automatic access (input bit write, input logic [9:0] offset, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    while (csr_busy) begin
      @(posedge clk);
    end
    csr_busy = 1'b1;
    csr.request <= 1'b1;
    csr.write <= write;
    csr.address <= offset[9:2];
    csr.write_data <= data;
    csr.write_strobe <= strobe;
    @(posedge clk);
    csr.request <= 1'b0;
    @(posedge clk);
    if (!csr.response) begin
      fail($sformatf("no register response at %h", offset));
    end
    read_data = csr.read_data;
    error = csr.error;
    csr_busy = 1'b0;
  endtask

  task automatic write_register(input logic [9:0] offset, input logic [31:0] data);
    logic [31:0] read_data;
    bit error;
    access (1'b1, offset, data, 4'hF, read_data, error);
    if (error) begin
      fail($sformatf("write of %h to %h refused", data, offset));
    end
  endtask

  task automatic read_register(input logic [9:0] offset, output logic [31:0] data);
    bit error;
    access (1'b0, offset, '0, '0, data, error);
    if (error) begin
      fail($sformatf("read of %h refused", offset));
    end
  endtask

  function automatic logic [9:0] ring_register(int unsigned ring, logic [4:0] field);
    return DmaRingBlock + 10'(DmaRingStride * ring) + 10'(field);
  endfunction

  // Check every register against its reset value
  task automatic check_reset_values();
    logic [31:0] value;
    // Records taken in the first cycles after reset may still be queued, or be dropped at a full
    // FIFO or discarded for a disabled ring, so the idle bit and the drop counters are left to the
    // accounting, which starts at the first cycle after reset.
    read_register(DmaStatus, value);
    if ((value & ~(32'(1) << DmaStatusIdleBit)) != 0) begin
      fail($sformatf("DMA_STATUS %h after reset", value));
    end
    read_register(DmaIrqStatus, value);
    if (value != 0) fail($sformatf("DMA_IRQ_STATUS %h after reset", value));
    read_register(DmaIrqEnable, value);
    if (value != 0) fail($sformatf("DMA_IRQ_ENABLE %h after reset", value));
    read_register(DmaRingMap, value);
    if (value != 32'(DmaRingMapReset)) fail($sformatf("DMA_RING_MAP %h after reset", value));
    // A soft reset keeps the abort marks, so a record of a marked channel taken since the reset
    // is counted, and the accounting checks the sum
    read_register(DmaAbortDrops, value);
    if (value != 0 && !aborts) fail($sformatf("DMA_ABORT_DROPS %h after reset", value));
    for (int unsigned r = 0; r < NumRings; r++) begin
      for (int unsigned f = 0; f < 7; f++) begin
        read_register(ring_register(r, 5'(4 * f)), value);
        if (value != 0) fail($sformatf("ring %0d register %0d is %h after reset", r, f, value));
      end
    end
    ring_map = DmaRingMapReset;
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_enabled[r] = 1'b0;
      ring_read[r] = 0;
    end
  endtask

  // Program and enable every ring
  task automatic setup_rings(int unsigned size_max);
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_size[r] = $urandom_range(size_max, ring_size_min);
      ring_base[r] = (40'(r + 1) << 36) | (40'($urandom_range(200)) << 6);
      if (r == 3) begin
        ring_base[r] = ring_base[r] | 40'h0F_0000_0000;
      end
      ring_threshold[r] = ring_size[r] < 2 ? 0 : $urandom_range(ring_size[r] / 2);
      write_register(ring_register(r, DmaRingBaseLo), ring_base[r][31:0]);
      write_register(ring_register(r, DmaRingBaseHi), 32'(ring_base[r][39:32]));
      write_register(ring_register(r, DmaRingSize), ring_size[r]);
      write_register(ring_register(r, DmaRingThreshold), ring_threshold[r]);
      write_register(ring_register(r, DmaRingControl), 32'h1);
      ring_enabled[r] = 1'b1;
      ring_read[r] = 0;
      $display("%0d: ring %0d at %h, %0d slots, threshold %0d", cycle, r, ring_base[r],
               ring_size[r], ring_threshold[r]);
    end
    write_register(DmaIrqEnable, 32'(irq_mask));
  endtask

  // Check one record read from a ring
  task automatic check_record(int unsigned ring, int unsigned slot);
    record_t record;
    logic [39:0] address;
    longint unsigned id;
    logic [63:0] id_word;
    address = ring_base[ring] + 40'(64 * slot);
    for (int unsigned w = 0; w < RecordWords; w++) begin
      longint unsigned key;
      key = longint'((address + 40'(8 * w)) >> 3);
      if (!memory.exists(key)) begin
        fail($sformatf("ring %0d slot %0d word %0d not written", ring, slot, w));
        return;
      end
      record[64*w+:64] = memory[key];
      memory.delete(key);
    end
    // A pair record keeps its number in its second payload word
    id_word = record.header.record_type == RecordPair ? record.payload[1] : record.payload[5];
    if ((id_word & ~64'hFFFF_FFFF_FFFF) != IdMarker) begin
      fail($sformatf("ring %0d slot %0d holds no record", ring, slot));
      return;
    end
    id = longint'(id_word & 64'hFFFF_FFFF_FFFF);
    if (!sent.exists(id)) begin
      fail($sformatf("ring %0d slot %0d holds unknown record %0d", ring, slot, id));
      return;
    end
    if (sent[id].record != record) begin
      fail($sformatf("record %0d corrupted in ring %0d slot %0d", id, ring, slot));
    end
    if (sent[id].dropped) begin
      fail($sformatf("record %0d was reported dropped but reached ring %0d", id, ring));
    end
    // A record queued before an abort of its channel must not be chosen after the abort, unless it
    // is a sequencer record of work begun after an abort, which is kept
    if (SourceChannels[sent[id].source] && !(sent[id].source == DmaSourceSeqEvent
        && record.header.flags[SeqAfterAbortBit]) && memory_presented.exists(longint'(address >> 3))) begin
      longint unsigned presented = memory_presented[longint'(address >> 3)];
      foreach (abort_cycles[record.header.channel][k]) begin
        longint unsigned abort_cycle = abort_cycles[record.header.channel][k];
        if (sent[id].sent_cycle < abort_cycle && presented > abort_cycle + 3) begin
          fail($sformatf("record %0d of channel %0d sent in cycle %0d, written in a burst of cycle %0d after the abort of cycle %0d",
                         id, record.header.channel, sent[id].sent_cycle, presented, abort_cycle));
        end
      end
    end
    if (sent[id].received) begin
      fail($sformatf("record %0d received twice", id));
    end
    if (ring_map[2*sent[id].source+:2] != 2'(ring)) begin
      fail($sformatf("record %0d of source %0d in ring %0d", id, sent[id].source, ring));
    end
    if (have_received[sent[id].source] && id <= last_received[sent[id].source]) begin
      fail($sformatf(
           "record %0d of source %0d after record %0d",
           id,
           sent[id].source,
           last_received[sent[id].source]
           ));
    end
    have_received[sent[id].source] = 1'b1;
    last_received[sent[id].source] = id;
    sent[id].received = 1'b1;
    received_count++;
  endtask

  // Read the records of one ring up to its write index
  task automatic service_ring(int unsigned ring);
    logic [31:0] write_index;
    read_register(ring_register(ring, DmaRingWriteIndex), write_index);
    if (write_index >= ring_size[ring]) begin
      fail($sformatf("ring %0d write index %0d beyond %0d slots", ring, write_index, ring_size[ring]
           ));
      return;
    end
    while (ring_read[ring] != write_index) begin
      check_record(ring, ring_read[ring]);
      ring_read[ring] = ring_read[ring] + 1 == ring_size[ring] ? 0 : ring_read[ring] + 1;
    end
    write_register(ring_register(ring, DmaRingReadIndex), ring_read[ring]);
  endtask

  // Restart a ring stopped by an error response
  task automatic recover_ring(int unsigned ring);
    logic [31:0] value;
    read_register(ring_register(ring, DmaRingWriteIndex), value);
    if (value != error_slot) begin
      fail($sformatf(
           "ring %0d stopped with write index %0d, failed slot %0d", ring, value, error_slot));
    end
    read_register(DmaIrqStatus, value);
    if (!value[DmaIrqErrorLsb+ring]) begin
      fail($sformatf("error interrupt bit of ring %0d clear", ring));
    end
    if (irq_mask[DmaIrqErrorLsb+ring] && interrupts == error_irq_mark) begin
      fail($sformatf("ring %0d stopped without an interrupt", ring));
    end
    service_ring(ring);
    // Hold the responses so that the busy bit cannot clear between the read and the enable
    hold_responses = 1'b1;
    write_register(ring_register(ring, DmaRingControl), 32'h0);
    read_register(DmaStatus, value);
    if (value[DmaStatusBusyLsb+ring]) begin
      bit error;
      access (1'b1, ring_register(ring, DmaRingControl), 32'h1, 4'hF, value, error);
      if (!error) begin
        fail($sformatf("ring %0d enabled while busy", ring));
      end else begin
        $display("%0d: enable of busy ring %0d refused", cycle, ring);
      end
    end
    hold_responses = 1'b0;
    do begin
      read_register(DmaStatus, value);
    end while (value[DmaStatusBusyLsb+ring]);
    if (value[DmaStatusErrorLsb+ring]) begin
      fail($sformatf("ring %0d error bit still set after disable", ring));
    end
    counting_lost[ring] = 1'b0;
    write_register(DmaIrqStatus, 32'(1) << (DmaIrqErrorLsb + ring));
    write_register(ring_register(ring, DmaRingControl), 32'h1);
    ring_read[ring] = 0;
    $display("%0d: ring %0d restarted, %0d records lost in the failed bursts", cycle, ring,
             lost_in_error[ring]);
  endtask

  // Read the fill of a ring
  task automatic read_fill(input int unsigned ring, output int unsigned fill);
    logic [31:0] write_index;
    read_register(ring_register(ring, DmaRingWriteIndex), write_index);
    fill = (int'(write_index) - int'(ring_read[ring]) + int'(ring_size[ring])) % ring_size[ring];
  endtask

  // Service the rings on interrupts and at random gaps
  bit service_on = 1'b0;
  bit service_idle = 1'b1;

  initial begin
    forever begin
      @(posedge clk);
      if (service_on) begin
        logic [31:0] status;
        logic [31:0] irq;
        int unsigned fill_before[NumRings];
        service_idle = 1'b0;
        // Compare the fill bits with the fill before and after reading them
        for (int unsigned r = 0; r < NumRings; r++) begin
          read_fill(r, fill_before[r]);
        end
        read_register(DmaIrqStatus, irq);
        read_register(DmaStatus, status);
        if ((irq & 32'(irq_mask) & 32'h0F) != 0 && interrupts == irq_mark) begin
          fail($sformatf("enabled fill bits %h set without an interrupt", irq & 32'h0F));
        end
        for (int unsigned r = 0; r < NumRings; r++) begin
          int unsigned fill_after;
          read_fill(r, fill_after);
          if (status[DmaStatusErrorLsb+r] || !ring_enabled[r]) begin
            continue;
          end
          if (irq[DmaIrqFillLsb+r] && (ring_threshold[r] == 0 || fill_after < ring_threshold[r])) begin
            fail($sformatf(
                 "fill bit of ring %0d set at fill %0d, threshold %0d",
                 r,
                 fill_after,
                 ring_threshold[r]
                 ));
          end
          if (!irq[DmaIrqFillLsb+r] && ring_threshold[r] != 0
              && fill_before[r] >= ring_threshold[r]) begin
            fail($sformatf(
                 "fill bit of ring %0d clear at fill %0d, threshold %0d",
                 r,
                 fill_before[r],
                 ring_threshold[r]
                 ));
          end
        end
        for (int unsigned r = 0; r < NumRings; r++) begin
          if (status[DmaStatusErrorLsb+r]) begin
            if (!error_seen || error_ring != r) begin
              fail($sformatf("ring %0d stopped without an error response", r));
            end
            recover_ring(r);
          end else if (ring_enabled[r]) begin
            service_ring(r);
          end
        end
        // Clear the fill bits after the read index moved, so that a bit set from now on
        // reports a fill reached with the new read index
        irq_mark = interrupts;
        write_register(DmaIrqStatus, 32'h0F);
        service_idle = 1'b1;
        repeat ($urandom_range(service_gap)) @(posedge clk);
      end
    end
  end

  // Stop the traffic and wait until the DMA is idle and the rings are read
  task automatic drain();
    logic [31:0] status;
    traffic_on = 1'b0;
    export_on  = 1'b0;
    wait (export_idle);
    repeat (4) @(posedge clk);
    do begin
      read_register(DmaStatus, status);
    end while (!status[DmaStatusIdleBit]);
    service_on = 1'b0;
    wait (service_idle);
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (status[DmaStatusErrorLsb+r]) begin
        recover_ring(r);
      end
      if (ring_enabled[r]) begin
        service_ring(r);
      end
    end
  endtask

  // Compare the records sent with those received, dropped and counted
  task automatic check_accounting(string phase);
    int unsigned sent_count[NumSources];
    int unsigned fifo_dropped[NumSources];
    int unsigned received[NumSources];
    int unsigned ring_expected[NumRings];
    logic [31:0] value;
    foreach (sent[id]) begin
      if (sent[id].sent_cycle >= accounting_start) begin
        int unsigned s;
        s = sent[id].source;
        sent_count[s]++;
        if (sent[id].dropped) fifo_dropped[s]++;
        if (sent[id].received) received[s]++;
      end
    end
    for (int unsigned s = 0; s < NumSources; s++) begin
      int unsigned ring;
      ring = ring_map[2*s+:2];
      ring_expected[ring] += sent_count[s] - fifo_dropped[s] - received[s];
      read_register(DmaSourceDrops + 10'(4 * s), value);
      if (value != 32'(fifo_dropped[s] < CounterLimit ? fifo_dropped[s] : CounterLimit)) begin
        fail(
            $sformatf(
            "%s: source %0d drop counter %0d, %0d records dropped", phase, s, value, fifo_dropped[s]
            ));
      end
      $display("%0d: %s: source %0d sent %0d, received %0d, dropped at the FIFO %0d", cycle, phase,
               s, sent_count[s], received[s], fifo_dropped[s]);
    end

    // Every source gets the same share of a saturated DMA under round robin, give or take the
    // records left in FIFOs of different depths when the flood starts and stops
    if (test_name == "dma_saturation") begin
      int unsigned fewest;
      int unsigned most;
      fewest = '1;
      most   = 0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        int unsigned taken;
        taken  = sent_count[s] - fifo_dropped[s];
        fewest = taken < fewest ? taken : fewest;
        most   = taken > most ? taken : most;
      end
      if (most > fewest + 12) begin
        fail($sformatf("%s: sources served unevenly, %0d to %0d records", phase, fewest, most));
      end
    end
    // With aborts the records discarded for them come from every ring, so only the sum is exact
    if (aborts) begin
      int unsigned missing = 0;
      int unsigned counted = 0;
      read_register(DmaAbortDrops, value);
      counted = value;
      for (int unsigned r = 0; r < NumRings; r++) begin
        missing += ring_expected[r];
        counted += lost_in_error[r];
        read_register(ring_register(r, DmaRingDrops), value);
        counted += value;
      end
      if (missing != counted) begin
        fail($sformatf("%s: %0d records missing, %0d counted by the ring and abort counters", phase,
                       missing, counted));
      end
      $display("%0d: %s: %0d records missing, all counted, %0d aborts sent, %0d acknowledged, longest wait %0d cycles",
               cycle, phase, missing, aborts_sent, aborts_acknowledged, max_abort_wait);
      return;
    end
    for (int unsigned r = 0; r < NumRings; r++) begin
      int unsigned discarded;
      discarded = ring_expected[r] - lost_in_error[r];
      read_register(ring_register(r, DmaRingDrops), value);
      if (value != 32'(discarded < CounterLimit ? discarded : CounterLimit)) begin
        fail($sformatf(
             "%s: ring %0d drop counter %0d plus %0d lost in failed bursts, %0d missing",
             phase,
             r,
             value,
             lost_in_error[r],
             ring_expected[r]
             ));
      end
      $display("%0d: %s: ring %0d discarded %0d", cycle, phase, r, value);
    end
  endtask

  // Start a new accounting phase
  task automatic new_phase();
    accounting_start = cycle + 1;
    for (int unsigned s = 0; s < NumSources; s++) begin
      write_register(DmaSourceDrops + 10'(4 * s), '0);
    end
    for (int unsigned r = 0; r < NumRings; r++) begin
      write_register(ring_register(r, DmaRingDrops), '0);
    end
    write_register(DmaAbortDrops, '0);
    for (int unsigned r = 0; r < NumRings; r++) begin
      lost_in_error[r] = 0;
      counting_lost[r] = 1'b0;
    end
  endtask

  // Run traffic with the ring service for a number of cycles
  task automatic run_traffic(int unsigned cycles);
    // Clear fill bits left from a service outside the service loop
    irq_mark = interrupts;
    write_register(DmaIrqStatus, 32'h0F);
    service_on = 1'b1;
    traffic_on = 1'b1;
    export_on  = exports;
    for (int unsigned c = 0; c < cycles; c += 1000) begin
      repeat (1000) @(posedge clk);
      $display("%0d: %0d records sent, %0d received, %0d bursts, %0d of two records", cycle,
               next_id, received_count, bursts_accepted, bursts_two_records);
    end
  endtask

  // Send one directed record and return its number
  task automatic send_directed(int unsigned s, channel_t channel, bit slave, output longint unsigned id);
    directed_channel[s] = channel;
    directed_slave[s] = slave;
    directed_pending[s] = 1'b1;
    wait (!directed_pending[s]);
    id = directed_id[s];
    // Leave the mover time to empty the landing register
    repeat (20) @(posedge clk);
    if (sent[id].dropped) fail($sformatf("directed record %0d dropped at its landing register", id));
  endtask

  // Send an abort or a start of a channel as the register file does, and wait for its answer
  task automatic send_abort(channel_t channel);
    directed_control_channel = channel;
    directed_abort = 1'b1;
    wait (!directed_abort);
    @(posedge clk);
    $display("%0d: abort of channel %0d sent", cycle, channel);
  endtask

  task automatic wait_abort_ack(channel_t channel);
    wait (!abort_pending[channel]);
    $display("%0d: abort of channel %0d acknowledged", cycle, channel);
  endtask

  task automatic send_start(channel_t channel);
    directed_control_channel = channel;
    directed_start = 1'b1;
    wait (!directed_start);
    repeat (2) @(posedge clk);
    $display("%0d: start of channel %0d sent", cycle, channel);
  endtask

  // Paired slave records: a pairing abort, then an abort of the slave alone, with records held at
  // each abort, sent while it waits and sent after its acknowledge, then a start of the channel
  longint unsigned slave_kept[$];
  longint unsigned slave_discarded[$];

  // Stop the write channel behind one record of another channel, so that the records sent next
  // stay queued in the DMA
  task automatic hold_writes(channel_t other);
    longint unsigned id;
    aw_ready_percent = 0;
    w_ready_percent = 0;
    send_directed(DmaSourceLoop, other, 1'b0, id);
    slave_kept.push_back(id);
    repeat (30) @(posedge clk);
  endtask

  task automatic release_writes();
    aw_ready_percent = 100;
    w_ready_percent = 100;
  endtask

  task automatic run_slave_rule();
    localparam channel_t Slave = 5;
    localparam channel_t Other = 7;
    longint unsigned id;
    int unsigned aw_ready_saved;
    int unsigned w_ready_saved;
    aw_ready_saved = aw_ready_percent;
    w_ready_saved = w_ready_percent;
    irq_mark = interrupts;
    write_register(DmaIrqStatus, 32'h0F);
    service_on = 1'b1;

    // Hold records in the DMA over the pairing abort
    hold_writes(Other);
    send_directed(DmaSourceDump, Slave, 1'b1, id);
    slave_discarded.push_back(id);
    send_directed(DmaSourceMeasurement, Slave, 1'b1, id);
    slave_discarded.push_back(id);
    send_directed(DmaSourceDump, Slave, 1'b0, id);
    slave_discarded.push_back(id);
    send_directed(DmaSourceLoop, Slave, 1'b0, id);
    slave_discarded.push_back(id);
    send_directed(DmaSourceDump, Other, 1'b1, id);
    slave_kept.push_back(id);
    repeat (40) @(posedge clk);
    send_abort(Slave);

    // Slave records sent while the abort waits are discarded too
    send_directed(DmaSourceMeasurement, Slave, 1'b1, id);
    slave_discarded.push_back(id);
    repeat (20) @(posedge clk);
    release_writes();
    wait_abort_ack(Slave);

    // After the acknowledge only the slave records are written
    repeat (4) @(posedge clk);
    send_directed(DmaSourceDump, Slave, 1'b1, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceMeasurement, Slave, 1'b1, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceDump, Slave, 1'b0, id);
    slave_discarded.push_back(id);
    send_directed(DmaSourceMeasurement, Slave, 1'b0, id);
    slave_discarded.push_back(id);
    repeat (300) @(posedge clk);

    // Abort the slave alone while its master runs, with a slave record held
    hold_writes(Other);
    send_directed(DmaSourceDump, Slave, 1'b1, id);
    slave_discarded.push_back(id);
    repeat (40) @(posedge clk);
    send_abort(Slave);
    repeat (20) @(posedge clk);
    release_writes();
    wait_abort_ack(Slave);
    repeat (4) @(posedge clk);
    send_directed(DmaSourceDump, Slave, 1'b1, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceMeasurement, Slave, 1'b1, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceDump, Slave, 1'b0, id);
    slave_discarded.push_back(id);
    repeat (300) @(posedge clk);

    // A start of the channel keeps every record again
    send_start(Slave);
    send_directed(DmaSourceDump, Slave, 1'b0, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceMeasurement, Slave, 1'b1, id);
    slave_kept.push_back(id);
    send_directed(DmaSourceLoop, Slave, 1'b0, id);
    slave_kept.push_back(id);
    repeat (300) @(posedge clk);
    aw_ready_percent = aw_ready_saved;
    w_ready_percent = w_ready_saved;
  endtask

  // Check the directed records of the slave rule once the rings are read
  task automatic check_slave_rule();
    foreach (slave_kept[k]) begin
      if (!sent[slave_kept[k]].received) begin
        fail($sformatf("record %0d (channel %0d, slave bit %0d) was discarded", slave_kept[k],
                       sent[slave_kept[k]].record.header.channel,
                       sent[slave_kept[k]].record.header.flags[0]));
      end
    end
    foreach (slave_discarded[k]) begin
      if (sent[slave_discarded[k]].received) begin
        fail($sformatf("record %0d (channel %0d, slave bit %0d) was written", slave_discarded[k],
                       sent[slave_discarded[k]].record.header.channel,
                       sent[slave_discarded[k]].record.header.flags[0]));
      end
    end
    $display("%0d: slave rule: %0d records kept and %0d discarded as expected", cycle,
             slave_kept.size(), slave_discarded.size());
  endtask

  // Send paced rounds while the rings are serviced
  task automatic run_paced(int unsigned rounds);
    int unsigned drops_before;
    drops_before = dropped_seen.sum();
    irq_mark = interrupts;
    write_register(DmaIrqStatus, 32'h0F);
    service_on = 1'b1;
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        paced_start[s] = cycle + 2 + longint'($urandom_range(PacedSpacing[s] - 1));
      end
      paced_held_left = PacedCount[DmaSourceSeqEvent];
      paced_pair_first = $urandom_range(PacedCount[DmaSourceDump] - PairBurst);
      held_take_last = 0;
      paced = 1'b1;
      repeat (3500) @(posedge clk);
      paced = 1'b0;
      paced_drops = dropped_seen.sum() - drops_before;
      $display("%0d: round %0d, %0d records sent, %0d received, %0d dropped at the FIFOs, %0d pair records, longest wait of a held record %0d cycles, highest region fills %p",
               cycle, round, next_id, received_count, paced_drops, paced_pairs, held_wait_longest,
               region_fill_most);
    end
  endtask

  // Poll a register every cycle until the DMA answers, from reset
  task automatic first_access_after_reset(output longint unsigned first_cycle);
    bit error;
    csr_busy = 1'b1;
    do begin
      csr.request <= 1'b1;
      csr.write   <= 1'b0;
      csr.address <= DmaStatus[9:2];
      @(posedge clk);
      first_cycle = cycle - 2;
      error = 1'b1;
      if (csr.response) begin
        error = csr.error;
        if (!error && csr.read_data != 32'h100) begin
          fail($sformatf("DMA_STATUS %h in the first access after reset", csr.read_data));
        end
      end
    end while (error);
    csr.request <= 1'b0;
    @(posedge clk);
    csr_busy = 1'b0;
  endtask

  // Soft reset while bursts are in flight
  task automatic soft_reset_in_burst();
    longint unsigned first_cycle;
    longint unsigned soft_reset_cycle;
    int unsigned refused;
    logic [31:0] value;
    bit error;
    if (exports) begin
      wait (export_active && export_bursts > 1
            && export_next_address + 40'(8 * 64) < export_start_address + 40'(8 * export_beats));
    end
    wait (m_axi_awvalid && m_axi_wvalid && !m_axi_awready);
    @(posedge clk);
    $display("%0d: soft reset with %0d bursts in the memory model", cycle,
             address_queue.size() + response_queue.size());
    service_on = 1'b0;
    wait (service_idle);
    csr.soft_reset <= 1'b1;
    soft_reset_window = 1'b1;
    export_on = 1'b0;
    soft_reset_cycle = cycle;
    flood = 1'b1;
    if ($test$plusargs("soft_reset_pulse")) begin
      // A single-cycle request must still drain and reset once
      @(posedge clk);
    end else begin
      repeat (2) @(posedge clk);
      access (1'b0, DmaRingMap, '0, '0, value, error);
      if (!error || value != 0) begin
        fail($sformatf("read during soft reset answered %h, error %b", value, error));
      end
      access (1'b1, DmaRingMap, '0, 4'hF, value, error);
      if (!error) begin
        fail("register write accepted during soft reset");
      end
      repeat ($urandom_range(40)) @(posedge clk);
    end
    csr.soft_reset <= 1'b0;
    first_access_after_reset(first_cycle);
    if (address_queue.size() != 0 || data_queue.size() != 0 || response_queue.size() != 0
        || m_axi_awvalid || m_axi_wvalid) begin
      fail("soft reset ended with a burst unfinished");
    end
    $display("%0d: soft reset ended, first access in cycle %0d", cycle, first_cycle);
    wait (export_idle);
    soft_reset_window = 1'b0;
    if (exports && exports_cut == 0) fail("the soft reset cut no export short");

    // Check that every record presented during the soft reset was refused with dropped
    refused = 0;
    foreach (sent[id]) begin
      if (sent[id].sent_cycle >= soft_reset_cycle && sent[id].sent_cycle < first_cycle) begin
        refused++;
        if (!sent[id].dropped) begin
          fail($sformatf("record %0d presented during the soft reset without dropped", id));
        end
      end
    end
    if (refused == 0) begin
      fail("no record presented during the soft reset");
    end
    $display("%0d: %0d records refused during the soft reset", cycle, refused);
    accounting_start = first_cycle;
    for (int unsigned s = 0; s < NumSources; s++) begin
      have_received[s] = 1'b0;
    end
    flood = 1'b0;
    memory.delete();
    check_reset_values();
  endtask

  // Hardware reset in mid-traffic
  task automatic hardware_reset_in_traffic();
    longint unsigned first_cycle;
    wait (m_axi_awvalid || m_axi_wvalid);
    service_on = 1'b0;
    wait (service_idle);
    $display("%0d: hardware reset in mid-traffic", cycle);
    flood = 1'b1;
    rst <= 1'b1;
    repeat ($urandom_range(10, 1)) @(posedge clk);
    rst <= 1'b0;
    first_access_after_reset(first_cycle);
    $display("%0d: hardware reset ended, first access in cycle %0d", cycle, first_cycle);
    accounting_start = first_cycle;
    flood = 1'b0;
    memory.delete();
    check_reset_values();
  endtask

  // Disable a ring with bursts outstanding and check that it cannot be enabled or moved until
  // they have completed, and that their responses leave the write index alone
  task automatic check_busy_ring();
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] write_index;
    logic [31:0] held_index;
    bit error;
    bit landed;
    int ring;
    int polls;

    // Let records land first, so that the ring taken below has a write index that its enable must
    // clear. A flop that drives a port starts at zero in the simulator, whatever the seed.
    traffic_on = 1'b1;
    landed = 1'b0;
    polls = 0;
    while (!landed && polls < 200) begin
      for (int r = 0; r < NumRings; r++) begin
        read_register(ring_register(r, DmaRingWriteIndex), value);
        if (value != 0) landed = 1'b1;
      end
      polls++;
    end

    // Hold the responses and take a busy ring, one with records written if there is one soon
    hold_responses = 1'b1;
    ring = -1;
    polls = 0;
    while (ring < 0) begin
      read_register(DmaStatus, status);
      for (int r = 0; r < NumRings; r++) begin
        if (ring < 0 && status[DmaStatusBusyLsb+r]) begin
          read_register(ring_register(r, DmaRingWriteIndex), value);
          if (value != 0 || polls >= 200) ring = r;
        end
      end
      polls++;
    end
    traffic_on = 1'b0;
    write_register(ring_register(ring, DmaRingControl), 32'h0);
    read_register(ring_register(ring, DmaRingWriteIndex), write_index);
    access (1'b1, ring_register(ring, DmaRingControl), 32'h1, 4'hF, value, error);
    if (!error) fail($sformatf("ring %0d enabled while busy", ring));
    access (1'b1, ring_register(ring, DmaRingBaseLo), 32'h40, 4'hF, value, error);
    if (!error) fail($sformatf("base of busy ring %0d written", ring));
    access (1'b1, ring_register(ring, DmaRingSize), 32'd5, 4'hF, value, error);
    if (!error) fail($sformatf("size of busy ring %0d written", ring));
    hold_responses = 1'b0;
    do begin
      read_register(DmaStatus, status);
    end while (status[DmaStatusBusyLsb+ring]);
    read_register(ring_register(ring, DmaRingWriteIndex), value);
    if (value != write_index) begin
      fail($sformatf("disabled ring %0d write index moved from %0d to %0d", ring, write_index, value
           ));
    end
    held_index = write_index;
    write_register(ring_register(ring, DmaRingControl), 32'h1);
    read_register(ring_register(ring, DmaRingWriteIndex), write_index);
    read_register(ring_register(ring, DmaRingReadIndex), value);
    if (write_index != 0 || value != 0) begin
      fail($sformatf(
           "ring %0d enabled with write index %0d, read index %0d", ring, write_index, value));
    end
    ring_read[ring] = 0;
    $display("%0d: ring %0d refused enable, base and size while busy, and its enable cleared write index %0d",
             cycle, ring, held_index);

    // Let the queued records out before the accounting starts
    do begin
      read_register(DmaStatus, status);
    end while (!status[DmaStatusIdleBit]);
    for (int unsigned r = 0; r < NumRings; r++) begin
      service_ring(r);
    end
    new_phase();
  endtask

  // Check the refused register writes
  task automatic check_refused_writes();
    logic [31:0] value;
    bit error;
    access (1'b1, ring_register(0, DmaRingSize), 32'd3, 4'hF, value, error);
    if (!error) fail("size write accepted on an enabled ring");
    access (1'b1, ring_register(0, DmaRingWriteIndex), 32'd1, 4'hF, value, error);
    if (!error) fail("write to the write index accepted");
    access (1'b0, 10'h300, '0, '0, value, error);
    if (!error) fail("read of an unmapped offset accepted");
    access (1'b1, DmaStatus, 32'd0, 4'hF, value, error);
    if (!error) fail("write to DMA_STATUS accepted");
    access (1'b1, DmaRingMap, 32'hFFFF_0000, 4'hC, value, error);
    read_register(DmaRingMap, value);
    if (value != 32'(ring_map)) fail($sformatf("masked map write changed the map to %h", value));
    access (1'b1, DmaRingMap, 32'hFFFF_0A00, 4'h2, value, error);
    read_register(DmaRingMap, value);
    if (value != 32'({6'h0A, ring_map[7:0]})) fail($sformatf("byte write set the map to %h", value));
    write_register(DmaRingMap, 32'(ring_map));
  endtask

  initial begin
    longint unsigned first_cycle;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    void'($value$plusargs("source_permille=%d", source_permille));
    void'($value$plusargs("aw_ready_percent=%d", aw_ready_percent));
    void'($value$plusargs("w_ready_percent=%d", w_ready_percent));
    void'($value$plusargs("response_latency=%d", response_latency));
    void'($value$plusargs("service_gap=%d", service_gap));
    void'($value$plusargs("ring_size_max=%d", ring_size_max));
    void'($value$plusargs("ring_size_min=%d", ring_size_min));
    void'($value$plusargs("irq_mask=%h", irq_mask));
    remap = $test$plusargs("remap");
    void'($value$plusargs("error_burst=%d", error_burst));
    void'($value$plusargs("export_valid_percent=%d", export_valid_percent));
    void'($value$plusargs("export_beats_max=%d", export_beats_max));
    void'($value$plusargs("export_error_burst=%d", export_error_burst));
    void'($value$plusargs("abort_wait_limit=%d", abort_wait_limit));
    void'($value$plusargs("abort_permille=%d", abort_permille));
    exports = $test$plusargs("export");
    aborts = $test$plusargs("aborts");
    $display("%0d: test %s starts", cycle, test_name);
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_size[r] = 0;
      ring_base[r] = '0;
      counting_lost[r] = 1'b0;
      lost_in_error[r] = 0;
    end

    // Leave reset and access the registers at once
    flood = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    first_access_after_reset(first_cycle);
    flood = 1'b0;
    check_reset_values();
    accounting_start = first_cycle;

    setup_rings(ring_size_max);
    check_refused_writes();
    if ($test$plusargs("busy_check")) begin
      check_busy_ring();
    end

    if (test_name == "dma_soft_reset") begin
      run_traffic(traffic_cycles / 2);
      soft_reset_in_burst();
      drain();
      check_accounting("after the soft reset");
      new_phase();
      setup_rings(ring_size_max);
      run_traffic(traffic_cycles / 2);
    end else if (test_name == "dma_hw_reset") begin
      run_traffic(traffic_cycles / 2);
      hardware_reset_in_traffic();
      drain();
      check_accounting("after the hardware reset");
      new_phase();
      setup_rings(ring_size_max);
      run_traffic(traffic_cycles / 2);
    end else if (test_name == "dma_error") begin
      run_traffic(traffic_cycles);
      if (!error_seen) begin
        fail("no error response was injected");
      end
    end else if (test_name == "dma_saturation") begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        write_register(ring_register(ring, DmaRingControl), 32'h0);
        ring_enabled[ring] = 1'b0;
      end
      ring_map = '0;
      write_register(DmaRingMap, '0);
      repeat (50) @(posedge clk);
      new_phase();
      flood = 1'b1;
      for (int unsigned c = 0; c < traffic_cycles; c += 10_000) begin
        repeat (10_000) @(posedge clk);
        $display("%0d: %0d records sent to disabled rings", cycle, next_id);
      end
      flood = 1'b0;
    end else if (test_name == "dma_rates") begin
      run_paced(traffic_cycles / 3500);
    end else if (test_name == "dma_slave") begin
      // Count the discarded records as with aborts, but send no random abort or start
      aborts = 1'b1;
      aborts_held = 1'b1;
      random_starts = 1'b0;
      run_slave_rule();
      drain();
      check_slave_rule();
      check_accounting("after the slave records");
      new_phase();
      run_traffic(traffic_cycles);
    end else if (remap) begin
      run_traffic(traffic_cycles / 2);
      drain();
      check_accounting("before the new ring map");
      new_phase();
      ring_map = (2 * NumSources)'({$urandom, $urandom});
      write_register(DmaRingMap, 32'(ring_map));
      $display("%0d: ring map %h", cycle, ring_map);
      run_traffic(traffic_cycles / 2);
    end else begin
      run_traffic(traffic_cycles);
    end

    drain();
    check_accounting("end");
    if (received_count == 0 && test_name != "dma_saturation") begin
      fail("no record received");
    end
    $display("%0d: at most %0d bursts outstanding", cycle, max_outstanding);
    if (exports) begin
      $display("%0d: %0d exports clean, %0d with an error (%0d cut by the soft reset), %0d record bursts during exports, %0d short bursts at 4 KB",
               cycle, exports_done, exports_failed, exports_cut, record_bursts_during_export,
               export_boundary_bursts);
      if (exports_done < 2) fail("fewer than two exports completed");
      if (record_bursts_during_export == 0) fail("no record burst between export bursts");
      if (export_boundary_bursts == 0) fail("no export burst ended at a 4 KB boundary");
      if (export_error_burst != 0 && exports_failed == 0) fail("no export ended with an error");
    end
    if (aborts) begin
      // Stop sending aborts, so that one sent in the last cycles is not taken for a lost one
      aborts_held = 1'b1;
      repeat (200) @(posedge clk);
      foreach (abort_pending[c]) begin
        if (abort_pending[c]) fail($sformatf("abort of channel %0d never acknowledged", c));
      end
      if (aborts_acknowledged == 0) fail("no abort acknowledged");
      if (abort_wait_limit != 0 && max_abort_wait > abort_wait_limit) begin
        fail($sformatf("an abort waited %0d cycles for its acknowledge, limit %0d", max_abort_wait,
                       abort_wait_limit));
      end
    end
    if (test_name == "dma_rates") begin
      // With the slave taking every beat no source may lose a record, and with a slow slave some must
      if ($test$plusargs("no_drops") && paced_drops != 0) begin
        fail($sformatf("%0d records dropped at the FIFOs while the slave kept up", paced_drops));
      end
      if (!$test$plusargs("no_drops") && paced_drops == 0) begin
        fail("no record dropped under a slow slave");
      end
      if ($test$plusargs("no_drops") && held_wait_longest > HeldWaitLimit) begin
        fail($sformatf("a held record waited %0d cycles, limit %0d", held_wait_longest,
                       HeldWaitLimit));
      end
      if (PairRecords && paced_pairs == 0) fail("no pair record sent");
    end
    if (irq_mask == '0 && interrupts != 0) begin
      fail($sformatf("%0d interrupts with every cause masked", interrupts));
    end
    if (test_name == "dma_saturation") begin
      // No record reaches a ring here, so the burst checks below do not apply
    end else if (test_name != "dma_ring_full" && max_outstanding < 2) begin
      fail("never two bursts outstanding");
    end
    // With the slave taking every beat the paced rounds leave the writer ahead of the mover, so no
    // region holds two records. The slow rounds reach such bursts.
    if (test_name != "dma_ring_full" && test_name != "dma_saturation" && bursts_two_records == 0
        && !(test_name == "dma_rates" && $test$plusargs("no_drops"))) begin
      fail("no burst of two records");
    end
    $display("%0d: %0d records sent, %0d received, %0d interrupts, %0d bursts", cycle, next_id,
             received_count, interrupts, bursts_accepted);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
