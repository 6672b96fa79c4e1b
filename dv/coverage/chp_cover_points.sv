// Cover points of the test plan

module chp_cover_points
  import chp_pkg::*;
#(
    parameter int unsigned NumAntennas = 1,
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,

    // Core interfaces
    input logic                          dump_valid,
    input logic                          dump_ready,
    input dump_t                         dump,
    input logic                          latch_valid,
    input logic                          latch_ready,
    input latch_t                        latch,
    input logic                          cfg_valid,
    input logic                          cfg_ready,
    input cfg_access_t                   cfg_access,
    input logic                          arm_valid,
    input arm_t                          arm,
    input logic                          refuse_valid,
    input logic                          switch_valid,
    input switch_t                       switch_event,
    input logic                          abort_valid,
    input channel_t                      abort_channel,
    input logic                          abort_done_valid,
    input switch_t                       abort_done,
    input logic                          decimated_valid,
    input logic        [NumAntennas-1:0] decimated_blank,
    input logic                          snapshot_capturing,
    input logic                          snapshot_refused,
    input logic        [            6:0] record_dropped,

    // Top ports
    input logic                     s_axil_awvalid,
    input logic [LiteAddrWidth-1:0] s_axil_awaddr,
    input logic                     s_axil_arvalid,
    input logic [LiteAddrWidth-1:0] s_axil_araddr,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [              1:0] m_axi_bresp,
    input logic                     m_axi_wvalid
);

  localparam logic [1:0] RespSlverr = 2'b10;

  // Size the channel arrays by the channel number's width, so every index is in range
  localparam int unsigned Indices = 1 << ChannelWidth;

  logic [Indices-1:0] held;
  logic [Indices-1:0] running;
  logic [Indices-1:0][LfsrWidth-1:0] pending_code;
  logic [Indices-1:0][LfsrWidth-1:0] active_code;
  logic shared_code;
  rx_time_t bunch_time;
  int unsigned bunch_count;
  logic bunch_last;

  // Track held commits, codes and running masters
  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
      running <= '0;
    end else begin
      if (cfg_valid && cfg_ready && cfg_access.op == CfgWrite && cfg_access.word == PageXbiInit) begin
        pending_code[cfg_access.channel] <= LfsrWidth'(cfg_access.data);
      end
      if (arm_valid && arm.kind == ArmCommit && arm.nh20_hold) begin
        held[arm.channel] <= 1'b1;
      end
      if (switch_valid) begin
        held[switch_event.channel] <= 1'b0;
        active_code[switch_event.channel] <= pending_code[switch_event.channel];
      end
      if (dump_valid && dump_ready && !dump.slave) begin
        running[dump.channel] <= 1'b1;
      end
      if (abort_done_valid) begin
        held[abort_done.channel] <= 1'b0;
        running[abort_done.channel] <= 1'b0;
      end
    end
  end

  // Compare a dumping master's code with every other running master
  // Search only on an accepted dump, because a loop evaluated every cycle slows the simulation.
  always_ff @(posedge clk) begin
    shared_code <= 1'b0;
    if (!rst && dump_valid && dump_ready && !dump.slave) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (channel_t'(c) != dump.channel && running[c] && active_code[c] == active_code[dump.channel]) begin
          shared_code <= 1'b1;
        end
      end
    end
  end

  // Count dumps of one sample in a row
  always_ff @(posedge clk) begin
    if (rst) begin
      bunch_count <= 0;
    end else if (dump_valid && dump_ready) begin
      bunch_time  <= dump.sample_time;
      bunch_count <= (bunch_count != 0 && dump.sample_time == bunch_time) ? bunch_count + 1 : 1;
    end
  end
  assign bunch_last = bunch_count == NumChannels - 1;

  // Requirements corner cases
  commit_on_nh20_boundary :
  cover property (@(posedge clk) disable iff (rst)
    switch_valid && !switch_event.started && held[switch_event.channel]);
  latch_chip_rollover :
  cover property (@(posedge clk) disable iff (rst)
    latch_valid && latch_ready && latch.active && latch.code_fraction == '0);
  latch_code_epoch :
  cover property (@(posedge clk) disable iff (rst)
    latch_valid && latch_ready && latch.active && latch.code_fraction == '0 && latch.chip_index == '0);
  two_channels_one_code :
  cover property (@(posedge clk) disable iff (rst) shared_code);
  blanking_during_capture :
  cover property (@(posedge clk) disable iff (rst)
    snapshot_capturing && decimated_valid && |decimated_blank);
  abort_with_dump_waiting :
  cover property (@(posedge clk) disable iff (rst)
    abort_valid && dump_valid && !dump_ready && dump.channel == abort_channel);

  // Load and backpressure
  every_channel_dumps_on_one_sample :
  cover property (@(posedge clk) disable iff (rst)
    dump_valid && dump_ready && bunch_last && dump.sample_time == bunch_time);
  dump_backpressure :
  cover property (@(posedge clk) disable iff (rst) dump_valid && !dump_ready);
  record_refused_by_dma :
  cover property (@(posedge clk) disable iff (rst) |record_dropped);
  memory_write_error :
  cover property (@(posedge clk) disable iff (rst)
    m_axi_bvalid && m_axi_bready && m_axi_bresp == RespSlverr);

  // Commands
  start_refused :
  cover property (@(posedge clk) disable iff (rst) refuse_valid);
  retask_armed :
  cover property (@(posedge clk) disable iff (rst) arm_valid && arm.kind == ArmRetask);
  pair_armed :
  cover property (@(posedge clk) disable iff (rst) arm_valid && arm.pair);
  abort_done_seen :
  cover property (@(posedge clk) disable iff (rst) abort_done_valid);
  snapshot_refused_seen :
  cover property (@(posedge clk) disable iff (rst) snapshot_refused);
  register_write_read_one_address :
  cover property (@(posedge clk) disable iff (rst)
    s_axil_awvalid && s_axil_arvalid && s_axil_awaddr == s_axil_araddr);

  // Resets
  reset_during_dump :
  cover property (@(posedge clk) dump_valid && !rst ##1 rst);
  reset_during_memory_write :
  cover property (@(posedge clk) m_axi_wvalid && !rst ##1 rst);

endmodule

bind chp_core chp_cover_points #(
    .NumAntennas(NumAntennas),
    .NumChannels(NumChannels)
) cover_points (
    .clk(clk),
    .rst(rst),
    .dump_valid(dumps.valid),
    .dump_ready(dumps.ready),
    .dump(dumps.payload),
    .latch_valid(latches.valid),
    .latch_ready(latches.ready),
    .latch(latches.payload),
    .cfg_valid(cfg.valid),
    .cfg_ready(cfg.ready),
    .cfg_access(cfg.access),
    .arm_valid(commit.arm_valid),
    .arm(commit.arm),
    .refuse_valid(commit.refuse_valid),
    .switch_valid(commit.switch_valid),
    .switch_event(commit.switch_event),
    .abort_valid(commit.abort_valid),
    .abort_channel(commit.abort_channel),
    .abort_done_valid(commit.abort_done_valid),
    .abort_done(commit.abort_done),
    .decimated_valid(samples.decimated_valid),
    .decimated_blank(samples.decimated_blank),
    .snapshot_capturing(snapshot_port.capturing),
    .snapshot_refused(snapshot_port.refused),
    .record_dropped({
      measurement_records.dropped,
      timebase_event_records.dropped,
      dump_records.dropped,
      loop_records.dropped,
      bit_stream_records.dropped,
      acquisition_records.dropped,
      seq_event_records.dropped
    }),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_araddr(s_axil_araddr),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_wvalid(m_axi_wvalid)
);
