// Record DMA AXI4 write engine

module chp_dma_writer
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter  int unsigned MaxOutstanding   = 8,
    parameter  int unsigned NumSources       = DmaSources,
    parameter  int unsigned NumRings         = DmaRings,
    localparam int unsigned SourceWidth      = $clog2(NumSources),
    localparam int unsigned RingWidth        = $clog2(NumRings),
    localparam int unsigned RecordBytesLog2  = 6,
    localparam int unsigned SlotAddressWidth = MasterAddrWidth - RecordBytesLog2,
    localparam int unsigned BeatWidth        = 4
) (
    input logic clk,
    input logic rst,
    input logic local_rst,

    // Burst to start, a record burst or an export burst
    input  logic                        decide_issue,
    input  logic [     SourceWidth-1:0] chosen_source,
    input  logic [       RingWidth-1:0] chosen_ring,
    input  logic [SlotAddressWidth-1:0] chosen_slot,
    input  logic                        chosen_double,
    input  logic                        export_issue,
    input  logic [ MasterAddrWidth-1:0] export_address,
    input  logic [       BeatWidth-1:0] export_last_beat,
    output logic                        outstanding_room,

    // Beat reads from the record RAM, answered a cycle later
    output logic                       engine_busy,
    output logic                       engine_load,
    output logic                       engine_export,
    output logic [    SourceWidth-1:0] engine_source,
    output logic [                2:0] read_beat,
    output logic                       engine_record_done,
    input  logic [MasterDataWidth-1:0] record_beat,

    // Write responses
    output logic                 response,
    output logic [RingWidth-1:0] response_ring,
    output logic                 response_two_records,
    output logic                 export_response,
    output logic                 response_error,

    // No burst presented, streaming or awaiting its response
    output logic drained,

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
    input  logic                         m_axi_rlast
);

  localparam int unsigned BeatsPerRecord = RecordWords;
  localparam int unsigned BusyWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned BeatQueueDepth = 2;
  localparam int unsigned BeatCountWidth = $clog2(BeatQueueDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [2:0] BeatBytesLog2 = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [7:0] LenOneRecord = 8'd7;
  localparam logic [7:0] LenTwoRecords = 8'd15;

  typedef struct packed {
    logic export_burst;
    logic [RingWidth-1:0] ring;
    logic two_records;
  } burst_t;

  logic [BeatWidth-1:0] engine_beat;
  logic engine_double;
  logic [BeatWidth-1:0] engine_last_beat;
  logic engine_burst_done;
  logic beat_room;
  logic beat_in_flight;
  logic beat_last;
  logic [BeatCountWidth-1:0] beats_queued;
  logic beat_queue_ready;
  burst_t issue_burst;
  logic outstanding_valid;
  burst_t outstanding_burst;
  logic [BusyWidth-1:0] outstanding_count;

  assign read_beat = engine_beat[2:0];

  assign drained = !m_axi_awvalid && !engine_busy && !beat_in_flight && !m_axi_wvalid
                   && outstanding_count == '0;

  // Present the burst address
  always_ff @(posedge clk) begin
    if (local_rst) begin
      m_axi_awvalid <= 1'b0;
    end else if (decide_issue || export_issue) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_issue) begin
      m_axi_awaddr <= {chosen_slot, RecordBytesLog2'(0)};
      m_axi_awlen  <= chosen_double ? LenTwoRecords : LenOneRecord;
    end else if (export_issue) begin
      m_axi_awaddr <= export_address;
      m_axi_awlen  <= 8'(export_last_beat);
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awsize = BeatBytesLog2;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CacheBufferable;
  assign m_axi_awprot = '0;

  // Read one beat a cycle while the beat queue has room for it
  assign beat_room = BeatCountWidth'(beat_in_flight) + beats_queued
                     < BeatCountWidth'(BeatQueueDepth) + BeatCountWidth'(m_axi_wvalid && m_axi_wready);
  assign engine_load = engine_busy && beat_room;
  assign engine_record_done = engine_load && !engine_export
                              && engine_beat[2:0] == 3'(BeatsPerRecord - 1);
  assign engine_burst_done = engine_export ? engine_load && engine_beat == engine_last_beat
                           : engine_record_done && (engine_beat[3] || !engine_double);

  always_ff @(posedge clk) begin
    if (local_rst) begin
      engine_busy <= 1'b0;
      engine_source <= '0;
      engine_beat <= '0;
      engine_double <= 1'b0;
      engine_export <= 1'b0;
      engine_last_beat <= '0;
    end else if (decide_issue) begin
      engine_busy   <= 1'b1;
      engine_source <= chosen_source;
      engine_beat   <= '0;
      engine_double <= chosen_double;
      engine_export <= 1'b0;
    end else if (export_issue) begin
      engine_busy <= 1'b1;
      engine_beat <= '0;
      engine_double <= 1'b0;
      engine_export <= 1'b1;
      engine_last_beat <= export_last_beat;
    end else if (engine_load) begin
      engine_beat <= engine_beat + 1'b1;
      if (engine_burst_done) begin
        engine_busy <= 1'b0;
      end
    end
  end

  // Follow the RAM read latency
  always_ff @(posedge clk) begin
    if (local_rst) begin
      beat_in_flight <= 1'b0;
    end else begin
      beat_in_flight <= engine_load;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_load) begin
      beat_last <= engine_burst_done;
    end
  end

  chp_fifo #(
      .Width(MasterDataWidth + 1),
      .Depth(BeatQueueDepth)
  ) beat_queue (
      .clk(clk),
      .rst(local_rst),
      .push_valid(beat_in_flight),
      .push_ready(beat_queue_ready),
      .push_data({beat_last, record_beat}),
      .pop_valid(m_axi_wvalid),
      .pop_ready(m_axi_wready),
      .pop_data({m_axi_wlast, m_axi_wdata}),
      .count(beats_queued)
  );

  assign m_axi_wstrb = '1;

  // Track bursts awaiting their response
  assign issue_burst = export_issue ?
      '{export_burst: 1'b1, ring: '0, two_records: 1'b0}
      : '{export_burst: 1'b0, ring: chosen_ring, two_records: chosen_double};

  chp_fifo #(
      .Width($bits(burst_t)),
      .Depth(MaxOutstanding)
  ) outstanding (
      .clk(clk),
      .rst(local_rst),
      .push_valid(decide_issue || export_issue),
      .push_ready(outstanding_room),
      .push_data(issue_burst),
      .pop_valid(outstanding_valid),
      .pop_ready(m_axi_bvalid),
      .pop_data(outstanding_burst),
      .count(outstanding_count)
  );

  assign m_axi_bready = !rst;
  assign response = m_axi_bvalid && outstanding_valid && !outstanding_burst.export_burst;
  assign export_response = m_axi_bvalid && outstanding_valid && outstanding_burst.export_burst;
  assign response_error = m_axi_bresp != RespOkay;
  assign response_ring = outstanding_burst.ring;
  assign response_two_records = outstanding_burst.two_records;

  // Keep the read channels idle
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_rready = 1'b1;

  logic unused_inputs;
  assign unused_inputs = ^{beat_queue_ready, m_axi_bid, m_axi_arready, m_axi_rvalid, m_axi_rid,
                           m_axi_rdata, m_axi_rresp, m_axi_rlast};

endmodule
