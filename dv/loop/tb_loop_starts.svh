// Starts on unsupported loop types and retasks stopped before their start

// Commit a loop page and a stage word on a running channel
task automatic commit_with_stage(channel_t channel, int loop_type, word_t gains[11], logic [31:0] stage_word);
  generation_t generation;
  logic slot;
  if (done_reports[channel] < done_needed[channel] && channels[channel].started) begin
    send_predicted(random_packet(channel, 1), 0, 0, 0);
  end
  wait_channel(channel);
  generation = channels[channel].generation + 1;
  slot = generation[0];
  cfg_send(CfgCopy, channel, slot, '0, '0);
  program_loop(channel, slot, loop_type, gains, 1);
  cfg_send(CfgWrite, channel, slot, PageSeqStage, stage_word);
  channels[channel].generation = generation;
  switch_channel(channel, generation, channels[channel].task_num, 0);
endtask

// Start every channel on a loop type of 4 to 7, from the page or from the stage override, then
// commit each supported type in turn and check every job against the model
task automatic run_seed_types();
  localparam int unsigned SeedChannels = 16;
  word_t gains[11];
  channel_t channel;
  int first_type;
  int unsupported;
  bit override;
  bit earlier_task;
  logic [31:0] stage_word;
  logic [31:0] value;
  bit error;
  int unsigned unsupported_jobs;
  unsupported_jobs = 0;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);

  for (int k = 0; k < SeedChannels; k++) begin
    channel = channel_t'(3 * k);
    first_type = k % 4;
    override = (k / 4) % 2;
    earlier_task = k >= 8;
    unsupported = $urandom_range(4, 7);

    // Leave the state words of an earlier task on half of the channels, which the old seed-less
    // start would have run on
    if (earlier_task) begin
      typical_gains(gains);
      start_task(channel, $urandom_range(0, 2), gains, 1, $signed($urandom_range(0, 8000)) - 4000);
      repeat (2) send_predicted(random_packet(channel, 1), 0, 0, 0);
      wait_idle();
      abort_channel(channel);
      channels[channel].started = 0;
      channels[channel].generation++;
      channels[channel].task_num++;
    end

    // Start on the unsupported type, named by the page or by the stage override
    typical_gains(gains);
    random_kalman_words();
    stage_word = override ? (32'(StageTrack) | (32'(1) << StageLoopOverrideBit) | (32'(unsupported) << StageLoopTypeLsb))
                 : '0;
    start_task(channel, override ? first_type : unsupported, gains, 1, $signed($urandom_range(0, 8000)) - 4000, 0,
               stage_word);
    if (effective_type(channels[channel], channels[channel].generation[0]) != unsupported) begin
      fail($sformatf("channel %0d does not run type %0d", channel, unsupported));
    end
    repeat (2) begin
      send_predicted(random_packet(channel, 1), 0, 0, 0);
      unsupported_jobs++;
    end

    // Commit each supported type, the one under test first
    for (int step = 0; step < 4; step++) begin
      typical_gains(gains);
      random_kalman_words();
      commit_with_stage(channel, (first_type + step) % 4, gains, 32'(StageTrack));
      repeat (2) send_predicted(random_packet(channel, $urandom_range(0, 1) ? 1 : 20), 0, 0, 0);
    end
    wait_idle();
    $display("tb_loop: channel %0d started on type %0d from the %s, then types %0d, %0d, %0d and %0d", channel,
             unsupported, {override ? "stage override" : "loop page", earlier_task ? " after an earlier task" : ""},
             first_type, (first_type + 1) % 4, (first_type + 2) % 4, (first_type + 3) % 4);
  end

  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  csr_access(0, LoopJobs, '0, value, error);
  if (value != expect_jobs) fail($sformatf("LoopJobs %0d, expected %0d", value, expect_jobs));
  csr_access(0, LoopFaults, '0, value, error);
  if (value != expect_faults) fail($sformatf("LoopFaults %0d, expected %0d", value, expect_faults));
  csr_access(0, LoopStale, '0, value, error);
  if (value != expect_stale) fail($sformatf("LoopStale %0d, expected %0d", value, expect_stale));
  $display("tb_loop: %0d jobs of unsupported types, %0d jobs, %0d rate writes, %0d records", unsupported_jobs,
           expect_jobs, rate_writes, records_seen);
endtask

// Wait a few cycles for a channel's done reports and say whether all came
task automatic done_within(channel_t channel, int unsigned cycles, output bit complete);
  repeat (cycles) begin
    @(negedge clk);
    if (done_reports[channel] >= done_needed[channel]) break;
  end
  complete = done_reports[channel] >= done_needed[channel];
endtask

// Stop running channels with a retask whose start sample has passed, then start them again
task automatic run_stopped_retask();
  localparam int unsigned RetaskChannels = 8;
  localparam int unsigned DoneCycles = 8;
  localparam int unsigned QuietCycles = 200;
  word_t gains[11];
  string how;
  channel_t channel;
  bit complete;
  logic [31:0] value;
  bit error;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);

  for (int k = 0; k < RetaskChannels; k++) begin
    channel = channel_t'(5 * k + 1);
    typical_gains(gains);
    random_kalman_words();
    start_task(channel, k % 4, gains, 1, $signed($urandom_range(0, 8000)) - 4000);
    repeat (2) send_predicted(random_packet(channel, 1), 0, 0, 0);

    // An ordinary commit still waits for a job of its generation
    typical_gains(gains);
    commit_loop(channel, $urandom_range(0, 3), gains, 1);
    done_within(channel, QuietCycles, complete);
    if (complete) fail($sformatf("channel %0d reported a commit done before a job of its generation", channel));
    send_predicted(random_packet(channel, 1), 0, 0, 0);
    wait_channel(channel);

    // The stop reports the switch with the next task number and started clear, and the commit
    // completes at once. Half of the channels still have a job of the old task in progress.
    if (k % 2 == 1) send_predicted(random_packet(channel, 1), 0, 0, 0);
    channels[channel].generation++;
    channels[channel].task_num++;
    switch_channel(channel, channels[channel].generation, channels[channel].task_num, 0, 0);
    done_within(channel, DoneCycles, complete);
    if (!complete) fail($sformatf("channel %0d: no done report within %0d cycles of a stopped retask", channel,
                                  DoneCycles));
    channels[channel].started = 0;
    wait_idle();

    // The next start must run, and so must the new task's jobs
    typical_gains(gains);
    random_kalman_words();
    start_task(channel, $urandom_range(0, 3), gains, 1, $signed($urandom_range(0, 8000)) - 4000);
    repeat (3) send_predicted(random_packet(channel, 1), 0, 0, 0);
    wait_idle();
    if (k % 2 == 1) how = "during a job of the old task";
    else how = "while idle";
    $display("tb_loop: channel %0d stopped by a retask %s, started again and tracked", channel, how);
  end

  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  csr_access(0, LoopJobs, '0, value, error);
  if (value != expect_jobs) fail($sformatf("LoopJobs %0d, expected %0d", value, expect_jobs));
  csr_access(0, LoopStale, '0, value, error);
  if (value != expect_stale) fail($sformatf("LoopStale %0d, expected %0d", value, expect_stale));
  $display("tb_loop: %0d jobs, %0d rate writes, %0d records", expect_jobs, rate_writes, records_seen);
endtask
