// Global gain sets selected by the stage word

localparam int unsigned GainSetMinJobs = 40;

// Offset of word k (1 to 10, page word 40 + k) of gain set 1 to 3
function automatic logic [9:0] gain_set_offset(int set, int k);
  logic [9:0] base;
  base = set == 1 ? LoopGainSet1 : set == 2 ? LoopGainSet2 : LoopGainSet3;
  return base + 10'(4 * (k - 1));
endfunction

// Fewest packet jobs that any gain selection has served
function automatic int unsigned fewest_jobs(int jobs_per_set[4]);
  int unsigned fewest;
  fewest = jobs_per_set[0];
  foreach (jobs_per_set[k]) if (jobs_per_set[k] < fewest) fewest = jobs_per_set[k];
  return fewest;
endfunction

// Stage word of a tracking step naming a gain set, with a loop override unless loop_type is negative
function automatic logic [31:0] gain_stage_word(int set, int loop_type);
  logic [31:0] word;
  word = 32'(StageTrack) | (32'(set) << StageGainSetLsb);
  if (loop_type >= 0) word |= (32'd1 << StageLoopOverrideBit) | (32'(loop_type) << StageLoopTypeLsb);
  return word;
endfunction

task automatic write_gain_set(int set, word_t gains[11]);
  logic [31:0] value;
  bit error;
  for (int k = 1; k <= 10; k++) begin
    csr_access(1, gain_set_offset(set, k), gains[k], value, error);
    if (error) fail($sformatf("write to word %0d of gain set %0d refused", k, set));
    gain_sets[set-1][k] = gains[k];
  end
endtask

task automatic check_gain_sets(string when);
  logic [31:0] value;
  bit error;
  for (int set = 1; set <= 3; set++) begin
    for (int k = 1; k <= 10; k++) begin
      csr_access(0, gain_set_offset(set, k), '0, value, error);
      if (error || value != gain_sets[set-1][k]) begin
        fail($sformatf("%s: word %0d of gain set %0d reads %08h (error %0b), expected %08h", when, k, set, value,
                       error, gain_sets[set-1][k]));
      end
    end
  end
endtask

// Whether either slot of a channel names the set
function automatic bit set_in_use(channel_t list[$], int set);
  foreach (list[i]) begin
    if (channels[list[i]].gain_set[0] == set || channels[list[i]].gain_set[1] == set) return 1;
  end
  return 0;
endfunction

// Commit host gains and a stage word on a running channel
task automatic commit_stage(channel_t channel, int loop_type, word_t gains[11], logic [31:0] stage_word);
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

task automatic run_gain_sets();
  word_t gains[11];
  word_t set_gains[11];
  channel_t used[$];
  channel_t channel;
  logic [31:0] value;
  bit error;
  int set;
  int loop_type;
  int jobs_per_set[4];
  int unmapped[5];
  int unsigned rounds;

  rounds = 320;
  void'($value$plusargs("rounds=%d", rounds));
  foreach (jobs_per_set[k]) jobs_per_set[k] = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);

  // Check the reset values, then the unmapped words around the sets
  check_gain_sets("after reset");
  unmapped = '{int'(LoopGainSet1) - 4, int'(LoopGainSet1) + 40, int'(LoopGainSet2) + 60, int'(LoopGainSet3) + 40,
               int'(LoopGainSet3) + 64};
  foreach (unmapped[k]) begin
    csr_access(0, 10'(unmapped[k]), '0, value, error);
    if (!error) fail($sformatf("read of unmapped offset 0x%03h accepted", unmapped[k]));
    csr_access(1, 10'(unmapped[k]), 32'h3F80_0000, value, error);
    if (!error) fail($sformatf("write to unmapped offset 0x%03h accepted", unmapped[k]));
  end

  // Fill the three sets with different gains
  for (int k = 1; k <= 3; k++) begin
    typical_gains(set_gains);
    write_gain_set(k, set_gains);
  end
  check_gain_sets("after the first writes");

  // One channel starts on set 2, so its seed reads the set's carrier aid, and a second channel runs
  // on its own page alongside
  used.push_back(channel_t'(5));
  used.push_back(channel_t'(NumChannels - 3));
  typical_gains(gains);
  gains[8] = to_word(0.5 / 115.0);
  start_task(used[0], int'(LoopPll2), gains, 1, 1500, 0, gain_stage_word(2, int'(LoopPll2)));
  typical_gains(gains);
  start_task(used[1], int'(LoopFll), gains, 1, -700);
  $display("tb_loop: channels %0d and %0d started, the first on gain set 2", used[0], used[1]);

  // Run on past the planned rounds, up to four times as many, until every set has served its
  // share, because the cycle-level random draws change with the length of a job
  for (int round = 0; round < int'(rounds) || (fewest_jobs(jobs_per_set) < GainSetMinJobs
                                               && round < 4 * int'(rounds)); round++) begin
    int unsigned action;
    action = $urandom_range(0, 99);
    if (action < 45) begin
      // A commit of the first channel to the next set, with and without a loop override
      set = round % 4;
      loop_type = $urandom_range(0, 4) == 0 ? -1 : $urandom_range(0, 5) == 0 ? int'(LoopKalman) : $urandom_range(0, 2);
      typical_gains(gains);
      commit_stage(used[0], $urandom_range(0, 2), gains, gain_stage_word(set, loop_type));
    end else if (action < 55) begin
      // The second channel moves to a random set or back to its page
      typical_gains(gains);
      commit_stage(used[1], $urandom_range(0, 2), gains, gain_stage_word($urandom_range(0, 3), -1));
    end else if (action < 65) begin
      // Rewrite a set that neither channel names, as the document allows
      set = $urandom_range(1, 3);
      if (!set_in_use(used, set)) begin
        typical_gains(set_gains);
        if ($urandom_range(0, 3) == 0) set_gains[$urandom_range(1, 10)] = 32'h7FC0_0000;
        write_gain_set(set, set_gains);
      end
    end else begin
      // A burst of packets on both channels
      for (int k = 0; k < $urandom_range(2, 6); k++) begin
        channel = used[$urandom_range(0, 1)];
        jobs_per_set[channels[channel].gain_set[channels[channel].generation[0]]]++;
        send_predicted(random_packet(channel, $urandom_range(0, 1) ? 1 : 20), 0, 0, $urandom_range(0, 3));
      end
    end
    if (round % 80 == 0) begin
      $display("tb_loop: round %0d of %0d, %0d rate writes, %0d records, %0d errors", round, rounds,
               rate_writes, records_seen, errors);
    end
  end
  wait_idle();
  check_gain_sets("at the end");

  // Every set must have served enough jobs to count
  foreach (jobs_per_set[k]) begin
    $display("tb_loop: %0d packet jobs under gain set %0d", jobs_per_set[k], k);
    if (jobs_per_set[k] < GainSetMinJobs) fail($sformatf("only %0d jobs ran under gain set %0d", jobs_per_set[k], k));
  end
  if (events_seen != events_expected) fail($sformatf("%0d fault events, expected %0d", events_seen, events_expected));
  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  foreach (expected_records[i]) begin
    if (!expected_records[i].optional) fail($sformatf("record of channel %0d never came", expected_records[i].channel));
  end
  $display("tb_loop: %0d rate writes and %0d records checked, %0d fault events", rate_writes, records_seen,
           events_seen);
endtask
