// Configuration writes around a job's decode

localparam channel_t WindowChannel = 6'd9;
localparam channel_t WindowOther = 6'd30;
localparam int WindowFirstOffset = -48;
localparam int WindowLastOffset = 12;
localparam int WindowWordFirstOffset = -8;
localparam int WindowWordLastOffset = 70;

// Random loop page for a slot: type, override, spacing, record bit clear, every gain
task automatic window_program(channel_t channel, logic slot);
  word_t gains[11];
  typical_gains(gains);
  random_kalman_words();
  program_loop(channel, slot, $urandom_range(0, 3), gains, 0);
  if ($urandom_range(0, 1)) begin
    cfg_send(CfgWrite, channel, slot, PageSeqStage, (32'(1) << StageLoopOverrideBit)
             | (32'($urandom_range(0, 3)) << StageLoopTypeLsb) | 32'(StageTrack));
  end else begin
    cfg_send(CfgWrite, channel, slot, PageSeqStage, 32'(StageTrack));
  end
  cfg_send(CfgWrite, channel, slot, PageCorrCtrl, 32'($urandom_range(2, 16)));
endtask

// Run the model of one job on a copy of the channel, leaving the channel as it is
function automatic outcome_t window_predict(channel_model_t model, logic slot, packet_t packet,
                                            output word_t words[32], output bit kalman_active,
                                            input int next_length_ms = -1, input int next_nh_phase = -1);
  words = model.words;
  kalman_active = model.kalman_active;
  return loop_reference::run_job(model.slots[slot], globals, effective_type(model, slot),
                                 model.spacing[slot], words, kalman_active, packet, next_length_ms, next_nh_phase);
endfunction

// Compare a job's rate write, or its absence after a fault, against the model
function automatic void window_check(string name, outcome_t expected, int unsigned first_rate,
                                     packet_t packet);
  rate_write_t write;
  int unsigned found;
  found = 0;
  for (int unsigned i = first_rate; i < seen_rates.size(); i++) begin
    if (seen_rates[i].channel == packet.channel && seen_rates[i].epoch == packet.epoch) begin
      found++;
      write = seen_rates[i];
    end
  end
  if (expected.fault || expected.unsupported) begin
    if (found != 0) fail($sformatf("%s: rate write of a job the model faults", name));
    return;
  end
  if (found != 1) begin
    fail($sformatf("%s: %0d rate writes for the job, expected 1", name, found));
  end else if (write.carrier_freq != expected.carrier_freq || write.code_rate != expected.code_rate
               || write.generation != packet.generation) begin
    fail($sformatf("%s: rates %08h %08h generation %0d, model %08h %08h generation %0d", name,
                   write.carrier_freq, write.code_rate, write.generation, expected.carrier_freq,
                   expected.code_rate, packet.generation));
  end
endfunction

// Commit into the pending slot with its copy taken at a chosen cycle around a job's decode
task automatic window_commit(int offset, int decode_delay, inout int unsigned checked);
  generation_t generation;
  logic slot;
  packet_t first;
  packet_t second;
  outcome_t expected_first;
  outcome_t expected_second;
  word_t words[32];
  bit kalman_active;
  int unsigned first_rate;
  int copy_offset;
  int commit_delay;
  int packet_delay;

  wait_idle();
  generation = channels[WindowChannel].generation;
  slot = generation[0];
  first = random_packet(WindowChannel, $urandom_range(0, 1) ? 1 : 20);
  first_rate = seen_rates.size();
  window_access_cycles.delete();

  // Start the packet and the commit apart by the offset
  commit_delay = offset < 0 ? 0 : offset;
  packet_delay = offset < 0 ? -offset : 0;
  fork
    begin
      repeat (packet_delay) @(negedge clk);
      send_packet(first, 0);
    end
    begin
      repeat (commit_delay + decode_delay) @(negedge clk);
      cfg_send(CfgCopy, WindowChannel, !slot, '0, '0);
      window_program(WindowChannel, !slot);
      done_needed[WindowChannel]++;
      @(negedge clk);
      ctrl.switch_valid = 1'b1;
      ctrl.switch_event = '{channel: WindowChannel, generation: generation + 1'b1,
                            task_num: channels[WindowChannel].task_num, started: 1'b0};
      channels[WindowChannel].switch_slot = !slot;
      @(negedge clk);
      ctrl.switch_valid = 1'b0;
    end
  join
  wait_idle();

  // Predict the old job on its own slot, with the new slot's length as the next one when the
  // switch came in before the job was taken
  if (window_switch_cycle < window_take_cycle) window_switched_first++;
  expected_first = window_predict(channels[WindowChannel], slot, first, words, kalman_active,
                                  window_switch_cycle < window_take_cycle
                                  ? slot_length(channels[WindowChannel], !slot) : -1,
                                  window_switch_cycle < window_take_cycle ? 0 : -1);
  if (!expected_first.fault) begin
    channels[WindowChannel].words = words;
    channels[WindowChannel].kalman_active = kalman_active;
  end
  if (expected_first.fault) events_expected++;
  copy_offset = int'(window_access_cycles[0]) - int'(window_decode_cycle);
  if (copy_offset < window_earliest) window_earliest = copy_offset;
  if (copy_offset > window_latest) window_latest = copy_offset;
  channels[WindowChannel].generation = generation + 1'b1;
  window_check($sformatf("commit with its copy %0d cycles from the decode, old generation", copy_offset),
               expected_first, first_rate, first);

  // The next job runs under the new generation
  second = random_packet(WindowChannel, $urandom_range(0, 1) ? 1 : 20);
  expected_second = window_predict(channels[WindowChannel], !slot, second, words, kalman_active);
  if (!expected_second.fault) begin
    channels[WindowChannel].words = words;
    channels[WindowChannel].kalman_active = kalman_active;
  end
  if (expected_second.fault) events_expected++;
  first_rate = seen_rates.size();
  send_packet(second, 0);
  wait_idle();
  window_check($sformatf("commit with its copy %0d cycles from the decode, new generation", copy_offset),
               expected_second, first_rate, second);
  checked += 2;
endtask

// One word written into the slot of a job in progress, at a chosen cycle around its decode. The
// job must run wholly on the words it found when it was taken.
task automatic window_word(int offset, int decode_delay, inout int unsigned checked);
  generation_t generation;
  logic slot;
  packet_t packet;
  outcome_t expected_old;
  outcome_t expected_new;
  word_t words_before[32];
  word_t words_after[32];
  bit kalman_before;
  bit kalman_after;
  channel_model_t changed;
  page_word_t word;
  logic [31:0] data;
  int unsigned first_rate;
  int write_offset;
  bit landed_first;

  wait_idle();
  generation = channels[WindowChannel].generation;
  slot = generation[0];
  case ($urandom_range(0, 4))
    0: begin
      word = PageLoopCtrl;
      data = 32'($urandom_range(0, 3)) | (32'(1) << DllEnableBit);
    end
    1: begin
      word = PageSeqStage;
      data = (32'(1) << StageLoopOverrideBit) | (32'($urandom_range(0, 3)) << StageLoopTypeLsb)
             | 32'(StageTrack);
    end
    2: begin
      word = PageCorrCtrl;
      data = 32'($urandom_range(2, 16));
    end
    3: begin
      word = page_word_t'($urandom_range(41, 50));
      data = to_word(0.5 + 0.1 * $urandom_range(0, 40));
    end
    default: begin
      word = page_word_t'($urandom_range(51, 53));
      data = to_word(1.0e-3 * $urandom_range(1, 100));
    end
  endcase
  packet = random_packet(WindowChannel, $urandom_range(0, 1) ? 1 : 20);
  expected_old = window_predict(channels[WindowChannel], slot, packet, words_before, kalman_before);
  changed = channels[WindowChannel];
  write_kept_model(changed, slot, word, data);
  expected_new = window_predict(changed, slot, packet, words_after, kalman_after);
  first_rate = seen_rates.size();
  window_access_cycles.delete();

  fork
    begin
      repeat (offset < 0 ? -offset : 0) @(negedge clk);
      send_packet(packet, 0);
    end
    begin
      repeat ((offset < 0 ? 0 : offset) + decode_delay) @(negedge clk);
      cfg_send(CfgWrite, WindowChannel, slot, word, data);
    end
  join
  wait_idle();

  // A write taken before the job or in its take cycle applies to it, a later one never does
  landed_first = window_access_cycles[0] <= window_take_cycle;
  write_offset = int'(window_access_cycles[0]) - int'(window_decode_cycle);
  if (landed_first) begin
    if (!expected_new.fault) begin
      channels[WindowChannel].words = words_after;
      channels[WindowChannel].kalman_active = kalman_after;
    end
    if (expected_new.fault) events_expected++;
    window_check($sformatf("word %0d taken %0d cycles from the decode, before the job", word, write_offset),
                 expected_new, first_rate, packet);
  end else begin
    if (!expected_old.fault) begin
      channels[WindowChannel].words = words_before;
      channels[WindowChannel].kalman_active = kalman_before;
    end
    if (expected_old.fault) events_expected++;
    window_check($sformatf("word %0d taken %0d cycles from the decode, during the job", word, write_offset),
                 expected_old, first_rate, packet);
    if (write_offset < 0) fail($sformatf("write taken %0d cycles before the decode of a job in progress",
                                         write_offset));
  end
  checked++;
endtask

// Model of a kept word written into a copy of a channel
function automatic void write_kept_model(inout channel_model_t model, input logic slot, input page_word_t word,
                                         input logic [31:0] data);
  if (slot_index(int'(word)) >= 0) begin
    model.slots[slot][slot_index(int'(word))] = data;
  end else if (word == PageCorrCtrl) begin
    model.spacing[slot] = int'(data[SpacingLsb+:SpacingWidth]);
  end else if (word == PageSeqStage) begin
    model.override[slot] = int'({data[StageLoopOverrideBit], data[StageLoopTypeLsb+:LoopTypeWidth]});
  end
endfunction

task automatic run_window();
  word_t gains[11];
  packet_t packet;
  int decode_delay;
  longint unsigned sent_cycle;
  int unsigned checked;
  int unsigned rounds;
  rounds = 2;
  void'($value$plusargs("rounds=%d", rounds));
  closed_loop = 1;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);
  typical_gains(gains);
  random_kalman_words();
  start_task(WindowChannel, $urandom_range(0, 3), gains, 0, $signed($urandom_range(0, 8000)) - 4000);
  typical_gains(gains);
  start_task(WindowOther, 1, gains, 0, 500);
  window_program(WindowChannel, channels[WindowChannel].generation[0]);

  // Time the decode from the packet on an idle engine
  wait_idle();
  packet = random_packet(WindowChannel, 1);
  @(negedge clk);
  sent_cycle = cycle;
  send_predicted(packet, 0, 0, 0);
  wait_idle();
  decode_delay = int'(window_decode_cycle - sent_cycle) - 2;
  $display("tb_loop: decode %0d cycles after the packet is sent", decode_delay + 2);

  checked = 0;
  for (int round = 0; round < int'(rounds); round++) begin
    for (int offset = WindowFirstOffset; offset <= WindowLastOffset; offset++) begin
      window_commit(offset, decode_delay, checked);
    end
    $display("tb_loop: round %0d, commits at %0d to %0d cycles done, %0d jobs checked, %0d errors", round,
             WindowFirstOffset, WindowLastOffset, checked, errors);
    for (int offset = WindowWordFirstOffset; offset <= WindowWordLastOffset; offset++) begin
      window_word(offset, decode_delay, checked);
    end
    $display("tb_loop: round %0d, single words at %0d to %0d cycles done, %0d jobs checked, %0d errors",
             round, WindowWordFirstOffset, WindowWordLastOffset, checked, errors);
  end
  wait_idle();
  if (events_seen != events_expected) fail($sformatf("%0d fault events, expected %0d", events_seen, events_expected));
  $display("tb_loop: %0d jobs checked against the model, commit copies taken %0d to %0d cycles from the decode",
           checked, window_earliest, window_latest);
  $display("tb_loop: %0d jobs of the old generation taken after the switch, on the next slot's length",
           window_switched_first);
endtask
