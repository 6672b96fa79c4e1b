// Loop records of jobs that end early, back to back

localparam int unsigned RecordRounds = 24;
localparam int unsigned QuietJobCycles = 16;

task automatic run_record_spacing();
  word_t gains[11];
  channel_t with_record[$];
  channel_t without_record[$];
  channel_t faulting[$];
  channel_t round_channels[$];
  packet_t packet;
  logic [31:0] value;
  bit error;
  int unsigned early_jobs;
  int unsigned stale_sent;
  longint unsigned start;
  int unsigned quiet_cycles;
  int unsigned quiet_worst;
  early_jobs = 0;
  stale_sent = 0;
  quiet_worst = 0;
  drop_percent = 0;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);

  // Channels with records: two of each supported type, four of type 5 and two that fault
  for (int k = 0; k < 14; k++) begin
    channel_t channel;
    channel = channel_t'(2 * k);
    typical_gains(gains);
    random_kalman_words();
    start_task(channel, k < 8 ? k % 4 : 0, gains, 1, $signed($urandom_range(0, 8000)) - 4000);
    if (k >= 8 && k < 12) begin
      commit_loop(channel, 5, gains, 1);
      early_jobs++;
    end else if (k >= 12) begin
      gains[3] = 32'h7FC0_0000;
      commit_loop(channel, 1, gains, 1);
      faulting.push_back(channel);
    end
    with_record.push_back(channel);
  end

  // Channels of type 5 without records, whose jobs must not wait
  for (int k = 0; k < 4; k++) begin
    channel_t channel;
    channel = channel_t'(2 * k + 31);
    typical_gains(gains);
    start_task(channel, 6, gains, 0, $signed($urandom_range(0, 8000)) - 4000);
    without_record.push_back(channel);
  end

  // The commits above still wait for a job of their generation
  foreach (with_record[i]) begin
    if (done_reports[with_record[i]] < done_needed[with_record[i]]) begin
      send_predicted(random_packet(with_record[i], 1), 0, 0, 0);
    end
  end
  wait_idle();
  $display("tb_loop: %0d channels with records (%0d of type 5, %0d faulting), %0d of type 6 without",
           with_record.size(), early_jobs, faulting.size(), without_record.size());

  for (int round = 0; round < RecordRounds; round++) begin
    // Send one packet of every channel with records back to back, a stale one now and then
    round_channels = with_record;
    round_channels.shuffle();
    foreach (round_channels[i]) begin
      packet = random_packet(round_channels[i], $urandom_range(0, 1) ? 1 : 20);
      if ($urandom_range(0, 4) == 0) begin
        packet.task_num = packet.task_num - 1'b1;
        send_predicted(packet, 1, 0, 0);
        stale_sent++;
      end else begin
        send_predicted(packet, 0, 0, 0);
      end
    end
    wait_idle();

    // Jobs without records end as early as they can
    start = cycle;
    foreach (without_record[i]) send_predicted(random_packet(without_record[i], 1), 0, 0, 0);
    do @(negedge clk); while (dut.busy || dut.waiting != 0 || dut.queue.job_valid);
    quiet_cycles = int'(cycle - start);
    quiet_worst = quiet_cycles > quiet_worst ? quiet_cycles : quiet_worst;
    wait_idle();
  end
  if (quiet_worst > QuietJobCycles * without_record.size()) begin
    fail($sformatf("%0d record-less jobs of type 6 took %0d cycles", without_record.size(), quiet_worst));
  end

  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  foreach (expected_records[i]) begin
    if (!expected_records[i].optional) fail($sformatf("record of channel %0d never came", expected_records[i].channel));
  end
  csr_access(0, LoopJobs, '0, value, error);
  if (value != expect_jobs) fail($sformatf("LoopJobs %0d, expected %0d", value, expect_jobs));
  csr_access(0, LoopFaults, '0, value, error);
  if (value != expect_faults) fail($sformatf("LoopFaults %0d, expected %0d", value, expect_faults));
  csr_access(0, LoopStale, '0, value, error);
  if (value != expect_stale) fail($sformatf("LoopStale %0d, expected %0d", value, expect_stale));
  csr_access(0, LoopRecordDrops, '0, value, error);
  if (value != 0) fail($sformatf("LoopRecordDrops %0d without a drop", value));
  if (events_seen != events_expected) fail($sformatf("%0d fault events, expected %0d", events_seen, events_expected));
  $display("tb_loop: %0d records checked, %0d stale packets, %0d fault events, closest records %0d cycles apart",
           records_seen, stale_sent, events_seen, closest_records);
  $display("tb_loop: %0d jobs without records back to back took %0d cycles at most", without_record.size(),
           quiet_worst);
endtask
