// Sequencer top-level testbench, two slices

module tb_top_seq
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
#(
  parameter int unsigned NumSlices = 2
) (
  input logic clk,
  chp_tb_antenna_if antenna0,
  chp_tb_axil_if lite,
  chp_tb_axi_if master,
  chp_tb_control_if control
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumAntennas = 1;
  localparam int unsigned NumChannels = NumSlices * SlotsPerSlice;
  localparam int Channel = 2;
  localparam int Prn = 3;

  // The design under test is the enclosing harness's, and dut reaches it by upward name resolution.
  // Every block below stays idle while env is null, which it is in the harness's own tests.
  chp_env env;
  string  test_name;

  always @(posedge clk) if (env != null) env.next_cycle();

  // The acquisition engine and the handoff program stand in the testbench, behind forces on the
  // core's idle stream ends
  handoff_request_t handoff_seen[$];
  longint unsigned handoff_cycles[$];
  acq_request_t search_seen[$];
  int stage_records[$];
  int cause_records[$];
  rx_time_t start_of_task;
  int switches_started;
  longint unsigned cycle;
  arm_t arms[$];
  longint unsigned arm_cycles[$];
  int refusals;

  always @(posedge clk) begin
    cycle++;
    if (env != null && control.rst_n) begin
      if (dut.core.handoff_requests.valid && dut.core.handoff_requests.ready) begin
        handoff_seen.push_back(dut.core.handoff_requests.payload);
        handoff_cycles.push_back(cycle);
      end
      if (dut.core.commit.arm_valid && int'(dut.core.commit.arm.channel) == Channel) begin
        arms.push_back(dut.core.commit.arm);
        arm_cycles.push_back(cycle);
        chp_report::info("seq", $sformatf("arm of kind %0d, NH20 hold %0d, at sample %0d",
                                          dut.core.commit.arm.kind, dut.core.commit.arm.nh20_hold,
                                          dut.core.time_bus.sample_index));
      end
      if (test_name == "start_lead") trace_completion();
      if (dut.core.commit.switch_valid && int'(dut.core.commit.switch_event.channel) == Channel) begin
        chp_report::info("seq", $sformatf("switch to generation %0d, started %0d, at sample %0d",
                                          dut.core.commit.switch_event.generation,
                                          dut.core.commit.switch_event.started,
                                          dut.core.time_bus.sample_index));
      end
      if (dut.core.commit.refuse_valid && int'(dut.core.commit.refuse_channel) == Channel) begin
        refusals++;
      end
      if (dut.core.acq_requests.valid && dut.core.acq_requests.ready) begin
        search_seen.push_back(dut.core.acq_requests.payload);
      end
      if (dut.core.seq_event_records.valid && dut.core.seq_event_records.ready) begin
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

  // Done reports of the integration unit, loop engine and FEC unit, and the first packet of each
  // generation, which together complete a commit
  generation_t packet_generation = '0;

  function automatic void trace_completion();
    if (dut.core.idu_ctrl.done_valid && int'(dut.core.idu_ctrl.done_channel) == Channel) begin
      chp_report::info("seq", $sformatf("IDU done at sample %0d", dut.core.time_bus.sample_index));
    end
    if (dut.core.loop_ctrl.done_valid && int'(dut.core.loop_ctrl.done_channel) == Channel) begin
      chp_report::info("seq", $sformatf("loop engine done at sample %0d", dut.core.time_bus.sample_index));
    end
    if (dut.core.fec_ctrl.done_valid && int'(dut.core.fec_ctrl.done_channel) == Channel) begin
      chp_report::info("seq", $sformatf("FEC unit done at sample %0d", dut.core.time_bus.sample_index));
    end
    if (dut.core.packets.valid && dut.core.packets.ready
        && int'(dut.core.packets.payload.channel) == Channel
        && dut.core.packets.payload.generation != packet_generation) begin
      packet_generation = dut.core.packets.payload.generation;
      chp_report::info("seq", $sformatf("first packet of generation %0d at sample %0d",
                                        packet_generation, dut.core.time_bus.sample_index));
    end
  endfunction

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

  task automatic answer_handoff(handoff_request_t request, rx_time_t start_time = '0);
    handoff_result_t result;
    result = '0;
    result.channel = request.channel;
    result.task_num = request.task_num;
    result.start_time = start_time != '0 ? start_time : request.start_time;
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

  // Events of the IDU and the loop engine, forced onto their ports into the sequencer
  task automatic inject_idu_event(event_kind_e kind, logic [31:0] data);
    @(negedge clk);
    force dut.core.idu_events.payload = '{kind, channel_t'(Channel), '0, data};
    force dut.core.idu_events.valid = 1'b1;
    @(posedge clk);
    while (!dut.core.idu_events.ready) @(posedge clk);
    @(negedge clk);
    release dut.core.idu_events.valid;
    release dut.core.idu_events.payload;
  endtask

  task automatic inject_loop_fault();
    @(negedge clk);
    force dut.core.loop_events.payload = '{EventLoopFault, channel_t'(Channel), '0, 32'd1};
    force dut.core.loop_events.valid = 1'b1;
    @(posedge clk);
    while (!dut.core.loop_events.ready) @(posedge clk);
    @(negedge clk);
    release dut.core.loop_events.valid;
    release dut.core.loop_events.payload;
  endtask

  task automatic wait_tick();
    @(posedge clk);
    while (!dut.core.time_bus.ms_tick) @(posedge clk);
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

  // Name a result for the channel and expect one handoff request for it
  task automatic send_named_result(output acq_result_t result);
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
  endtask

  task automatic run_handoff();
    chp_channel_setup setup;
    acq_result_t result;
    logic [31:0] status;
    int expected_causes[$];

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
    send_named_result(result);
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
  endtask

  // The longest wait of a start at the reset stage registers: a loop fault just after the commit of
  // tracking step 1 was armed. The task starts StartOffset samples before a millisecond tick, so each
  // of its NH20 boundaries falls just before a tick, and the commit of step 1, sent at the tick after
  // the first boundary, is armed just after it and held for a whole NH20 period.
  localparam int unsigned StartOffset = 16;
  localparam int unsigned CyclesPerMs = 81_840;
  localparam real DocumentWaitMs = 61.0;

  // First start arm, or first commit arm held for an NH20 boundary, from an index on
  function automatic int find_arm(int from, bit start);
    for (int k = from; k < arms.size(); k++) begin
      if (start && (arms[k].kind == ArmStart || arms[k].kind == ArmRetask)) return k;
      if (!start && arms[k].kind == ArmCommit && arms[k].nh20_hold) return k;
    end
    return -1;
  endfunction

  task automatic run_start_lead();
    chp_channel_setup setup;
    acq_result_t result;
    rx_time_t first_start;
    rx_time_t second_start;
    int step_arm;
    int start_arm;
    int arms_before;
    int starts_before;
    longint unsigned request_cycle;
    real wait_ms_measured;
    int expected_causes[$];

    chp_report::info("seq", "commit PRN 3 generator settings to idle channel 2");
    setup = new(Prn);
    setup.write_page(env.host, Channel);
    env.host.commit(Channel, 3'b111);
    env.cycles(200);

    // No lock flag required, so tracking on noise keeps its dwell and records its anchor. Step 0
    // lasts 20 ms, so step 1 begins at the tick after the first NH20 boundary. Every stage register
    // and SeqStartLead keep their reset values.
    env.host.write_ok(WindowSeq + 16'(SeqLimits), 32'h0003_0203);
    env.host.write_ok(WindowSeq + 16'(SeqTrackDwell0), 20);
    env.host.write_ok(WindowSeq + 16'(SeqControl), 32'd1 << SeqAutoHandoffBit);

    // Named result, answered with a start just before a tick about 2 ms ahead
    send_named_result(result);
    if (handoff_seen.size() != 1) return;
    first_start = dut.core.time_bus.sample_index;
    first_start = first_start - first_start % SamplesPerMs + 3 * SamplesPerMs - StartOffset;
    answer_handoff(handoff_seen[0], first_start);
    while (switches_started == 0) @(posedge clk);
    check(start_of_task >= first_start && start_of_task <= first_start + 4, $sformatf(
          "first task started at %0d, start sample %0d", start_of_task, first_start));

    // Frequency lock and a decided NH20 phase after the first tick of the task
    wait_tick();
    env.cycles(2000);
    chp_report::info("seq", "frequency lock and NH20 phase of channel 2");
    inject_idu_event(EventLockChange, 32'd1);
    env.cycles(500);
    inject_idu_event(EventNh20Found, 32'd1 << Nh20DecidedBit);

    // Loop fault in the cycle after the commit of tracking step 1 is armed
    arms_before = arms.size();
    while (find_arm(arms_before, 1'b0) < 0) begin
      @(posedge clk);
      if (dut.core.time_bus.sample_index > first_start + 30 * SamplesPerMs) break;
    end
    step_arm = find_arm(arms_before, 1'b0);
    check(step_arm >= 0, "commit of tracking step 1 not armed with the NH20 hold");
    if (step_arm < 0) return;
    chp_report::info("seq", $sformatf("step 1 armed at sample %0d, NH20 boundary at %0d",
                                      dut.core.time_bus.sample_index,
                                      first_start + 20 * SamplesPerMs - 1));
    check(dut.core.time_bus.sample_index >= first_start + 20 * SamplesPerMs - 1
          && dut.core.time_bus.sample_index < first_start + 20 * SamplesPerMs + 256,
          "commit of tracking step 1 not armed just after an NH20 boundary");
    inject_loop_fault();

    // Reacquisition from the anchor, answered at once at the request's own start sample
    while (handoff_seen.size() < 2) begin
      @(posedge clk);
      if (dut.core.time_bus.sample_index > first_start + 25 * SamplesPerMs) break;
    end
    check(handoff_seen.size() == 2, "no reacquisition handoff request after the loop fault");
    if (handoff_seen.size() != 2) return;
    request_cycle = handoff_cycles[1];
    check(handoff_seen[1].result.named_channel && handoff_seen[1].result.floor_power == '0,
          "second handoff request is not a reacquisition from the anchor");
    second_start = handoff_seen[1].start_time;
    chp_report::info("seq", $sformatf("reacquisition requested with start sample %0d", second_start));
    starts_before = switches_started;
    arms_before = arms.size();
    answer_handoff(handoff_seen[1]);

    // Wait for the arm of the start, then for the start itself
    while (find_arm(arms_before, 1'b1) < 0) begin
      @(posedge clk);
      if (dut.core.time_bus.sample_index > second_start + 30 * SamplesPerMs) break;
    end
    start_arm = find_arm(arms_before, 1'b1);
    check(start_arm >= 0, "start commit never armed");
    if (start_arm < 0) return;
    wait_ms_measured = real'(arm_cycles[start_arm] - request_cycle) / real'(CyclesPerMs);
    chp_report::info("seq", "start armed, waiting for the start sample");
    $display("FIGURE start lead worst case: %.3f ms from the handoff request to the start arm, document %.0f ms, SeqStartLead %.3f ms",
             wait_ms_measured, DocumentWaitMs, 1_329_900.0 / real'(SamplesPerMs));
    check(wait_ms_measured <= DocumentWaitMs, $sformatf(
          "start armed %.3f ms after its handoff request, beyond the document's %.0f ms",
          wait_ms_measured, DocumentWaitMs));
    while (dut.core.time_bus.sample_index < second_start + 2 * SamplesPerMs) @(posedge clk);
    check(refusals == 0, "start refused by the correlator array");
    check(switches_started == starts_before + 1 && start_of_task >= second_start
          && start_of_task <= second_start + 4, $sformatf(
          "reacquired task started at %0d, start sample %0d", start_of_task, second_start));

    expected_causes = '{2, 3, 5, 6, 9, 12, 13, 3};
    check(cause_records.size() == expected_causes.size(), $sformatf(
          "%0d event records, expected %0d", cause_records.size(), expected_causes.size()));
    foreach (expected_causes[k]) begin
      if (k < cause_records.size()) begin
        check(cause_records[k] == expected_causes[k], $sformatf(
              "record %0d has cause %0d, expected %0d", k, cause_records[k], expected_causes[k]));
      end
    end
  endtask

  // Tests of this testbench, which the harness leaves to it
  function automatic bit owns(string name);
    return name inside {"handoff", "start_lead"};
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    if (owns(test_name)) run_test();
  end

  task automatic run_test();
    env = new(antenna0, null, lite, master, control, NumChannels);
    $assertoff;
    env.start();
    env.hardware_reset(chp_random::range(4, 40));
    $asserton;
    env.wait_init_done();
    force dut.core.handoff_requests.ready = 1'b1;
    force dut.core.acq_requests.ready = 1'b1;
    case (test_name)
      "handoff": run_handoff();
      "start_lead": run_start_lead();
    endcase
    chp_report::finish();
  endtask

  initial begin
    string name;
    void'($value$plusargs("test=%s", name));
    if (owns(name)) begin
      #50ms;
      if (name == "start_lead") #60ms;
      chp_report::fatal("seq", "watchdog");
    end
  end

endmodule
