// Record DMA

module chp_dma
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter int unsigned MeasurementDepth = 10,
    parameter int unsigned EventDepth = 4,
    parameter int unsigned DumpDepth = 10,
    // Depth of the dump region when pair records share it
    parameter int unsigned DumpPairDepth = 16,
    parameter int unsigned LoopDepth = 10,
    parameter int unsigned BitStreamDepth = 10,
    parameter int unsigned AcquisitionDepth = 2,
    parameter int unsigned SeqEventDepth = 4,
    parameter int unsigned MaxOutstanding = 8,
    // The integration unit sends pair records among its dump records (dual-antenna build)
    parameter bit PairRecords = 1'b0
) (
    input logic clk,
    input logic rst,

    // Record sources
    chp_record_if.sink measurement_records,
    chp_record_if.sink timebase_event_records,
    chp_record_if.sink dump_records,
    chp_record_if.sink loop_records,
    chp_record_if.sink bit_stream_records,
    chp_record_if.sink acquisition_records,
    chp_record_if.sink seq_event_records,

    // Snapshot export
    chp_export_if.sink snapshot_export,

    // AXI4 record master
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic [    MasterIdWidth-1:0] m_axi_awid,
    output logic [  MasterAddrWidth-1:0] m_axi_awaddr,
    output logic [                  7:0] m_axi_awlen,
    output logic [                  2:0] m_axi_awsize,
    output logic [                  1:0] m_axi_awburst,
    output logic                         m_axi_awlock,
    output logic [                  3:0] m_axi_awcache,
    output logic [                  2:0] m_axi_awprot,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    output logic [  MasterDataWidth-1:0] m_axi_wdata,
    output logic [MasterDataWidth/8-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    input  logic [    MasterIdWidth-1:0] m_axi_bid,
    input  logic [                  1:0] m_axi_bresp,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    output logic [    MasterIdWidth-1:0] m_axi_arid,
    output logic [  MasterAddrWidth-1:0] m_axi_araddr,
    output logic [                  7:0] m_axi_arlen,
    output logic [                  2:0] m_axi_arsize,
    output logic [                  1:0] m_axi_arburst,
    output logic                         m_axi_arlock,
    output logic [                  3:0] m_axi_arcache,
    output logic [                  2:0] m_axi_arprot,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic [    MasterIdWidth-1:0] m_axi_rid,
    input  logic [  MasterDataWidth-1:0] m_axi_rdata,
    input  logic [                  1:0] m_axi_rresp,
    input  logic                         m_axi_rlast,

    // Commit and abort handshakes, registers
    chp_unit_ctrl_if.unit ctrl,
    chp_csr_if.unit       csr
);

  localparam int unsigned NumSources = DmaSources;
  localparam int unsigned NumRings = DmaRings;
  localparam int unsigned SourceWidth = $clog2(NumSources);
  localparam int unsigned RingWidth = $clog2(NumRings);
  localparam int unsigned IndexWidth = DmaRingIndexWidth;
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned RecordBytesLog2 = 6;
  localparam int unsigned SlotAddressWidth = MasterAddrWidth - RecordBytesLog2;
  localparam int unsigned BeatWidth = 4;
  localparam int unsigned BusyWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned OccupancyWidth = 5;
  localparam int unsigned ExportDepth = 16;
  localparam int unsigned ExportIndexWidth = $clog2(ExportDepth);
  localparam logic [DmaSources-1:0] ChannelSources = (DmaSources'(1) << DmaSourceMeasurement)
      | (DmaSources'(1) << DmaSourceDump) | (DmaSources'(1) << DmaSourceLoop)
      | (DmaSources'(1) << DmaSourceBitStream) | (DmaSources'(1) << DmaSourceSeqEvent);
  localparam logic [DmaSources-1:0] AfterAbortSources = DmaSources'(1) << DmaSourceSeqEvent;
  localparam logic [DmaSources-1:0] HeldSources = DmaSources'(1) << DmaSourceSeqEvent;
  localparam logic [DmaSources-1:0] SlaveSources = (DmaSources'(1) << DmaSourceMeasurement)
      | (DmaSources'(1) << DmaSourceDump);
  localparam int unsigned Depths[DmaSources] = '{
      MeasurementDepth,
      EventDepth,
      PairRecords ? DumpPairDepth : DumpDepth,
      LoopDepth,
      BitStreamDepth,
      AcquisitionDepth,
      SeqEventDepth
  };

  // Shortest spacing of each source's records in cycles, in source order. A pair record can follow
  // a dump record by one cycle, so the dump source then gets a second landing register and its
  // spacing counts from the record before last.
  localparam int unsigned Spacings[DmaSources] = '{32, 1024, 32, 64, 100, 64, 64};
  localparam logic [DmaSources-1:0] PairSources = PairRecords ? DmaSources'(1) << DmaSourceDump : '0;

  typedef logic [IndexWidth-1:0] ring_index_t;
  typedef logic [CounterWidth-1:0] counter_t;

  typedef enum logic [1:0] {
    StateRun,
    StateDrain,
    StateReset
  } reset_state_e;

  // Soft reset control
  reset_state_e reset_state;
  logic local_rst;
  logic accepting;
  logic drained;
  logic abandon;

  // Sources and their FIFOs
  logic [NumSources-1:0] source_valid;
  record_t [NumSources-1:0] source_record;
  logic [NumSources-1:0] source_ready;
  logic [NumSources-1:0] source_dropped;
  logic [NumSources-1:0] full_drop;
  logic [NumSources-1:0] fifo_pop_valid;
  logic [NumSources-1:0] fifo_pop_ready;
  logic [NumSources-1:0] fifo_has_two;
  logic [NumSources-1:0] region_full;
  logic records_empty;
  logic [NumSources-1:0] head_killed;
  logic [NumSources-1:0] next_killed;
  logic [NumSources-1:0] move_killed;
  logic [NumSources-1:0][OccupancyWidth-1:0] occupancy;
  logic move_busy;
  logic [SourceWidth-1:0] move_source;
  logic [MasterDataWidth-1:0] record_beat;

  // Aborted channels
  logic [MaxChannels-1:0] kill;
  logic [MaxChannels-1:0] slave_kill;
  logic slave_clear_valid;
  channel_t slave_clear_channel;
  counter_t abort_drops;
  logic abort_drops_write;

  // Arbitration and burst decision
  logic [SourceWidth-1:0] chosen_source;
  logic [RingWidth-1:0] chosen_ring;
  logic [SlotAddressWidth-1:0] chosen_slot;
  logic chosen_double;
  ring_index_t issue_next;
  logic decide_drop;
  logic decide_issue;
  logic decide_kill;

  // Write engine
  logic engine_busy;
  logic engine_load;
  logic engine_export;
  logic [SourceWidth-1:0] engine_source;
  logic [2:0] read_beat;
  logic engine_record_done;
  logic outstanding_push_ready;
  logic response;
  logic [RingWidth-1:0] response_ring;
  logic response_two_records;
  logic response_error;

  // Snapshot export
  logic export_valid;
  logic [MasterAddrWidth-1:0] export_address;
  logic [BeatWidth-1:0] export_last_beat;
  logic export_issue;
  logic export_write;
  logic export_write_free;
  logic [ExportIndexWidth-1:0] export_write_index;
  logic [ExportIndexWidth-1:0] export_read_index;
  logic export_response;
  logic export_busy;
  logic export_failed;

  // Ring state
  logic [NumRings-1:0] ring_enable;
  logic [NumRings-1:0] ring_error;
  logic [NumRings-1:0] ring_running;
  logic [NumRings-1:0] ring_busy;
  logic [NumRings-1:0][BusyWidth-1:0] ring_busy_count;
  logic [NumRings-1:0][31:RecordBytesLog2] ring_base_low;
  logic [NumRings-1:0][7:0] ring_base_high;
  ring_index_t [NumRings-1:0] ring_size;
  ring_index_t [NumRings-1:0] ring_issue;
  ring_index_t [NumRings-1:0] ring_write;
  ring_index_t [NumRings-1:0] ring_read;
  ring_index_t [NumRings-1:0] ring_threshold;
  counter_t [NumRings-1:0] ring_drops;
  logic [NumRings-1:0] irq_fill;
  logic [NumRings-1:0] irq_error;
  logic [NumSources-1:0][RingWidth-1:0] ring_map;
  ring_index_t write_stepped;
  ring_index_t write_next;

  // Register writes to the rings
  logic [NumRings-1:0] ring_selected;
  logic [2:0] register_field;
  logic [31:0] write_merged;
  logic write_refused;

  // Gather the sources
  assign source_valid[DmaSourceMeasurement] = measurement_records.valid;
  assign source_valid[DmaSourceEvent] = timebase_event_records.valid;
  assign source_valid[DmaSourceDump] = dump_records.valid;
  assign source_valid[DmaSourceLoop] = loop_records.valid;
  assign source_record[DmaSourceMeasurement] = measurement_records.record;
  assign source_record[DmaSourceEvent] = timebase_event_records.record;
  assign source_record[DmaSourceDump] = dump_records.record;
  assign source_record[DmaSourceLoop] = loop_records.record;
  assign source_valid[DmaSourceBitStream] = bit_stream_records.valid;
  assign source_valid[DmaSourceAcquisition] = acquisition_records.valid;
  assign source_valid[DmaSourceSeqEvent] = seq_event_records.valid;
  assign source_record[DmaSourceBitStream] = bit_stream_records.record;
  assign source_record[DmaSourceAcquisition] = acquisition_records.record;
  assign source_record[DmaSourceSeqEvent] = seq_event_records.record;
  assign measurement_records.ready = source_ready[DmaSourceMeasurement];
  assign timebase_event_records.ready = source_ready[DmaSourceEvent];
  assign dump_records.ready = source_ready[DmaSourceDump];
  assign loop_records.ready = source_ready[DmaSourceLoop];
  assign bit_stream_records.ready = source_ready[DmaSourceBitStream];
  assign acquisition_records.ready = source_ready[DmaSourceAcquisition];
  assign seq_event_records.ready = source_ready[DmaSourceSeqEvent];
  assign measurement_records.dropped = source_dropped[DmaSourceMeasurement];
  assign timebase_event_records.dropped = source_dropped[DmaSourceEvent];
  assign dump_records.dropped = source_dropped[DmaSourceDump];
  assign loop_records.dropped = source_dropped[DmaSourceLoop];
  assign bit_stream_records.dropped = source_dropped[DmaSourceBitStream];
  assign acquisition_records.dropped = source_dropped[DmaSourceAcquisition];
  assign seq_event_records.dropped = source_dropped[DmaSourceSeqEvent];

  // Sequence the soft reset
  assign local_rst = rst || reset_state == StateReset;
  assign accepting = reset_state == StateRun && !csr.soft_reset;
  assign abandon = reset_state == StateDrain && drained;

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_state <= StateRun;
    end else begin
      unique case (reset_state)
        StateRun: begin
          if (csr.soft_reset) begin
            reset_state <= StateDrain;
          end
        end
        StateDrain: begin
          if (drained) begin
            reset_state <= StateReset;
          end
        end
        default: begin
          if (!csr.soft_reset) begin
            reset_state <= StateRun;
          end
        end
      endcase
    end
  end

  // Queue the records of each source
  chp_dma_records #(
      .NumSources(NumSources),
      .Depths(Depths),
      .ChannelSources(ChannelSources),
      .AfterAbortSources(AfterAbortSources),
      .HeldSources(HeldSources),
      .SlaveSources(SlaveSources),
      .Spacings(Spacings),
      .TwoLandingSources(PairSources),
      .PairSources(PairSources),
      .OccupancyWidth(OccupancyWidth),
      .ExportDepth(ExportDepth)
  ) records (
      .clk(clk),
      .rst(rst),
      .local_rst(local_rst),
      .accepting(accepting),
      .source_valid(source_valid),
      .source_record(source_record),
      .source_ready(source_ready),
      .source_dropped(source_dropped),
      .full_drop(full_drop),
      .queued(fifo_pop_valid),
      .queued_two(fifo_has_two),
      .region_full(region_full),
      .release_head(fifo_pop_ready),
      .export_write(export_write),
      .export_write_index(export_write_index),
      .export_write_data(snapshot_export.data),
      .export_write_free(export_write_free),
      .read(engine_load),
      .read_export(engine_export),
      .read_export_index(export_read_index),
      .read_source(engine_source),
      .read_beat(read_beat),
      .read_data(record_beat),
      .kill(kill),
      .kill_set_valid(ctrl.abort_valid),
      .kill_set_channel(ctrl.abort_channel),
      .kill_clear_valid(ctrl.switch_valid && ctrl.switch_event.started),
      .kill_clear_channel(ctrl.switch_event.channel),
      .slave_kill(slave_kill),
      .slave_clear_valid(slave_clear_valid),
      .slave_clear_channel(slave_clear_channel),
      .head_killed(head_killed),
      .next_killed(next_killed),
      .occupancy(occupancy),
      .move_killed(move_killed),
      .move_busy(move_busy),
      .move_source_out(move_source),
      .empty(records_empty)
  );

  // Pick a record or an export burst
  chp_dma_arbiter #(
      .NumSources(NumSources),
      .NumRings(NumRings),
      .LowSources(HeldSources)
  ) arbiter (
      .clk(clk),
      .local_rst(local_rst),
      .accepting(accepting),
      .queued(fifo_pop_valid),
      .queued_two(fifo_has_two),
      .region_full(region_full),
      .head_killed(head_killed),
      .next_killed(next_killed),
      .release_head(fifo_pop_ready),
      .ring_map(ring_map),
      .ring_running(ring_running),
      .ring_base_low(ring_base_low),
      .ring_base_high(ring_base_high),
      .ring_size(ring_size),
      .ring_issue(ring_issue),
      .ring_read(ring_read),
      .engine_busy(engine_busy),
      .engine_record_done(engine_record_done),
      .engine_source(engine_source),
      .address_waiting(m_axi_awvalid),
      .outstanding_room(outstanding_push_ready),
      .export_valid(export_valid),
      .chosen_source(chosen_source),
      .chosen_ring(chosen_ring),
      .chosen_slot(chosen_slot),
      .chosen_double(chosen_double),
      .issue_next(issue_next),
      .decide_issue(decide_issue),
      .decide_drop(decide_drop),
      .decide_kill(decide_kill),
      .export_issue(export_issue)
  );

  // Plan the snapshot export bursts
  chp_dma_export #(
      .MaxOutstanding(MaxOutstanding),
      .BufferDepth(ExportDepth)
  ) export_planner (
      .clk(clk),
      .rst(rst),
      .local_rst(local_rst),
      .accepting(accepting),
      .snapshot_export(snapshot_export),
      .burst_valid(export_valid),
      .burst_address(export_address),
      .burst_last_beat(export_last_beat),
      .burst_issue(export_issue),
      .buffer_write(export_write),
      .buffer_write_index(export_write_index),
      .buffer_write_free(export_write_free),
      .buffer_read_index(export_read_index),
      .beat_take(engine_load && engine_export),
      .response_valid(export_response),
      .response_error(response_error),
      .abandon(abandon),
      .busy(export_busy),
      .failed_status(export_failed)
  );

  // Write the bursts on the AXI4 master
  chp_dma_writer #(
      .MaxOutstanding(MaxOutstanding),
      .NumSources(NumSources),
      .NumRings(NumRings)
  ) writer (
      .clk(clk),
      .rst(rst),
      .local_rst(local_rst),
      .decide_issue(decide_issue),
      .chosen_source(chosen_source),
      .chosen_ring(chosen_ring),
      .chosen_slot(chosen_slot),
      .chosen_double(chosen_double),
      .export_issue(export_issue),
      .export_address(export_address),
      .export_last_beat(export_last_beat),
      .outstanding_room(outstanding_push_ready),
      .engine_busy(engine_busy),
      .engine_load(engine_load),
      .engine_export(engine_export),
      .engine_source(engine_source),
      .read_beat(read_beat),
      .engine_record_done(engine_record_done),
      .record_beat(record_beat),
      .response(response),
      .response_ring(response_ring),
      .response_two_records(response_two_records),
      .export_response(export_response),
      .response_error(response_error),
      .drained(drained),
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
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

  // Advance the write index of the answered ring
  assign write_stepped = ring_write[response_ring]
                         + (response_two_records ? ring_index_t'(2) : ring_index_t'(1));
  assign write_next = write_stepped == ring_size[response_ring] ? '0 : write_stepped;

  // Hold the ring state
  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    chp_dma_ring #(
        .MaxOutstanding(MaxOutstanding)
    ) ring (
        .clk(clk),
        .local_rst(local_rst),
        .selected(ring_selected[r]),
        .register_field(register_field),
        .enable_strobe(csr.write_strobe[0]),
        .write_data(csr.write_data),
        .write_merged(write_merged),
        .write_refused(write_refused),
        .issue_here(decide_issue && chosen_ring == RingWidth'(r)),
        .issue_next(issue_next),
        .response_here(response && response_ring == RingWidth'(r)),
        .response_error(response_error),
        .write_next(write_next),
        .drop_here(decide_drop && chosen_ring == RingWidth'(r)),
        .ring_enable(ring_enable[r]),
        .ring_error(ring_error[r]),
        .ring_running(ring_running[r]),
        .ring_busy(ring_busy[r]),
        .ring_busy_count(ring_busy_count[r]),
        .ring_base_low(ring_base_low[r]),
        .ring_base_high(ring_base_high[r]),
        .ring_size(ring_size[r]),
        .ring_issue(ring_issue[r]),
        .ring_write(ring_write[r]),
        .ring_read(ring_read[r]),
        .ring_threshold(ring_threshold[r]),
        .ring_drops(ring_drops[r]),
        .irq_fill(irq_fill[r]),
        .irq_error(irq_error[r])
    );
  end

  // Serve the registers and raise the interrupt
  chp_dma_csr #(
      .NumSources(NumSources),
      .NumRings  (NumRings)
  ) registers (
      .clk(clk),
      .rst(rst),
      .local_rst(local_rst),
      .accepting(accepting),
      .csr(csr),
      .ring_selected(ring_selected),
      .register_field(register_field),
      .write_merged(write_merged),
      .write_refused(write_refused),
      .ring_enable(ring_enable),
      .ring_error(ring_error),
      .ring_busy(ring_busy),
      .ring_base_low(ring_base_low),
      .ring_base_high(ring_base_high),
      .ring_size(ring_size),
      .ring_write(ring_write),
      .ring_read(ring_read),
      .ring_threshold(ring_threshold),
      .ring_drops(ring_drops),
      .irq_fill(irq_fill),
      .irq_error(irq_error),
      .ring_map(ring_map),
      .full_drop(full_drop),
      .abort_drops(abort_drops),
      .abort_drops_write(abort_drops_write),
      .records_empty(records_empty),
      .drained(drained),
      .export_busy(export_busy),
      .export_failed(export_failed)
  );

  // Drain aborted channels and answer commits
  chp_dma_abort #(
      .NumSources(NumSources),
      .OccupancyWidth(OccupancyWidth)
  ) abort (
      .clk(clk),
      .rst(rst),
      .local_rst(local_rst),
      .resetting(reset_state != StateRun),
      .ctrl(ctrl),
      .kill(kill),
      .slave_kill(slave_kill),
      .slave_clear_valid(slave_clear_valid),
      .slave_clear_channel(slave_clear_channel),
      .occupancy(occupancy),
      .release_head(fifo_pop_ready),
      .decide_kill(decide_kill),
      .move_killed(move_killed),
      .burst_issue(decide_issue || export_issue),
      .burst_answer(response || export_response),
      .abort_drops(abort_drops),
      .abort_drops_write(abort_drops_write)
  );

  logic unused_signals;
  assign unused_signals = ^{move_busy, move_source};

endmodule
