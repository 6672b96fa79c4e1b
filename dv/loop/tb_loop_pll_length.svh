// PLL across a change of coherent length

localparam int unsigned PllLengthChannel = 3;
localparam int unsigned PllLengthShortPackets = 12;
localparam int unsigned PllLengthLongPackets = 4;
localparam int unsigned PllLengthStartHz = 1300;
localparam int unsigned PllLengthWaitMs = 10;
localparam real PllLengthToleranceLsb = 2.0;
localparam real PllLengthMarginLsb = 100.0;

// Carrier word in real arithmetic from the state before a job
function automatic real pll_length_word(real frequency_hz);
  return frequency_hz * 4294967296.0 / SampleRate;
endfunction

// Find a channel's rate write for a packet epoch
function automatic bit pll_length_rate(channel_t channel, epoch_t epoch, output rate_write_t found);
  foreach (seen_rates[i]) begin
    if (seen_rates[i].channel == channel && seen_rates[i].epoch == epoch) begin
      found = seen_rates[i];
      return 1;
    end
  end
  return 0;
endfunction

// Check the last job before a change against the loop equations with the spread term
task automatic pll_length_check(string change, packet_t packet, real expected_hz, real unspread_hz);
  rate_write_t rate;
  real seen;
  real expected;
  real unspread;
  if (!pll_length_rate(packet.channel, packet.epoch, rate)) begin
    fail($sformatf("no rate write for the last job before the change %s", change));
    return;
  end
  seen = real'($signed(rate.carrier_freq));
  expected = pll_length_word(expected_hz);
  unspread = pll_length_word(unspread_hz);
  $display("tb_loop: change %s, carrier word %0d, %0.1f with the spread term, %0.1f without it", change,
           $signed(rate.carrier_freq), expected, unspread);
  if (seen - expected > PllLengthToleranceLsb || expected - seen > PllLengthToleranceLsb) begin
    fail($sformatf("change %s: carrier word %0d, expected %0.1f from G1 * ep * len / (lenn + W)", change,
                   $signed(rate.carrier_freq), expected));
  end
  if (expected - unspread < PllLengthMarginLsb && unspread - expected < PllLengthMarginLsb) begin
    fail($sformatf("change %s: the spread term moves the word by less than %0.0f LSB", change,
                   PllLengthMarginLsb));
  end
endtask

// Commit a new coherent length and loop, and switch the channel to it
task automatic pll_length_commit(int length_ms, int loop_type, word_t gains[11]);
  generation_t generation;
  logic slot;
  wait_channel(PllLengthChannel);
  generation = channels[PllLengthChannel].generation + 1;
  slot = generation[0];
  cfg_send(CfgCopy, PllLengthChannel, slot, '0, '0);
  program_loop(PllLengthChannel, slot, loop_type, gains, 1);
  cfg_send(CfgWrite, PllLengthChannel, slot, PageIntegCtrl,
           (32'(CombinePilot) << CombineLsb) | (32'(length_ms) << PilotMsLsb) | 32'd1);
  channels[PllLengthChannel].generation = generation;
  switch_channel(PllLengthChannel, generation, channels[PllLengthChannel].task_num, 0);
endtask

task automatic run_pll_length();
  word_t short_gains[11];
  word_t long_gains[11];
  packet_t packet;
  real g1;
  real g2;
  real g3;
  real assist;
  real w;
  real a;
  real ep;
  real ef;
  real w_next;
  real a_next;
  int wait_ms;
  event_ready_percent = 100;
  drop_percent = 0;
  random_stage_writes = 0;
  for (int c = 0; c < NumChannels; c++) begin
    channels[c].generation = 8'($urandom());
    channels[c].task_num = 8'($urandom());
    channels[c].epoch = $urandom();
  end
  hardware_reset(5);

  // Set a 40 Hz PLL2 with FLL assist at 1 ms and a 10 Hz PLL3 at 20 ms
  foreach (short_gains[k]) short_gains[k] = '0;
  design_pll(2, 40.0, 1.0e-3, 1.0e-3, g1, g2, g3);
  short_gains[3] = to_word(g1);
  short_gains[4] = to_word(g2);
  short_gains[6] = to_word(0.02);
  short_gains[7] = to_word(20.0);
  short_gains[8] = to_word(1.0 / 115.0);
  long_gains = short_gains;
  design_pll(3, 10.0, 20.0e-3, 1.0e-3, g1, g2, g3);
  long_gains[3] = to_word(g1);
  long_gains[4] = to_word(g2);
  long_gains[5] = to_word(g3);
  long_gains[6] = '0;
  $display("tb_loop: PLL2 at 1 ms G1 %0.3f G2 %0.4f, PLL3 at 20 ms G1 %0.4f G2 %0.5f G3 %0.4f",
           to_real(short_gains[3]), to_real(short_gains[4]), g1, g2, g3);

  // Start at 1 ms and place the last 1 ms packet 10 ms before an interval start of the 20 ms grid
  start_task(PllLengthChannel, int'(LoopPll2), short_gains, 1, PllLengthStartHz);
  channels[PllLengthChannel].epoch = epoch_t'(20 * ($urandom() / 20) + 20 - PllLengthWaitMs
                                              - PllLengthShortPackets - 1);
  for (int n = 0; n + 1 < int'(PllLengthShortPackets); n++) begin
    send_predicted(random_packet(PllLengthChannel, 1), 0, 0, $urandom_range(0, 3));
  end
  wait_idle();

  // Switch to 20 ms before the last 1 ms packet, whose rates then stay for the wait and 20 ms
  packet = random_packet(PllLengthChannel, 1);
  packet.disc_valid = '{pll: 1'b1, fll: 1'b1, dll: 1'b0};
  packet.pll_error = disc_t'(6_000);
  packet.fll_error = disc_t'(-400);
  pll_length_commit(20, int'(LoopPll3), long_gains);
  w = to_real(channels[PllLengthChannel].words[0]);
  ep = real'(packet.pll_error) / 65536.0;
  ef = real'(packet.fll_error) / 65536.0 / 1.0e-3;
  w_next = w + to_real(short_gains[4]) * ep + to_real(short_gains[6]) * ef;
  wait_ms = (20 - int'((packet.epoch + 1) % 20)) % 20;
  if (wait_ms != int'(PllLengthWaitMs)) fail($sformatf("last 1 ms packet placed %0d ms before the grid", wait_ms));
  send_predicted(packet, 0, 0, 0);
  wait_idle();
  pll_length_check("from 1 ms to 20 ms", packet,
                   w_next + to_real(short_gains[3]) * ep / real'(20 + wait_ms),
                   w_next + to_real(short_gains[3]) * ep);

  // Run the 20 ms loop, then switch back to 1 ms before its last packet
  for (int n = 0; n + 1 < int'(PllLengthLongPackets); n++) begin
    send_predicted(random_packet(PllLengthChannel, 20), 0, 0, $urandom_range(0, 3));
  end
  wait_idle();
  packet = random_packet(PllLengthChannel, 20);
  packet.disc_valid = '{pll: 1'b1, fll: 1'b0, dll: 1'b0};
  packet.pll_error = disc_t'(-3_000);
  pll_length_commit(1, int'(LoopPll2), short_gains);
  w = to_real(channels[PllLengthChannel].words[0]);
  a = to_real(channels[PllLengthChannel].words[1]);
  ep = real'(packet.pll_error) / 65536.0;
  a_next = a + g3 * ep;
  w_next = w + g2 * ep + 20.0e-3 * a_next;
  send_predicted(packet, 0, 0, 0);
  wait_idle();
  pll_length_check("from 20 ms to 1 ms", packet, w_next + to_real(long_gains[3]) * ep * 20.0,
                   w_next + to_real(long_gains[3]) * ep);

  // Run on at 1 ms
  for (int n = 0; n < int'(PllLengthShortPackets); n++) begin
    send_predicted(random_packet(PllLengthChannel, 1), 0, 0, $urandom_range(0, 3));
  end
  wait_idle();
  foreach (expected_rates[i]) begin
    if (!expected_rates[i].optional) fail($sformatf("rate write of channel %0d never came", expected_rates[i].channel));
  end
  $display("tb_loop: pll_length %0d rate writes, %0d records, %0d errors", rate_writes, records_seen, errors);
endtask
