// Top-level design under test

// Define CHP_TB_DUAL for the dual build, or CHP_TB_NETLIST for the netlist, which has no parameters
`ifdef CHP_TB_DUAL
chp_l5_dual_top #(
  .NumSlices(NumSlices)
) dut (
`elsif CHP_TB_NETLIST
chp_l5_top dut (
`else
chp_l5_top #(
  .NumSlices(NumSlices)
) dut (
`endif
  .clk(clk),
  .rst_n(control.rst_n),
  .ant0_valid(antenna0.valid),
  .ant0_i(antenna0.i),
  .ant0_q(antenna0.q),
  .ant0_gain(antenna0.gain),
`ifdef CHP_TB_DUAL
  .ant1_valid(antenna1.valid),
  .ant1_i(antenna1.i),
  .ant1_q(antenna1.q),
  .ant1_gain(antenna1.gain),
`endif
  .s_axil_awvalid(lite.awvalid),
  .s_axil_awready(lite.awready),
  .s_axil_awaddr(lite.awaddr),
  .s_axil_awprot(lite.awprot),
  .s_axil_wvalid(lite.wvalid),
  .s_axil_wready(lite.wready),
  .s_axil_wdata(lite.wdata),
  .s_axil_wstrb(lite.wstrb),
  .s_axil_bvalid(lite.bvalid),
  .s_axil_bready(lite.bready),
  .s_axil_bresp(lite.bresp),
  .s_axil_arvalid(lite.arvalid),
  .s_axil_arready(lite.arready),
  .s_axil_araddr(lite.araddr),
  .s_axil_arprot(lite.arprot),
  .s_axil_rvalid(lite.rvalid),
  .s_axil_rready(lite.rready),
  .s_axil_rdata(lite.rdata),
  .s_axil_rresp(lite.rresp),
  .m_axi_awvalid(master.awvalid),
  .m_axi_awready(master.awready),
  .m_axi_awid(master.awid),
  .m_axi_awaddr(master.awaddr),
  .m_axi_awlen(master.awlen),
  .m_axi_awsize(master.awsize),
  .m_axi_awburst(master.awburst),
  .m_axi_awlock(master.awlock),
  .m_axi_awcache(master.awcache),
  .m_axi_awprot(master.awprot),
  .m_axi_wvalid(master.wvalid),
  .m_axi_wready(master.wready),
  .m_axi_wdata(master.wdata),
  .m_axi_wstrb(master.wstrb),
  .m_axi_wlast(master.wlast),
  .m_axi_bvalid(master.bvalid),
  .m_axi_bready(master.bready),
  .m_axi_bid(master.bid),
  .m_axi_bresp(master.bresp),
  .m_axi_arvalid(master.arvalid),
  .m_axi_arready(master.arready),
  .m_axi_arid(master.arid),
  .m_axi_araddr(master.araddr),
  .m_axi_arlen(master.arlen),
  .m_axi_arsize(master.arsize),
  .m_axi_arburst(master.arburst),
  .m_axi_arlock(master.arlock),
  .m_axi_arcache(master.arcache),
  .m_axi_arprot(master.arprot),
  .m_axi_rvalid(master.rvalid),
  .m_axi_rready(master.rready),
  .m_axi_rid(master.rid),
  .m_axi_rdata(master.rdata),
  .m_axi_rresp(master.rresp),
  .m_axi_rlast(master.rlast),
  .pps(control.pps),
  .time_mark(control.time_mark),
  .irq(control.irq)
);
