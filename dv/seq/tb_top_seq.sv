// Sequencer top-level testbench, two slices

module tb_top_seq
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumSlices = 2;
  localparam int unsigned NumAntennas = 1;
  localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;
  localparam int Channel = 2;
  localparam int Prn = 3;

  logic   clk = 1'b0;
  chp_env env;

  always #6.11ns clk = ~clk;

  chp_tb_antenna_if antenna0 (.clk(clk));
  chp_tb_axil_if lite (.clk(clk));
  chp_tb_axi_if master (.clk(clk));
  chp_tb_control_if control (.clk(clk));

  `include "chp_tb_dut.svh"

  always @(posedge clk) if (env != null) env.next_cycle();

  // The acquisition engine and the handoff program stand in the testbench, behind forces on the
  // core's idle stream ends
  handoff_request_t handoff_seen[$];
  acq_request_t search_seen[$];
  int stage_records[$];
  int cause_records[$];
  rx_time_t start_of_task;
  int switches_started;

  always @(posedge clk) begin
    if (control.rst_n) begin
      if (dut.core.handoff_requests.valid && dut.core.handoff_requests.ready) begin
        handoff_seen.push_back(dut.core.handoff_requests.payload);
      end
      if (dut.core.acq_requests.valid && dut.core.acq_requests.ready) begin
        search_seen.push_back(dut.core.acq_requests.payload);
      end
      if (dut.core.seq_event_records.valid) begin
        stage_records.push_back(int'(dut.core.seq_event_records.record.payload[0][10:8]));
        cause_records.push_back(int'(dut.core.seq_event_records.record.payload[0][20:16]));
      end
      if (dut.core.commit.switch_valid && dut.core.commit.switch_event.started
          && int'(dut.core.commit.switch_event.channel) == Channel) begin
        switches_started++;
        start_of_task = dut.core.time_bus.sample_index;
      end
    end
  end

  task automatic inject_result(acq_result_t result);
    @(negedge clk);
    force dut.core.acq_results.payload = result;
    force dut.core.acq_results.valid = 1'b1;
    @(posedge clk);
    while (!dut.core.acq_results.ready) @(posedge clk);
    @(negedge clk);
    release dut.core.acq_results.valid;
    release dut.core.acq_results.payload;
  endtask

  task automatic answer_handoff(handoff_request_t request);
    handoff_result_t result;
    result = '0;
    result.channel = request.channel;
    result.task_num = request.task_num;
    result.start_time = request.start_time;
    result.code_rate = 32'h8000_0000;
    @(negedge clk);
    force dut.core.handoff_results.payload = result;
    force dut.core.handoff_results.valid = 1'b1;
    @(posedge clk);
    while (!dut.core.handoff_results.ready) @(posedge clk);
    @(negedge clk);
    release dut.core.handoff_results.valid;
    release dut.core.handoff_results.payload;
  endtask

  task automatic wait_ms(int count);
    env.cycles(count * 81_840);
  endtask

  function automatic void check(bit ok, string what);
    if (!ok) chp_report::error("seq", what);
  endfunction

  task automatic expect_stage_word(logic [31:0] expected, string what);
    logic [31:0] word;
    env.host.read_page(Channel, PageSeqStage, word);
    check(word == expected, $sformatf(
          "%s: page word 56 reads 0x%08h, expected 0x%08h", what, word, expected));
  endtask

  initial begin
    chp_channel_setup setup;
    acq_result_t result;
    logic [31:0] status;
    int expected_causes[$];

    env = new(antenna0, null, lite, master, control, NumChannels);
    $assertoff;
    env.start();
    env.hardware_reset(chp_random::range(4, 40));
    $asserton;
    env.wait_init_done();
    force dut.core.handoff_requests.ready = 1'b1;
    force dut.core.acq_requests.ready = 1'b1;

    // Generator settings committed to the idle channel
    chp_report::info("seq", "commit PRN 3 generator settings to idle channel 2");
    setup = new(Prn);
    setup.write_page(env.host, Channel);
    env.host.commit(Channel, 3'b111);
    env.cycles(200);

    // Short stage timers
    env.host.write_ok(WindowSeq + 16'(SeqHandoffTimeout), 5);
    env.host.write_ok(WindowSeq + 16'(SeqPullInTimeout), 6);
    env.host.write_ok(WindowSeq + 16'(SeqSearchTimeout), 4);
    env.host.write_ok(WindowSeq + 16'(SeqStartLead), 3 * SamplesPerMs);
    env.host.write_ok(WindowSeq + 16'(SeqControl), 32'd1 << SeqAutoHandoffBit);

    // Named result, handoff and start
    chp_report::info("seq", "inject a named result for channel 2");
    result = '0;
    result.named_channel = 1'b1;
    result.channel = channel_t'(Channel);
    result.snapshot_time = dut.core.time_bus.sample_index;
    result.peak_power = 32'd50_000;
    result.floor_power = 32'd100;
    inject_result(result);
    env.cycles(100);
    check(handoff_seen.size() == 1, "no handoff request after the named result");
    if (handoff_seen.size() != 0) begin
      check(handoff_seen[0].result == result, "handoff request does not carry the result");
      answer_handoff(handoff_seen[0]);
    end
    env.cycles(200);
    expect_stage_word(32'h8301_0100 | (32'd1 << StageHandoffStartBit) | 32'(StagePullIn),
                      "after the handoff");
    wait_ms(4);
    check(switches_started == 1, "sequencer start not reported by the correlator array");
    if (handoff_seen.size() != 0) begin
      check(
          start_of_task >= handoff_seen[0].start_time
            && start_of_task <= handoff_seen[0].start_time + 4,
          $sformatf(
          "task started at %0d, start sample %0d", start_of_task, handoff_seen[0].start_time));
    end
    env.host.channel_status(Channel, status);
    check(status[ChannelRunningBit], "channel not running after the sequencer start");

    // Pull-in on noise runs out, no anchor, so a narrow search follows
    chp_report::info("seq", "wait for the pull-in timeout and the narrow search");
    wait_ms(5);
    check(search_seen.size() == 1, "no narrow search request after the pull-in timeout");
    if (search_seen.size() != 0) begin
      check(search_seen[0].channel == channel_t'(Channel), "search for the wrong channel");
      check(search_seen[0].xbi_init == chp_l5_code::xb_init(0, Prn),
            "search carries the wrong XBI state");
      check(search_seen[0].xbq_init == chp_l5_code::xb_init(1, Prn),
            "search carries the wrong XBQ state");
      check(search_seen[0].code_length == 14'(CodeLength), "search carries the wrong code length");
      check(search_seen[0].bin_count == 6'd5, "search carries the wrong bin count");
    end

    // The search times out, and the channel returns to the host's settings
    wait_ms(6);
    expect_stage_word(32'd0, "after the failed search");
    expected_causes = '{2, 3, 11, 14, 16};
    check(cause_records.size() == expected_causes.size(), $sformatf(
          "%0d event records, expected %0d", cause_records.size(), expected_causes.size()));
    foreach (expected_causes[k]) begin
      if (k < cause_records.size()) begin
        check(cause_records[k] == expected_causes[k], $sformatf(
              "record %0d has cause %0d, expected %0d", k, cause_records[k], expected_causes[k]));
      end
    end

    // An abort completes with the sequencer's acknowledge
    chp_report::info("seq", "abort channel 2");
    env.host.abort(Channel);
    wait_ms(1);
    env.host.channel_status(Channel, status);
    check(!status[ChannelAbortBit], "abort did not complete");
    check(!status[ChannelRunningBit], "channel still running after the abort");

    chp_report::finish();
  end

  initial begin
    #50ms;
    chp_report::fatal("seq", "watchdog");
  end

endmodule
