// Aborts and restarts while the order queue waits behind long jobs

localparam int unsigned QueueBusyChannels = 16;
localparam int unsigned QueueStormChannels = 24;
localparam int unsigned QueueStormRestarts = 160;

// Abort a channel and start its next task at once, without waiting for the seed. The abort and the
// start each move the generation and the task number by one, so the seed reads the slot that the
// channel's last start filled.
task automatic restart_channel(channel_t channel);
  bit fault;
  logic slot;
  abort_channel(channel);
  channels[channel].started = 0;
  channels[channel].generation += 8'd2;
  channels[channel].task_num += 8'd2;
  switch_channel(channel, channels[channel].generation, channels[channel].task_num, 1);
  slot = channels[channel].generation[0];
  channels[channel].state = run_seed(job_slot(channels[channel], slot), fault);
  if (fault) fail($sformatf("seed of channel %0d faults in the model", channel));
  foreach (channels[channel].words[k]) channels[channel].words[k] = 32'd0;
  channels[channel].words[0] = channels[channel].state.frequency;
  channels[channel].words[1] = channels[channel].state.rate;
  channels[channel].words[2] = channels[channel].state.bias;
  channels[channel].kalman_active = 0;
  channels[channel].started = 1;
endtask

task automatic run_queue_aborts();
  word_t gains[11];
  channel_t channel;
  packet_t packet;
  logic [31:0] value;
  bit error;
  int unsigned restarts;
  int unsigned replaced;
  int unsigned busy_waiting;
  restarts = 0;
  replaced = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);
  take_check = 1;

  // Start the busy channels on the Kalman filter and the rest on the other loops
  for (int c = 0; c < NumChannels; c++) begin
    typical_gains(gains);
    random_kalman_words();
    start_task(channel_t'(c), c < QueueBusyChannels ? 3 : $urandom_range(0, 2), gains, $urandom_range(0, 1),
               $signed($urandom_range(0, 8000)) - 4000);
  end
  $display("tb_loop: %0d channels started, %0d of them on the Kalman filter", NumChannels, QueueBusyChannels);

  // Queue a switch into the filter on every busy channel, about 550 cycles each, then one packet
  // of every storm channel's old task behind them, which its first abort must drop
  for (int c = 0; c < QueueBusyChannels; c++) send_predicted(random_packet(channel_t'(c), 1), 0, 0, 0);
  for (int c = QueueBusyChannels; c < QueueBusyChannels + QueueStormChannels; c++) begin
    send_packet(random_packet(channel_t'(c), 1), 0);
  end

  // Abort and restart the storm channels over and over, every one at least once
  for (int round = 0; round < QueueStormRestarts; round++) begin
    channel = channel_t'(QueueBusyChannels + (round < QueueStormChannels ? round
                                              : $urandom_range(0, QueueStormChannels - 1)));
    restart_channel(channel);
    restarts++;
    // Now and then send a packet of the new task, which the waiting seed must refuse
    if ($urandom_range(0, 7) == 0 && dut.queue.queued_seed[channel]) begin
      send_packet(random_packet(channel, 1), 0);
      expect_superseded++;
      replaced++;
    end
  end

  // Restart the idle channels, which hold no place, while the places of the storm still wait
  for (int c = QueueBusyChannels + QueueStormChannels; c < NumChannels; c++) begin
    restart_channel(channel_t'(c));
    restarts++;
  end
  busy_waiting = 0;
  for (int c = 0; c < QueueBusyChannels; c++) busy_waiting += dut.queue.queued[c];
  $display("tb_loop: %0d restarts and %0d refused packets, %0d busy jobs still waiting", restarts, replaced,
           busy_waiting);
  if (busy_waiting == 0) fail("the busy jobs drained before the restarts ended");

  // Every last start must run its seed and complete its commit
  wait_idle();
  for (int c = 0; c < NumChannels; c++) begin
    if (done_reports[c] != done_needed[c]) begin
      fail($sformatf("channel %0d: %0d of %0d done reports", c, done_reports[c], done_needed[c]));
    end
  end

  // Every channel then runs a packet checked against the model
  for (int c = 0; c < NumChannels; c++) send_predicted(random_packet(channel_t'(c), 1), 0, 0, 0);
  wait_idle();
  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  foreach (expected_records[i]) begin
    if (!expected_records[i].optional) fail($sformatf("record of channel %0d never came", expected_records[i].channel));
  end
  csr_access(0, LoopJobs, '0, value, error);
  if (value != expect_jobs) fail($sformatf("LoopJobs %0d, expected %0d", value, expect_jobs));
  csr_access(0, LoopStale, '0, value, error);
  if (value != expect_stale) fail($sformatf("LoopStale %0d, expected %0d", value, expect_stale));
  csr_access(0, LoopSuperseded, '0, value, error);
  if (value != expect_superseded) fail($sformatf("LoopSuperseded %0d, expected %0d", value, expect_superseded));
  $display("tb_loop: %0d jobs taken, each of its channel's live task, %0d rate writes, %0d records", takes_checked,
           rate_writes, records_seen);
  take_check = 0;
endtask
