// Baseband core shared by both builds

module chp_core
  import chp_pkg::*;
#(
    parameter int unsigned NumAntennas = 1,
    parameter int unsigned NumSlices = 12,
    parameter int unsigned FftLog2 = 15,
    parameter int unsigned CodeLength = chp_pkg::CodeLength
) (
    input logic clk,
    input logic rst_n,

    // Antenna samples and gain codes
    input  logic    [NumAntennas-1:0]                antenna_valid,
    input  sample_t [NumAntennas-1:0]                antenna_i,
    input  sample_t [NumAntennas-1:0]                antenna_q,
    output logic    [NumAntennas-1:0][GainWidth-1:0] antenna_gain,

    // AXI4-Lite register slave
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic [  LiteAddrWidth-1:0] s_axil_awaddr,
    input  logic [                2:0] s_axil_awprot,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    input  logic [  LiteDataWidth-1:0] s_axil_wdata,
    input  logic [LiteDataWidth/8-1:0] s_axil_wstrb,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    output logic [                1:0] s_axil_bresp,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    input  logic [  LiteAddrWidth-1:0] s_axil_araddr,
    input  logic [                2:0] s_axil_arprot,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    output logic [  LiteDataWidth-1:0] s_axil_rdata,
    output logic [                1:0] s_axil_rresp,

    // AXI4 record master, read channels idle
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

    // Timing
    output logic pps,
    input  logic time_mark,
    output logic irq
);

  localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;

  logic rst;

  // Synchronize reset
  chp_reset_sync reset_sync (
      .clk(clk),
      .rst_n_async(rst_n),
      .rst(rst)
  );

  // Unit interconnect
  chp_sample_if #(.NumAntennas(NumAntennas)) samples ();
  chp_time_if time_bus ();
  chp_stream_if #(.payload_t(dump_t)) dumps ();
  chp_stream_if #(.payload_t(packet_t)) packets ();
  chp_stream_if #(.payload_t(latch_t)) latches ();
  chp_stream_if #(.payload_t(seq_commit_t)) seq_commits ();
  chp_stream_if #(.payload_t(event_t)) idu_events ();
  chp_stream_if #(.payload_t(event_t)) loop_events ();
  chp_stream_if #(.payload_t(acq_result_t)) acq_results ();
  chp_stream_if #(.payload_t(acq_request_t)) acq_requests ();
  chp_stream_if #(.payload_t(channel_t)) acq_cancels ();
  chp_stream_if #(.payload_t(handoff_request_t)) handoff_requests ();
  chp_stream_if #(.payload_t(handoff_result_t)) handoff_results ();
  chp_stream_if #(.payload_t(symbol_t)) symbols ();
  chp_rate_if rates ();
  chp_status_if status ();
  chp_commit_if commit ();
  chp_record_if measurement_records ();
  chp_record_if timebase_event_records ();
  chp_record_if dump_records ();
  chp_record_if loop_records ();
  chp_record_if bit_stream_records ();
  chp_record_if acquisition_records ();
  chp_record_if seq_event_records ();
  chp_export_if snapshot_export ();
  chp_snapshot_if snapshot_port ();

  // Configuration bus, one copy per unit
  chp_cfg_if cfg ();
  chp_cfg_if corr_cfg ();
  chp_cfg_if idu_cfg ();
  chp_cfg_if loop_cfg ();

  chp_regs_cfg_split cfg_split (
      .clk (clk),
      .rst (rst),
      .bus (cfg),
      .corr(corr_cfg),
      .idu (idu_cfg),
      .loop(loop_cfg)
  );

  // Commit completion and abort drain
  chp_unit_ctrl_if idu_ctrl ();
  chp_unit_ctrl_if loop_ctrl ();
  chp_unit_ctrl_if dma_ctrl ();
  chp_unit_ctrl_if seq_ctrl ();
  chp_unit_ctrl_if fec_ctrl ();

  // Unit register windows
  chp_csr_if fe_csr ();
  chp_csr_if timebase_csr ();
  chp_csr_if corr_csr ();
  chp_csr_if idu_csr ();
  chp_csr_if loop_csr ();
  chp_csr_if dma_csr ();
  chp_csr_if fec_csr ();
  chp_csr_if acq_csr ();
  chp_csr_if snapshot_csr ();
  chp_csr_if seq_csr ();

  logic [ 9:0] nh10;
  logic [19:0] nh20;
  logic [ 6:0] viterbi_g1;
  logic [ 6:0] viterbi_g2;

  chp_fe #(
      .NumAntennas(NumAntennas)
  ) fe (
      .clk(clk),
      .rst(rst),
      .antenna_valid(antenna_valid),
      .antenna_i(antenna_i),
      .antenna_q(antenna_q),
      .antenna_gain(antenna_gain),
      .samples(samples),
      .csr(fe_csr)
  );

  chp_timebase timebase (
      .clk(clk),
      .rst(rst),
      .samples(samples),
      .time_bus(time_bus),
      .latches(latches),
      .status(status),
      .measurement_records(measurement_records),
      .event_records(timebase_event_records),
      .pps(pps),
      .time_mark(time_mark),
      .csr(timebase_csr)
  );

  chp_corr #(
      .NumAntennas(NumAntennas),
      .NumSlices  (NumSlices),
      .CodeLength (CodeLength)
  ) corr (
      .clk(clk),
      .rst(rst),
      .samples(samples),
      .time_bus(time_bus),
      .cfg(corr_cfg),
      .commit(commit),
      .rates(rates),
      .dumps(dumps),
      .latches(latches),
      .csr(corr_csr)
  );

  chp_idu #(
      .NumChannels(NumChannels),
      .NumAntennas(NumAntennas)
  ) idu (
      .clk(clk),
      .rst(rst),
      .dumps(dumps),
      .packets(packets),
      .cfg(idu_cfg),
      .ctrl(idu_ctrl),
      .status(status),
      .dump_records(dump_records),
      .events(idu_events),
      .symbols(symbols),
      .nh10(nh10),
      .nh20(nh20),
      .csr(idu_csr)
  );

  chp_loop #(
      .NumChannels(NumChannels)
  ) loop (
      .clk(clk),
      .rst(rst),
      .packets(packets),
      .rates(rates),
      .cfg(loop_cfg),
      .ctrl(loop_ctrl),
      .loop_records(loop_records),
      .events(loop_events),
      .csr(loop_csr),
      .handoff_requests(handoff_requests),
      .handoff_results(handoff_results)
  );

  chp_seq #(
      .NumChannels(NumChannels)
  ) seq (
      .clk(clk),
      .rst(rst),
      .idu_events(idu_events),
      .loop_events(loop_events),
      .acq_results(acq_results),
      .acq_requests(acq_requests),
      .acq_cancels(acq_cancels),
      .handoff_requests(handoff_requests),
      .handoff_results(handoff_results),
      .commits(seq_commits),
      .ctrl(seq_ctrl),
      .csr(seq_csr),
      .cfg(cfg),
      .dumps(dumps),
      .rates(rates),
      .time_bus(time_bus),
      .event_records(seq_event_records)
  );

  chp_snapshot #(
      .NumAntennas(NumAntennas)
  ) snapshot (
      .clk(clk),
      .rst(rst),
      .samples(samples),
      .time_bus(time_bus),
      .acq(snapshot_port),
      .export_port(snapshot_export),
      .csr(snapshot_csr)
  );

  chp_acq #(
      .FftLog2(FftLog2),
      .CodeLength(CodeLength)
  ) acq (
      .clk(clk),
      .rst(rst),
      .snapshot(snapshot_port),
      .acq_requests(acq_requests),
      .acq_cancels(acq_cancels),
      .acq_results(acq_results),
      .records(acquisition_records),
      .csr(acq_csr)
  );

  chp_dma #(
      .PairRecords(NumAntennas == 2)
  ) dma (
      .clk(clk),
      .rst(rst),
      .measurement_records(measurement_records),
      .timebase_event_records(timebase_event_records),
      .dump_records(dump_records),
      .loop_records(loop_records),
      .bit_stream_records(bit_stream_records),
      .acquisition_records(acquisition_records),
      .seq_event_records(seq_event_records),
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
      .m_axi_rlast(m_axi_rlast),
      .ctrl(dma_ctrl),
      .csr(dma_csr)
  );

  chp_fec #(
      .NumChannels(NumChannels)
  ) fec (
      .clk(clk),
      .rst(rst),
      .symbols(symbols),
      .ctrl(fec_ctrl),
      .bit_records(bit_stream_records),
      .csr(fec_csr),
      .viterbi_g1(viterbi_g1),
      .viterbi_g2(viterbi_g2)
  );

  chp_regs #(
      .NumChannels(NumChannels),
      .NumAntennas(NumAntennas),
      .NumSlices(NumSlices),
      .FftLog2(FftLog2)
  ) regs (
      .clk(clk),
      .rst(rst),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cfg(cfg),
      .commit(commit),
      .idu_ctrl(idu_ctrl),
      .loop_ctrl(loop_ctrl),
      .dma_ctrl(dma_ctrl),
      .seq_ctrl(seq_ctrl),
      .fec_ctrl(fec_ctrl),
      .seq_commits(seq_commits),
      .fe_csr(fe_csr),
      .timebase_csr(timebase_csr),
      .corr_csr(corr_csr),
      .idu_csr(idu_csr),
      .loop_csr(loop_csr),
      .dma_csr(dma_csr),
      .fec_csr(fec_csr),
      .acq_csr(acq_csr),
      .snapshot_csr(snapshot_csr),
      .seq_csr(seq_csr),
      .nh10(nh10),
      .nh20(nh20),
      .viterbi_g1(viterbi_g1),
      .viterbi_g2(viterbi_g2),
      .irq(irq)
  );

endmodule
