// Harness common to the top-level testbenches

localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;

logic clk = 1'b0;
chp_env env;

// Run the clock at 81.84 MHz
always #6.11ns clk = ~clk;

chp_tb_antenna_if antenna0 (.clk(clk));
chp_tb_antenna_if antenna1 (.clk(clk));
chp_tb_axil_if lite (.clk(clk));
chp_tb_axi_if master (.clk(clk));
chp_tb_control_if control (.clk(clk));

// Channels whose abort the register file still holds
logic [NumChannels-1:0] aborting_seen = '0;

always @(posedge clk) aborting_seen <= dut.core.regs.aborting;

// Publish what the core's specified interfaces carry, with the values at the clock edge
always @(posedge clk) begin
  if (env != null) env.next_cycle();
  if (env != null && control.rst_n) begin
    if (dut.core.samples.tick) begin
      env.publish_sample(dut.core.time_bus.sample_index, dut.core.time_bus.epoch,
                         dut.core.samples.i[0], dut.core.samples.q[0],
                         dut.core.samples.i[NumAntennas-1], dut.core.samples.q[NumAntennas-1]);
    end
    if (dut.core.samples.decimated_valid) begin
      env.publish_decimated(dut.core.samples.decimated_i[0], dut.core.samples.decimated_q[0],
                            dut.core.samples.decimated_i[NumAntennas-1], dut.core.samples.decimated_q[NumAntennas-1]);
    end
    if (dut.core.dumps.valid && dut.core.dumps.ready) env.publish_dump(dut.core.dumps.payload);
    if (dut.core.latches.valid && dut.core.latches.ready) begin
      env.publish_latch(dut.core.latches.payload);
    end
    if (dut.core.packets.valid && dut.core.packets.ready) begin
      env.publish_packet(dut.core.packets.payload);
    end
    if (dut.core.rates.valid) env.publish_rate(dut.core.rates.write);
    if (dut.core.cfg.valid && dut.core.cfg.ready) env.publish_cfg(dut.core.cfg.access);
    if (dut.core.commit.arm_valid) env.publish_arm(dut.core.commit.arm);
    if (dut.core.commit.refuse_valid) env.publish_refuse(dut.core.commit.refuse_channel);
    if (dut.core.commit.switch_valid) env.publish_switch(dut.core.commit.switch_event);
    if (dut.core.commit.abort_valid) env.publish_abort(dut.core.commit.abort_channel);
    if (dut.core.commit.abort_done_valid) env.publish_abort_done(dut.core.commit.abort_done);
    for (int c = 0; c < NumChannels; c++) begin
      if (aborting_seen[c] && !dut.core.regs.aborting[c]) env.publish_abort_finished(channel_t'(c));
    end
    if (dut.core.measurement_records.valid) env.publish_record(0, dut.core.measurement_records.record);
    if (dut.core.timebase_event_records.valid) begin
      env.publish_record(1, dut.core.timebase_event_records.record);
    end
    if (dut.core.dump_records.valid) env.publish_record(2, dut.core.dump_records.record);
    if (dut.core.loop_records.valid) env.publish_record(3, dut.core.loop_records.record);
    if (env.all_record_sources && dut.core.bit_stream_records.valid) begin
      env.publish_record(4, dut.core.bit_stream_records.record);
    end
    if (env.all_record_sources && dut.core.acquisition_records.valid) begin
      env.publish_record(5, dut.core.acquisition_records.record);
    end
    if (dut.core.seq_event_records.valid && dut.core.seq_event_records.ready) begin
      env.publish_record(6, dut.core.seq_event_records.record);
    end
    if (dut.core.measurement_records.dropped) env.publish_record_dropped(0);
    if (dut.core.timebase_event_records.dropped) env.publish_record_dropped(1);
    if (dut.core.dump_records.dropped) env.publish_record_dropped(2);
    if (dut.core.loop_records.dropped) env.publish_record_dropped(3);
    if (env.all_record_sources && dut.core.bit_stream_records.dropped) env.publish_record_dropped(4);
    if (env.all_record_sources && dut.core.acquisition_records.dropped) env.publish_record_dropped(5);
    if (dut.core.seq_event_records.dropped) env.publish_record_dropped(6);
    env.publish_end_of_cycle();
  end
end

`ifdef CHP_FEC_TESTS
// Feed the core's symbol and bit-stream record interfaces to the navigation bit tests
initial chp_fec_tests::monitor_present = 1;

always @(posedge clk) begin
  symbol_t item;
  if (control.rst_n) begin
    if (dut.core.symbols.valid && dut.core.symbols.ready) begin
      item = dut.core.symbols.payload;
      chp_fec_tests::symbol_queue.push_back('{value: item.value, erasure: item.erasure,
                                              nh20_start: item.nh20_start,
                                              sample_time: longint'(item.sample_time),
                                              generation: int'(item.generation),
                                              task_num: int'(item.task_num)});
      chp_fec_tests::symbol_channel.push_back(int'(item.channel));
    end
    if (dut.core.bit_stream_records.valid) begin
      chp_fec_tests::record_queue.push_back(dut.core.bit_stream_records.record);
    end
  end
end
`endif

// Sequencer testbenches that share this design, each starting its own tests
`ifdef CHP_CASCADE_TESTS
tb_cascade #(
  .NumSlices(NumSlices)
) cascade (
  .clk(clk),
  .antenna0(antenna0),
  .lite(lite),
  .master(master),
  .control(control)
);
`endif
`ifdef CHP_SEQUENCER_TESTS
tb_top_seq #(
  .NumSlices(NumSlices)
) sequencer (
  .clk(clk),
  .antenna0(antenna0),
  .lite(lite),
  .master(master),
  .control(control)
);
`endif

// Tests that one of them starts instead of the harness
function automatic bit sequencer_test(string name);
  bit owned = 1'b0;
`ifdef CHP_CASCADE_TESTS
  owned |= cascade.owns(name);
`endif
`ifdef CHP_SEQUENCER_TESTS
  owned |= sequencer.owns(name);
`endif
  return owned;
endfunction

// Build the environment, reset, and run the selected test
initial begin
  string test_name;

  if (!$value$plusargs("test=%s", test_name)) begin
    chp_report::fatal("harness", "no +test=<name> given");
  end
  if (!sequencer_test(test_name)) run_test(test_name);
end

task automatic run_test(string test_name);
  bit found;

  if (NumAntennas > 1) env = new(antenna0, antenna1, lite, master, control, NumChannels);
  else env = new(antenna0, null, lite, master, control, NumChannels);
  chp_report::info("harness", $sformatf("test %s, %0d antennas, %0d channels", test_name, NumAntennas,
                                        NumChannels));

  // Flops start random and the synchronized reset needs a few edges to reach them, so the bound
  // checkers are enabled when the first reset ends
  $assertoff;
  env.start();
  env.hardware_reset(chp_random::range(4, 40));
  $asserton;

  // Call each test package in a fork of its own, because Verilator would otherwise inline them all into
  // one coroutine, which the C++ compiler takes minutes to build
  fork
    chp_top_tests::run(env, test_name, found);
  join
`ifdef CHP_TRACK_TESTS
  if (!found) begin
    fork
      chp_track_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_SYSTEM_TESTS
  if (!found) begin
    fork
      chp_retune_tests::run(env, test_name, found);
    join
  end
  if (!found) begin
    fork
      chp_heading_tests::run(env, test_name, found);
    join
  end
  if (!found) begin
    fork
      chp_frontend_tests::run(env, test_name, found);
    join
  end
  if (!found) begin
    fork
      chp_abort_tests::run(env, test_name, found);
    join
  end
  if (!found) begin
    fork
      chp_record_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_CORNER_TESTS
  if (!found) begin
    fork
      chp_corner_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_ACQ_TESTS
  if (!found) begin
    fork
      chp_acq_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_SEARCH_TESTS
  if (!found) begin
    fork
      chp_search_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_FEC_TESTS
  if (!found) begin
    fork
      chp_fec_tests::run(env, test_name, found);
    join
  end
`endif
`ifdef CHP_BLANKING_TESTS
  if (!found) begin
    fork
      chp_blanking_tests::run(env, test_name, found);
    join
  end
`endif
  if (!found) chp_report::fatal("harness", {"unknown test ", test_name});
  chp_report::finish();
endtask
