// Register file tests

// Expected reset value of a global register
function automatic logic [31:0] global_reset_value(logic [15:0] address);
  case (address)
    RegId: return BlockId;
    RegVersion: return BlockVersion;
    RegBuild:
    return (32'(NumSlices) << BuildSlicesLsb) | (32'(FftLog2) << BuildFftLog2Lsb)
        | (32'(NumAntennas) << BuildAntennasLsb) | (32'(NumChannels) << BuildChannelsLsb);
    RegStatus: return 32'(1 << StatusInitDone);
    RegNh10: return 32'h0000_0035;
    RegNh20: return 32'h0000_4D4E;
    RegViterbi: return 32'h0000_5B79;
    default: return 32'h0;
  endcase
endfunction

localparam logic [15:0] GlobalAddresses[12] = '{
    RegId,
    RegVersion,
    RegBuild,
    RegControl,
    RegStatus,
    RegError,
    RegIrqStatus,
    RegIrqEnable,
    RegCommand,
    RegNh10,
    RegNh20,
    RegViterbi
};

// Read every register and page word against its reset value
task automatic check_reset_values();
  $display("[%0d] reading global registers", cycle);
  foreach (GlobalAddresses[i])
    read_check(GlobalAddresses[i], global_reset_value(GlobalAddresses[i]));
  check_equal("nh10 output", 32'(nh10), 32'(Nh10L5));
  check_equal("nh20 output", 32'(nh20), 32'(Nh20L5));
  check_equal("viterbi g1 output", 32'(viterbi_g1), 32'(ViterbiG1L5));
  check_equal("viterbi g2 output", 32'(viterbi_g2), 32'(ViterbiG2L5));
  $display("[%0d] reading channel status words", cycle);
  for (int unsigned c = 0; c < NumChannels; c++) read_check(status_address(c), 32'h0);
  $display("[%0d] reading %0d page words", cycle, NumChannels * PageWords);
  for (int unsigned c = 0; c < NumChannels; c++) begin
    for (int unsigned w = 0; w < PageWords; w++)
    read_check(page_address(c, w), page_reset_value(page_word_t'(w)));
  end
endtask

// Random register and page writes until a reset cuts them off
bit traffic_stop;

task automatic background_writes();
  logic [1:0] response;
  while (!rst && !traffic_stop) begin
    int unsigned c = $urandom_range(NumChannels - 1);
    int unsigned w = $urandom_range(SeqFirst - 1);
    axi_write(page_address(c, w), $urandom, response);
    if (rst || traffic_stop) break;
    axi_write(RegNh10, $urandom, response);
  end
endtask

task automatic test_reset();
  longint unsigned release_cycle;
  longint unsigned accept_cycle;
  logic [31:0] data;
  logic [1:0] response;

  wait_init();
  check_reset_values();

  // Reset in mid-traffic, then an access in the first cycle after it ends
  $display("[%0d] resetting in mid-traffic", cycle);
  traffic_stop = 0;
  fork
    background_writes();
    begin
      repeat ($urandom_range(50, 200)) @(negedge clk);
      traffic_stop = 1;
      hardware_reset($urandom_range(4, 8));
      release_cycle = cycle;
      arvalid = 1'b1;
      araddr = RegId;
      forever begin
        #1;
        if (arready) begin
          accept_cycle = cycle;
          @(posedge clk);
          break;
        end
        @(negedge clk);
      end
      @(negedge clk);
      arvalid = 1'b0;
    end
  join
  while (r_queue.size() == 0) @(negedge clk);
  #2;
  {response, data} = r_queue.pop_front();
  check_equal("identification read right after reset", data, BlockId);
  checks++;
  if (accept_cycle - release_cycle < InitCycles) begin
    fail($sformatf(
         "read accepted %0d cycles after reset, before initialization", accept_cycle - release_cycle
         ));
  end
  $display("[%0d] first read accepted %0d cycles after reset", cycle, accept_cycle - release_cycle);
  check_reset_values();
endtask

// Random accesses against a model of every register the host can see
task automatic test_axi(int unsigned count);
  logic [31:0] model_control = 0;
  logic [31:0] model_enable = 0;
  logic [31:0] model_error = 0;
  logic [31:0] model_irq = 0;
  logic [31:0] model_nh10 = 32'h35;
  logic [31:0] model_nh20 = 32'h4D4E;
  logic [31:0] model_viterbi = 32'h5B79;
  logic [15:0] window_bases[10] = '{
      WindowFe,
      WindowTimebase,
      WindowCorr,
      WindowIdu,
      WindowLoop,
      WindowDma,
      WindowFec,
      WindowAcq,
      WindowSnapshot,
      WindowSeq
  };

  wait_init();

  // Sequencer commits to channels 40 to 47 run alongside, so their page writes meet host accesses
  axi_seq_stop = 0;
  fork
    background_seq_commits();
  join_none

  for (int unsigned n = 0; n < count; n++) begin
    int unsigned kind = $urandom_range(99);
    logic write = $urandom_range(1);
    logic [31:0] value = $urandom;
    logic [3:0] strobe = $urandom_range(9) == 0 ? 4'($urandom) : 4'hF;
    logic [15:0] address;
    logic [1:0] expected_response = Okay;
    logic [31:0] expected_data = 0;
    logic [31:0] new_error = 0;
    logic [1:0] response;
    logic [31:0] data;
    bit check_data = 1;

    if (n % 1000 == 0) $display("[%0d] access %0d of %0d", cycle, n, count);

    // Pick a target
    if (kind < 35) begin
      int unsigned c = $urandom_range(NumChannels - 1);
      int unsigned w = $urandom_range(PageWords - 1);
      address = page_address(c, w);
      if (c >= SeqChannelFirst && w >= SeqFirst) check_data = 0;
      if (write) begin
        if (w >= SeqFirst || strobe != 4'hF) begin
          expected_response = Slverr;
          new_error[ErrorAccess] = 1;
        end else begin
          page_model[c][w] = value;
        end
      end else begin
        expected_data = page_model[c][w];
      end
    end else if (kind < 65) begin
      address = GlobalAddresses[$urandom_range(11)];
      if (address == RegCommand && write) address = RegIrqEnable;
      if (address == RegStatus) check_data = 0;
      expected_data = global_reset_value(address);
      case (address)
        RegControl: expected_data = model_control;
        RegIrqEnable: expected_data = model_enable;
        RegError: expected_data = model_error;
        RegIrqStatus: expected_data = model_irq;
        RegNh10: expected_data = model_nh10;
        RegNh20: expected_data = model_nh20;
        RegViterbi: expected_data = model_viterbi;
        default: ;
      endcase
      if (write) begin
        if (address inside {RegId, RegVersion, RegBuild, RegStatus} || strobe != 4'hF) begin
          expected_response = Slverr;
          new_error[ErrorAccess] = 1;
        end else begin
          case (address)
            RegControl: model_control = value & 32'h1F;
            RegIrqEnable: model_enable = value & 32'h7FF;
            RegError: model_error = model_error & ~value;
            RegIrqStatus: model_irq = model_irq & ~value;
            RegNh10: model_nh10 = value & 32'h3FF;
            RegNh20: model_nh20 = value & 32'hF_FFFF;
            RegViterbi: model_viterbi = value & 32'h7F7F;
            default: ;
          endcase
        end
      end
    end else if (kind < 72) begin
      int unsigned c = $urandom_range(NumChannels - 1);
      address = status_address(c);
      if (c >= SeqChannelFirst) check_data = 0;
      if (write) begin
        expected_response = Slverr;
        new_error[ErrorAccess] = 1;
      end
    end else if (kind < 88) begin
      int unsigned u = $urandom_range(9);
      logic [7:0] word = $urandom_range(15) == 0 ? 8'hFF : 8'($urandom);
      address = window_bases[u] + 16'(word) * 4;
      if (u >= NumWindows) begin
        expected_response = Slverr;
        new_error[ErrorDecode] = 1;
      end else begin
        if (word == 8'hFF) expected_response = Slverr;
        expected_data = {8'(u), 16'h5A00, word};
      end
    end else begin
      // Unmapped: register gaps, missing channels, above the pages
      case ($urandom_range(
          3
      ))
        0: address = 16'h004C + 16'($urandom_range(40)) * 4;
        1: address = RegChannelStatusBase + 16'(NumChannels + $urandom_range(15)) * 4;
        2:
        address = page_address(NumChannels + $urandom_range(63 - NumChannels), $urandom_range(63));
        default: address = 16'h8000 + 16'($urandom_range(16'h7FFF)) & 16'hFFFC;
      endcase
      expected_response = Slverr;
      new_error[ErrorDecode] = 1;
    end

    // Run the access
    if (write) begin
      axi_write(address, value, response, strobe);
      check_equal($sformatf("write response at 0x%04h", address), 32'(response),
                  32'(expected_response));
      if (address >= WindowFe && address < WindowSeq + WindowBytes && expected_response == Okay) begin
        int unsigned u = (address - WindowFe) / WindowBytes;
        check_equal("window write address", 32'(csr_address[u]), 32'(address[9:2]));
        check_equal("window write data", csr_data[u], value);
        check_equal("window write strobe", 32'(csr_strobe[u]), 32'(strobe));
      end
    end else begin
      axi_read(address, data, response);
      check_equal($sformatf("read response at 0x%04h", address), 32'(response),
                  32'(expected_response));
      if (expected_response == Okay && check_data) begin
        check_equal($sformatf("read data at 0x%04h", address), data, expected_data);
      end
    end
    model_error |= new_error;
    if (new_error != 0) model_irq[IrqRegs] = 1;

    // Pulse a unit interrupt now and then
    if ($urandom_range(19) == 0) begin
      int unsigned u = $urandom_range(NumWindows - 1);
      @(negedge clk);
      csr_interrupt[u] = 1;
      @(negedge clk);
      csr_interrupt[u] = 0;
      model_irq[u+1]   = 1;
    end

    // Check the interrupt line
    repeat (3) @(negedge clk);
    check_equal("irq output", 32'(irq), 32'(|(model_irq & model_enable)));
  end

  axi_seq_stop = 1;
  wait (axi_seq_done);

  // Write and read of one address in one cycle after a read: the write goes first
  $display("[%0d] write and read of one address in one cycle", cycle);
  for (int unsigned n = 0; n < 20; n++) begin
    logic [15:0] address = n % 2 ? RegNh20 : page_address(
        $urandom_range(NumChannels - 1), $urandom_range(55)
    );
    logic [31:0] value = $urandom & (n % 2 ? 32'hF_FFFF : '1);
    logic [31:0] data;
    logic [1:0] read_response;
    logic [1:0] write_response;
    read_check(RegId, BlockId);
    fork
      axi_write_now(address, value, write_response);
      axi_read_now(address, data, read_response);
    join
    check_equal("same-cycle write response", 32'(write_response), 32'(Okay));
    check_equal("same-cycle read returns the written value", data, value);
    if (n % 2 == 0)
      page_model[(address-PageBase)/PageBytes][((address-PageBase)%PageBytes)/4] = value;
  end

  // Full-rate streams
  test_full_rate();

  // Every page word still holds what the model says
  $display("[%0d] reading back all pages", cycle);
  for (int unsigned c = 0; c < NumChannels; c++) begin
    for (int unsigned w = 0; w < PageWords; w++) read_check(page_address(c, w), page_model[c][w]);
  end
endtask

localparam int unsigned SeqChannelFirst = 40;
bit axi_seq_stop;
bit axi_seq_done;

task automatic background_seq_commits();
  axi_seq_done = 0;
  while (!axi_seq_stop) begin
    int unsigned c = $urandom_range(SeqChannelFirst, NumChannels - 1);
    logic [SeqWords-1:0][31:0] words;
    foreach (words[k]) words[k] = $urandom;
    words[0][StageHandoffStartBit] = 1'b0;
    seq_commit(c, group_mask_t'($urandom_range(7)), words);
    foreach (words[k]) page_model[c][SeqFirst+k] = words[k];
    repeat ($urandom_range(0, 20)) @(negedge clk);
  end
  axi_seq_done = 1;
endtask

// Address, data and read address all presented at one falling edge
task automatic axi_write_now(logic [15:0] address, logic [31:0] data, output logic [1:0] response);
  fork
    drive_aw(address, 1);
    drive_w(data, 4'hF, 1);
  join
  while (b_queue.size() == 0) @(negedge clk);
  #2;
  response = b_queue.pop_front();
endtask

task automatic axi_read_now(logic [15:0] address, output logic [31:0] data,
                            output logic [1:0] response);
  drive_ar(address, 1);
  while (r_queue.size() == 0) @(negedge clk);
  #2;
  {response, data} = r_queue.pop_front();
endtask

// Back-to-back writes then reads with the responses always taken
task automatic test_full_rate();
  localparam int unsigned Count = 32;
  longint unsigned first;
  int unsigned saved_ready = ready_percent;
  int unsigned accepted = 0;
  int unsigned responses = 0;
  int unsigned channel = 7;
  logic [31:0] values[Count];

  $display("[%0d] back-to-back writes", cycle);
  ready_percent = 100;
  repeat (2) @(negedge clk);
  foreach (values[i]) values[i] = $urandom;
  b_queue.delete();
  r_queue.delete();
  first   = cycle;
  awvalid = 1'b1;
  wvalid  = 1'b1;
  wstrb   = 4'hF;
  while (accepted < Count) begin
    awaddr = page_address(channel, accepted);
    wdata  = values[accepted];
    #1;
    if (awready && wready) accepted++;
    @(negedge clk);
  end
  awvalid = 1'b0;
  wvalid  = 1'b0;
  while (b_queue.size() < Count) @(negedge clk);
  checks++;
  if (cycle - first > Count + 6)
    fail($sformatf("%0d writes took %0d cycles", Count, cycle - first));
  $display("[%0d] %0d writes in %0d cycles", cycle, Count, cycle - first);
  foreach (b_queue[i]) check_equal("stream write response", 32'(b_queue[i]), 32'(Okay));
  b_queue.delete();
  foreach (values[i]) page_model[channel][i] = values[i];

  $display("[%0d] back-to-back reads", cycle);
  first = cycle;
  accepted = 0;
  arvalid = 1'b1;
  while (accepted < Count) begin
    araddr = page_address(channel, accepted);
    #1;
    if (arready) accepted++;
    @(negedge clk);
  end
  arvalid = 1'b0;
  while (r_queue.size() < Count) @(negedge clk);
  checks++;
  if (cycle - first > Count + 6) fail($sformatf("%0d reads took %0d cycles", Count, cycle - first));
  $display("[%0d] %0d reads in %0d cycles", cycle, Count, cycle - first);
  foreach (values[i]) check_equal("stream read data", r_queue[i][31:0], values[i]);
  r_queue.delete();
  ready_percent = saved_ready;
endtask

// A window that stops answering ends its accesses with SLVERR, and answers again once released
task automatic test_window_timeout();
  localparam int unsigned Timeout = 256;
  logic [15:0] window_bases[10] = '{
      WindowFe,
      WindowTimebase,
      WindowCorr,
      WindowIdu,
      WindowLoop,
      WindowDma,
      WindowFec,
      WindowAcq,
      WindowSnapshot,
      WindowSeq
  };
  wait_init();
  clear_errors();
  write_ok(RegIrqEnable, 32'd1 << IrqRegs);
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned u = $urandom_range(NumWindows - 1);
    int unsigned other = (u + 1 + $urandom_range(NumWindows - 2)) % NumWindows;
    int unsigned requests;
    longint unsigned start;
    logic [31:0] data;
    logic [1:0] response;
    logic [7:0] word = 8'($urandom_range(254));

    $display("[%0d] window %0d hangs", cycle, u);
    csr_hang[u] = 1;
    start = cycle;
    axi_read(window_bases[u] + 16'(word) * 4, data, response);
    checks++;
    if (cycle - start < Timeout || cycle - start > Timeout + 12 + max_delay) begin
      fail($sformatf("hung window answered after %0d cycles", cycle - start));
    end
    $display("[%0d] read of the hung window ended after %0d cycles", cycle, cycle - start);
    check_equal("hung window read response", 32'(response), 32'(Slverr));
    check_equal("hung window read data", data, 0);
    check_equal("irq after the time-out", 32'(irq), 1);
    expect_error(ErrorTimeout, "time-out");

    // Further accesses end at once without reaching the unit
    requests = csr_requests[u];
    start = cycle;
    write_expect(window_bases[u] + 16'(word) * 4, $urandom, Slverr);
    checks++;
    if (cycle - start > 12 + 2 * max_delay) fail($sformatf("owed window answered after %0d cycles", cycle - start));
    check_equal("requests forwarded to the owing window", csr_requests[u], requests);
    expect_error(ErrorTimeout, "access to the owing window");
    read_check(window_bases[other] + 16'(word) * 4, {8'(other), 16'h5A00, word});

    // The late answer is dropped and the window serves again
    csr_hang[u] = 0;
    repeat (4) @(negedge clk);
    read_check(window_bases[u] + 16'(word) * 4, {8'(u), 16'h5A00, word});
    write_ok(RegIrqStatus, '1);
  end
  write_ok(RegIrqEnable, 0);
endtask

// Reads keep being served in the middle of a back-to-back write stream
task automatic test_fair();
  localparam int unsigned Count = 200;
  localparam int unsigned ReadBound = 12;
  int unsigned saved_ready = ready_percent;
  int unsigned accepted = 0;
  int unsigned reads = 0;
  int unsigned channel = 5;
  logic [31:0] values[Count];
  bit writing = 1;

  wait_init();
  ready_percent = 100;
  repeat (2) @(negedge clk);
  foreach (values[i]) values[i] = $urandom;
  b_queue.delete();
  r_queue.delete();
  $display("[%0d] %0d back-to-back writes with reads among them", cycle, Count);
  fork
    begin
      awvalid = 1'b1;
      wvalid  = 1'b1;
      wstrb   = 4'hF;
      while (accepted < Count) begin
        awaddr = page_address(channel, accepted % 56);
        wdata  = values[accepted];
        #1;
        if (awready && wready) accepted++;
        @(negedge clk);
      end
      awvalid = 1'b0;
      wvalid  = 1'b0;
      writing = 0;
    end
    begin
      repeat (10) @(negedge clk);
      while (writing) begin
        longint unsigned start = cycle;
        arvalid = 1'b1;
        araddr  = RegId;
        #1;
        while (!arready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        arvalid = 1'b0;
        while (r_queue.size() == 0) @(negedge clk);
        checks++;
        if (cycle - start > ReadBound) fail($sformatf("read waited %0d cycles behind writes", cycle - start));
        check_equal("read among writes", r_queue[0][31:0], BlockId);
        void'(r_queue.pop_front());
        reads++;
        repeat ($urandom_range(0, 6)) @(negedge clk);
      end
    end
  join
  while (b_queue.size() < Count) @(negedge clk);
  foreach (b_queue[i]) check_equal("write response among reads", 32'(b_queue[i]), 32'(Okay));
  b_queue.delete();
  for (int unsigned i = 0; i < Count; i++) page_model[channel][i%56] = values[i];
  for (int unsigned w = 0; w < 56; w++) read_check(page_address(channel, w), page_model[channel][w]);
  checks++;
  if (reads < 5) fail($sformatf("only %0d reads during the writes", reads));
  $display("[%0d] %0d reads served among %0d writes", cycle, reads, Count);
  ready_percent = saved_ready;
endtask

// Copy of one commit as seen on the configuration bus
task automatic expect_copy(int unsigned first_index, int unsigned channel, logic slot,
                           bit with_copy, int unsigned words[$], string what);
  int unsigned i = first_index;
  if (with_copy) begin
    checks++;
    if (i >= cfg_log.size() || cfg_log[i].op != CfgCopy || cfg_log[i].channel != channel_t'(channel)
        || cfg_log[i].slot != slot) begin
      fail($sformatf("%s: expected CfgCopy(%0d, %0d) at bus access %0d", what, channel, slot, i));
      return;
    end
    i++;
  end
  foreach (words[k]) begin
    checks++;
    if (i >= cfg_log.size() || cfg_log[i].op != CfgWrite || cfg_log[i].channel != channel_t'(channel)
        || cfg_log[i].slot != slot || cfg_log[i].word != page_word_t'(words[k])) begin
      fail($sformatf(
           "%s: expected CfgWrite(%0d, %0d, word %0d) at bus access %0d",
           what,
           channel,
           slot,
           words[k],
           i
           ));
      return;
    end
    i++;
  end
  checks++;
  if (i < cfg_log.size() && cfg_log[i].op == CfgWrite && cfg_log[i].channel == channel_t'(channel)
      && cfg_log[i].slot == slot) begin
    fail($sformatf("%s: copy goes on past its last word with word %0d", what, cfg_log[i].word));
  end
endtask

function automatic void group_words(group_mask_t groups, ref int unsigned words[$]);
  words.delete();
  if (groups[GroupCorr])
    for (int unsigned w = GroupCorrFirst; w <= GroupCorrLast; w++) words.push_back(w);
  if (groups[GroupInteg])
    for (int unsigned w = GroupIntegFirst; w <= GroupIntegLast; w++) words.push_back(w);
  if (groups[GroupLoop])
    for (int unsigned w = GroupLoopFirst; w <= GroupLoopLast; w++) words.push_back(w);
endfunction

task automatic check_slot_page(int unsigned channel, group_mask_t groups, string what);
  int unsigned words[$];
  group_words(groups, words);
  foreach (words[k]) check_active_slot(channel, words[k], page_model[channel][words[k]], what);
endtask

task automatic test_commit();
  int unsigned words[$];
  int unsigned mark;
  int unsigned generation;
  logic [SeqWords-1:0][31:0] seq_words;

  wait_init();

  // Start, then commit the loop group
  $display("[%0d] start and loop commit on channel 3", cycle);
  page_write(3, PageXbiInit, 32'h0000_0ABC);
  page_write(3, PageLoopCtrl, 32'(LoopPll2));
  mark = cfg_log.size();
  start_channel(3);
  group_words(3'b111, words);
  expect_copy(mark, 3, 1'b1, 1, words, "start");
  check_slot_page(3, 3'b111, "after start");
  page_write(3, PagePllGain1, 32'h3F80_0000);
  mark = cfg_log.size();
  generation = corr_generation[3];
  command(3, CommandCommit, 3'b100);
  wait_settled(3);
  group_words(3'b100, words);
  expect_copy(mark, 3, !generation[0], 1, words, "loop commit");
  check_equal("generation after loop commit", corr_generation[3], (generation + 1) % 256);
  check_slot_page(3, 3'b111, "after loop commit");

  // Case 3: A waits for NH20, B queued, half of C refused by the page lock
  $display("[%0d] queued commit and page lock on channel 4", cycle);
  start_channel(4);
  clear_errors();
  page_write(4, PageIntegCtrl, 32'h0001_0A14);
  command(4, CommandCommit, 3'b010);
  wait_unlocked(4);
  page_write(4, PageXbiInit, 32'h0000_0B01);
  page_write(4, PageXbqInit, 32'h0000_0B02);
  command(4, CommandCommit, 3'b001);
  expect_status_bit(4, ChannelHostQueuedBit, 1, "B queued behind A");
  write_expect(page_address(4, PageXbiInit), 32'h0000_0C01, Slverr);
  expect_error(ErrorPageLocked, "page locked");
  command(4, CommandCommit, 3'b001, Slverr);
  expect_error(ErrorQueueFull, "queue full");
  wait_settled(4);
  check_active_slot(4, PageXbiInit, 32'h0000_0B01, "B's XBI");
  check_active_slot(4, PageXbqInit, 32'h0000_0B02, "B's XBQ");
  check_active_slot(4, PageIntegCtrl, 32'h0001_0A14, "A's integration word");
  read_check(page_address(4, PageXbiInit), 32'h0000_0B01);
  page_write(4, PageXbiInit, 32'h0000_0C01);
  command(4, CommandCommit, 3'b001);
  wait_settled(4);
  check_active_slot(4, PageXbiInit, 32'h0000_0C01, "C's XBI");

  // Case 2 and DR-01: the sequencer commits between two host writes
  $display("[%0d] sequencer commit between host writes on channel 6", cycle);
  page_write(6, PageCorrCtrl, (32'd2 << NoiseDelayLsb) | (32'd8 << SpacingLsb));
  start_channel(6);
  for (int k = 0; k < SeqWords; k++) seq_words[k] = 32'h5E00_0000 | 32'(k);
  seq_words[0] = 32'(StagePullIn);
  seq_commit(6, 3'b000, seq_words);
  wait_settled(6);
  check_active_slot(6, PageSeqStage, 32'(StagePullIn), "pull-in stage");
  page_write(6, PageCorrCtrl, (32'd2 << NoiseDelayLsb) | (32'd2 << SpacingLsb));
  command(6, CommandCommit, 3'b001);
  wait_settled(6);
  check_active_slot(6, PageCorrCtrl, page_model[6][PageCorrCtrl], "host spacing 1/8");
  page_write(6, PageFllGain1, 32'h1111_0001);
  seq_words[0] = 32'(StageNh20Search);
  mark = cfg_log.size();
  generation = corr_generation[6];
  seq_commit(6, 3'b010, seq_words);
  wait_settled(6);
  expect_copy(mark, 6, !generation[0], 1, '{56, 57, 58, 59, 60, 61, 62, 63}, "sequencer commit");
  check_active_slot(6, PageCorrCtrl, page_model[6][PageCorrCtrl],
                    "spacing kept over the sequencer commit");
  check_active_slot(6, PageSeqStage, 32'(StageNh20Search), "sequencer stage");
  check_active_slot(6, PageFllGain1, 32'h0000_0000, "half-written host word unpublished");
  read_check(page_address(6, PageSeqStage), 32'(StageNh20Search));
  page_write(6, PageFllGain2, 32'h1111_0002);
  command(6, CommandCommit, 3'b100);
  wait_settled(6);
  check_active_slot(6, PageFllGain1, 32'h1111_0001, "host word published");
  check_active_slot(6, PageFllGain2, 32'h1111_0002, "host word published");
  check_active_slot(6, PageSeqStage, 32'(StageNh20Search),
                    "sequencer stage kept by the host commit");
  for (int k = 1; k < SeqWords; k++)
    check_active_slot(6, SeqFirst + k, seq_words[k], "sequencer word kept");

  // Sequencer and host commits queued behind each other
  $display("[%0d] host and sequencer queues on channel 9", cycle);
  start_channel(9);
  page_write(9, PageIntegCtrl, 32'h0001_0505);
  command(9, CommandCommit, 3'b010);
  seq_words[0] = 32'(StageTrack);
  seq_commit(9, 3'b000, seq_words);
  expect_status_bit(9, ChannelSeqQueuedBit, 1, "sequencer commit queued");
  wait_unlocked(9);
  page_write(9, PageLoopCtrl, 32'(LoopPll3));
  command(9, CommandCommit, 3'b100);
  wait_settled(9);
  check_active_slot(9, PageSeqStage, 32'(StageTrack), "queued sequencer stage");
  check_active_slot(9, PageLoopCtrl, 32'(LoopPll3), "queued host loop word");
  check_active_slot(9, PageIntegCtrl, 32'h0001_0505, "first host commit");

  // Commit to an idle channel writes the active slot without a switch
  $display("[%0d] commit to idle channel 12", cycle);
  page_write(12, PageCarrierFreq, 32'h0012_3456);
  mark = cfg_log.size();
  generation = corr_generation[12];
  command(12, CommandCommit, 3'b001);
  wait_settled(12);
  group_words(3'b001, words);
  expect_copy(mark, 12, generation[0], 0, words, "idle commit");
  check_equal("generation after idle commit", corr_generation[12], generation);
  check_active_slot(12, PageCarrierFreq, 32'h0012_3456, "idle commit");
  start_channel(12);
  check_active_slot(12, PageCarrierFreq, 32'h0012_3456, "carried into the start");

  // Completion waits for every unit, and the queued commit waits for the completion
  $display("[%0d] completion held by one unit on channel 14", cycle);
  start_channel(14);
  for (int u = 0; u < NumUnits; u++) begin
    generation   = corr_generation[14];
    hold_done[u] = 1;
    page_write(14, PageLoopCtrl, 32'(u));
    command(14, CommandCommit, 3'b100);
    command(14, CommandCommit, 3'b100);
    while (corr_generation[14] == generation) @(negedge clk);
    mark = cfg_log.size();
    repeat (40) @(negedge clk);
    expect_status_bit(14, ChannelCommitBit, 1, $sformatf("commit held by unit %0d", u));
    expect_status_bit(14, ChannelHostQueuedBit, 1, "second commit queued");
    checks++;
    if (cfg_log.size() != mark) fail("queued commit copied before the completion");
    hold_done[u] = 0;
    wait_settled(14);
    check_equal("generation after two commits", corr_generation[14], (generation + 2) % 256);
    check_active_slot(14, PageLoopCtrl, 32'(u), "second commit after the completion");
  end

  // Two sequencer commits: the second waits until the first has been copied
  $display("[%0d] two sequencer commits on channel 15", cycle);
  start_channel(15);
  page_write(15, PageIntegCtrl, 32'h0001_0202);
  command(15, CommandCommit, 3'b010);
  seq_words = '0;
  seq_words[0] = 32'(StageHandoff);
  seq_commit(15, 3'b000, seq_words);
  seq_words[0] = 32'(StagePullIn);
  seq_commit(15, 3'b000, seq_words);
  wait_settled(15);
  begin
    logic [31:0] stages[$];
    foreach (cfg_log[i]) begin
      if (cfg_log[i].channel == 15 && cfg_log[i].op == CfgWrite && cfg_log[i].word == PageSeqStage) begin
        stages.push_back(cfg_log[i].data);
      end
    end
    check_equal("sequencer copies of channel 15", stages.size(), 2);
    if (stages.size() == 2) begin
      check_equal("first sequencer stage", stages[0], 32'(StageHandoff));
      check_equal("second sequencer stage", stages[1], 32'(StagePullIn));
    end
  end

  // Refused commands
  $display("[%0d] refused commands", cycle);
  clear_errors();
  command(NumChannels, CommandCommit, 3'b001, Slverr);
  expect_error(ErrorCommand, "channel out of range");
  write_expect(RegCommand, command_word(3, command_op_e'(4'd7), 3'b001), Slverr);
  expect_error(ErrorCommand, "unknown operation");
  command(3, CommandCommit, 3'b000, Slverr);
  expect_error(ErrorCommand, "empty group mask");
endtask

task automatic test_abort();
  int unsigned generation;
  int unsigned task_number;
  logic [31:0] status;

  wait_init();

  // DR-02: abort with a commit held for the NH20 boundary
  $display("[%0d] abort with a held commit on channel 8", cycle);
  start_channel(8);
  page_write(8, PageIntegCtrl, 32'h0001_1414);
  command(8, CommandCommit, 3'b010);
  wait_unlocked(8);
  expect_status_bit(8, ChannelCommitBit, 1, "commit held");
  abort_log.delete();
  command(8, CommandAbort, 3'b000);
  wait_settled(8);
  check_equal("abort sent for channel 8", abort_log.size(), 1);
  read_status(8, status);
  check_equal("channel 8 stopped", 32'(status[ChannelRunningBit]), 0);
  check_equal("channel 8 generation after abort", 32'(status[ChannelGenerationLsb+:8]),
              corr_generation[8]);
  check_equal("channel 8 task after abort", 32'(status[ChannelTaskLsb+:8]), corr_task[8]);
  start_channel(8);
  page_write(8, PageLoopCtrl, 32'(LoopFll));
  command(8, CommandCommit, 3'b100);
  wait_settled(8);
  check_active_slot(8, PageLoopCtrl, 32'(LoopFll), "commit after abort");

  // Abort with a host and a sequencer commit queued
  $display("[%0d] abort with queued commits on channel 13", cycle);
  start_channel(13);
  command(13, CommandCommit, 3'b010);
  seq_commit(13, 3'b000, '0);
  expect_status_bit(13, ChannelSeqQueuedBit, 1, "sequencer commit queued");
  command(13, CommandCommit, 3'b100);
  command(13, CommandAbort, 3'b000);
  command(13, CommandCommit, 3'b100, Slverr);
  expect_error(ErrorCommand, "commit during abort");
  wait_settled(13);
  expect_status_bit(13, ChannelRunningBit, 0, "stopped");

  // DR-02: idle start followed by a second commit
  $display("[%0d] idle start then commit on channel 10", cycle);
  generation = corr_generation[10];
  start_channel(10);
  check_equal("generation after start", corr_generation[10], (generation + 1) % 256);
  command(10, CommandCommit, 3'b111);
  wait_settled(10);
  check_equal("generation after second commit", corr_generation[10], (generation + 2) % 256);

  // Start refused by the correlator, then accepted
  $display("[%0d] refused start on channel 11", cycle);
  clear_errors();
  refuse_next_start[11] = 1;
  command(11, CommandStart, 3'b111);
  wait_settled(11);
  expect_error(ErrorStartRefused, "start refused");
  expect_status_bit(11, ChannelRunningBit, 0, "idle after refused start");
  start_channel(11);

  // Retask a running channel
  $display("[%0d] retask channel 11", cycle);
  task_number = corr_task[11];
  command(11, CommandStart, 3'b111);
  wait_settled(11);
  check_equal("task after retask", corr_task[11], (task_number + 1) % 256);
  expect_status_bit(11, ChannelRunningBit, 1, "running after retask");

  // Retask whose start sample passed during the stop leaves the channel idle
  $display("[%0d] retask that stops channel 11", cycle);
  retask_stops[11] = 1;
  command(11, CommandStart, 3'b111);
  wait_settled(11);
  retask_stops[11] = 0;
  expect_status_bit(11, ChannelRunningBit, 0, "idle after a retask that only stopped");
  start_channel(11);

  // Abort at every point of a commit
  $display("[%0d] aborts swept across a commit on channel 16", cycle);
  for (int unsigned delay = 0; delay < 48; delay++) begin
    logic [1:0] response;
    start_channel(16);
    command(16, CommandCommit, delay % 2 ? 3'b100 : 3'b001);
    repeat (delay) @(negedge clk);
    command(16, CommandAbort, 3'b000);
    wait_settled(16, 4000);
    expect_status_bit(16, ChannelRunningBit, 0, $sformatf("stopped by an abort %0d cycles in", delay
                      ));
    checks++;
    if (corr_armed[16] || corr_start_countdown[16] >= 0)
      fail("correlator left armed after the abort");
  end
  start_channel(16);
  command(16, CommandCommit, 3'b111);
  wait_settled(16);
endtask

task automatic test_pair();
  int unsigned mark;
  int unsigned generation;
  int unsigned words[$];
  int unsigned abort_at;

  wait_init();

  // Case 5: generations of different parity
  $display("[%0d] pairing channels 20 and 21 with generations of different parity", cycle);
  start_channel(21);
  command(21, CommandCommit, 3'b100);
  wait_settled(21);
  start_channel(20);
  checks++;
  if (corr_generation[20] % 2 == corr_generation[21] % 2) begin
    command(21, CommandCommit, 3'b100);
    wait_settled(21);
  end
  check_equal("parities differ", 32'((corr_generation[20] + corr_generation[21]) % 2), 1);
  page_write(20, PageCorrCtrl, page_model[20][PageCorrCtrl] | (32'd1 << PairBit));
  mark = cfg_log.size();
  abort_log.delete();
  abort_cycle.delete();
  generation = corr_generation[20];
  command(20, CommandCommit, 3'b001);
  command(21, CommandStart, 3'b111, Slverr);
  wait_settled(20);
  wait_settled(21);
  check_equal("slave aborted before pairing", abort_log.size(), 1);
  if (abort_log.size() == 1) begin
    check_equal("aborted channel", 32'(abort_log[0]), 21);
    checks++;
    if (mark < cfg_cycle.size() && cfg_cycle[mark] < abort_cycle[0])
      fail("pairing copy began before the slave abort");
  end
  group_words(3'b001, words);
  expect_copy(mark, 20, !generation[0], 1, words, "pair master copy");
  expect_copy(mark + 25, 21, !generation[0], 1, words, "pair slave copy");
  check_equal("pair arm", 32'(arm_log[arm_log.size()-1].pair), 1);
  expect_status_bit(21, ChannelSlaveBit, 1, "slave");
  for (int unsigned w = 0; w <= GroupCorrLast; w++) begin
    check_equal($sformatf("slave slot word %0d", w), slots[21][!generation[0]][w],
                page_model[20][w]);
  end

  // DR-02: commits addressed to the slave
  $display("[%0d] commits to slave 21", cycle);
  clear_errors();
  command(21, CommandCommit, 3'b001, Slverr);
  expect_error(ErrorSlave, "correlator commit to a slave");
  command(21, CommandStart, 3'b111, Slverr);
  expect_error(ErrorSlave, "start of a slave");
  command(21, CommandCommit, 3'b010, Slverr);
  expect_error(ErrorSlave, "integration commit to a slave");
  mark = cfg_log.size();
  seq_commit(21, 3'b000, '0);
  repeat (20) @(negedge clk);
  expect_error(ErrorSlave, "sequencer commit to a slave");
  check_equal("no copy for a sequencer commit to a slave", cfg_log.size(), mark);

  // Every later master commit goes to both channels
  mark = cfg_log.size();
  generation = corr_generation[20];
  page_write(20, PageLoopCtrl, 32'(LoopKalman));
  command(20, CommandCommit, 3'b100);
  wait_settled(20);
  group_words(3'b100, words);
  expect_copy(mark, 20, !generation[0], 1, words, "paired master loop copy");
  expect_copy(mark + 17, 21, !generation[0], 1, words, "paired slave loop copy");

  // Unpair
  page_write(20, PageCorrCtrl, page_model[20][PageCorrCtrl] & ~(32'd1 << PairBit));
  command(20, CommandCommit, 3'b001);
  wait_settled(20);
  expect_status_bit(21, ChannelSlaveBit, 0, "unpaired");
  start_channel(21);
endtask

// Random host writes, commits, sequencer commits and aborts over many channels
task automatic test_stress(int unsigned operations, int unsigned reset_at = 0);
  localparam int unsigned Channels = 24;
  logic [31:0] expected[Channels][PageWords];
  bit known[Channels][PageWords];
  int unsigned accepted = 0;
  int unsigned refused = 0;
  int unsigned aborts = 0;
  int unsigned seq_count = 0;

  wait_init();
  foreach (known[c, w]) known[c][w] = 0;
  for (int unsigned n = 0; n < operations; n++) begin
    int unsigned c = $urandom_range(Channels - 1);
    int unsigned action = $urandom_range(99);
    logic [1:0] response;
    if (n % 100 == 0) begin
      $display(
          "[%0d] operation %0d of %0d: %0d commits accepted, %0d refused, %0d sequencer commits, %0d aborts",
          cycle, n, operations, accepted, refused, seq_count, aborts);
    end
    if (reset_at != 0 && n == reset_at) begin
      // Reset with commits, copies, aborts and an AXI write in flight
      $display("[%0d] hardware reset in mid-traffic", cycle);
      fork
        axi_write(page_address(c, 1), $urandom, response);
        begin
          repeat ($urandom_range(0, 6)) @(negedge clk);
          hardware_reset($urandom_range(4, 8));
        end
      join
      wait_init();
      foreach (known[k, w]) known[k][w] = 0;
      for (int unsigned k = 0; k < NumChannels; k++) read_check(status_address(k), 32'h0);
      for (int unsigned k = 0; k < Channels; k++) begin
        for (int unsigned w = 0; w < PageWords; w++) begin
          read_check(page_address(k, w), page_reset_value(page_word_t'(w)));
        end
      end
      read_check(RegError, 32'h0);
      continue;
    end
    if (action < 45) begin
      // Host write, refused while the page is locked
      int unsigned w = $urandom_range(SeqFirst - 1);
      logic [31:0] value = $urandom;
      if (w == PageCorrCtrl) value[PairBit] = 1'b0;
      axi_write(page_address(c, w), value, response);
      if (response == Okay) page_model[c][w] = value;
    end else if (action < 80) begin
      // Host commit or start
      bit start = $urandom_range(3) == 0;
      group_mask_t groups = start ? 3'b111 : group_mask_t'($urandom_range(1, 7));
      axi_write(RegCommand, command_word(c, start ? CommandStart : CommandCommit, groups),
                response);
      if (response == Okay) begin
        int unsigned words[$];
        group_words(groups, words);
        foreach (words[k]) begin
          expected[c][words[k]] = page_model[c][words[k]];
          known[c][words[k]] = 1;
        end
        accepted++;
      end else begin
        refused++;
      end
    end else if (action < 95) begin
      // Sequencer commit
      logic [SeqWords-1:0][31:0] words;
      foreach (words[k]) words[k] = $urandom;
      words[0][StageHandoffStartBit] = 1'b0;
      seq_commit(c, group_mask_t'($urandom_range(7)), words);
      foreach (words[k]) begin
        expected[c][SeqFirst+k] = words[k];
        known[c][SeqFirst+k] = 1;
      end
      seq_count++;
    end else begin
      // Abort: the active slot afterwards holds whatever the last copy left
      axi_write(RegCommand, command_word(c, CommandAbort, 3'b000), response);
      if (response == Okay) begin
        for (int unsigned w = 0; w < PageWords; w++) known[c][w] = 0;
        aborts++;
      end
    end
  end

  // Let everything settle, then compare the published words
  $display("[%0d] settling: %0d commits accepted, %0d refused, %0d sequencer commits, %0d aborts",
           cycle, accepted, refused, seq_count, aborts);
  for (int unsigned c = 0; c < Channels; c++) wait_settled(c, 40000);
  for (int unsigned c = 0; c < Channels; c++) begin
    for (int unsigned w = 0; w < PageWords; w++) begin
      if (known[c][w]) check_active_slot(c, w, expected[c][w], "stress");
    end
    read_check(
        status_address(c), {
        9'd0, 1'b0, 1'b0, corr_running[c], 1'b0, 3'b000, 8'(corr_task[c]), 8'(corr_generation[c])});
  end
  checks++;
  if (accepted < operations / 10) fail($sformatf("only %0d commits accepted", accepted));
endtask

// Host clear and hardware set of one sticky bit in one cycle: the set wins
task automatic test_meet();
  int unsigned coincidences = 0;
  int unsigned saved_ready = ready_percent;

  wait_init();
  ready_percent = 100;
  for (int offset = -3; offset <= 3; offset++) begin
    for (int unsigned kind = 0; kind < 2; kind++) begin
      logic [31:0] data;
      logic [1:0] response;
      bit met = 0;
      int unsigned bit_index = kind == 0 ? IrqFe : ErrorCommand;
      logic [15:0] address = kind == 0 ? RegIrqStatus : RegError;
      clear_errors();
      repeat (4) @(negedge clk);

      // Set the bit first so that the clear has something to clear
      if (kind == 0) begin
        csr_interrupt[0] = 1;
        @(negedge clk);
        csr_interrupt[0] = 0;
      end else begin
        seq_commit(63, 3'b000, '0);
      end
      repeat (4) @(negedge clk);

      // Clear it while the hardware sets it again around the same cycle
      fork
        begin
          if (offset > 0) begin
            repeat (offset) @(negedge clk);
          end
          awvalid = 1'b1;
          wvalid  = 1'b1;
          awaddr  = address;
          wdata   = 32'd1 << bit_index;
          wstrb   = 4'hF;
          @(negedge clk);
          awvalid = 1'b0;
          wvalid  = 1'b0;
        end
        begin
          if (offset < 0) begin
            repeat (-offset) @(negedge clk);
          end
          if (kind == 0) begin
            csr_interrupt[0] = 1;
            @(negedge clk);
            csr_interrupt[0] = 0;
          end else begin
            seq_commits.valid   = 1'b1;
            seq_commits.payload = '{channel_t'(63), 3'b000, '0};
            @(negedge clk);
            seq_commits.valid = 1'b0;
          end
        end
        begin
          repeat (12) begin
            @(posedge clk);
            if (dut.write_fire && dut.issue_address == address
                && (kind == 0 ? dut.globals.irq_set[bit_index] : dut.error_set[bit_index])) begin
              met = 1;
            end
          end
        end
      join
      while (b_queue.size() == 0) @(negedge clk);
      b_queue.delete();
      repeat (4) @(negedge clk);
      axi_read(address, data, response);
      if (met) begin
        coincidences++;
        check_equal($sformatf("bit %0d of 0x%04h after a clear that met a set", bit_index, address),
                    32'(data[bit_index]), 1);
      end
      $display("[%0d] offset %0d, %s: set and clear %s, bit reads %0d", cycle, offset,
               kind == 0 ? "interrupt" : "error", met ? "met" : "apart", data[bit_index]);
    end
  end
  checks++;
  if (coincidences == 0) fail("no clear met a set");
  ready_percent = saved_ready;
endtask

// The single-antenna build ignores PAIR
task automatic test_pair_single();
  int unsigned mark;
  int unsigned words[$];
  int unsigned generation;

  wait_init();
  $display("[%0d] PAIR set on channel 20 of a single-antenna build", cycle);
  start_channel(20);
  start_channel(21);
  page_write(20, PageCorrCtrl, page_model[20][PageCorrCtrl] | (32'd1 << PairBit));
  mark = cfg_log.size();
  abort_log.delete();
  generation = corr_generation[20];
  command(20, CommandCommit, 3'b001);
  wait_settled(20);
  check_equal("no abort", abort_log.size(), 0);
  group_words(3'b001, words);
  expect_copy(mark, 20, !generation[0], 1, words, "master copy");
  check_equal("copy to channel 20 only", cfg_log.size(), mark + 25);
  check_equal("arm without pair", 32'(arm_log[arm_log.size()-1].pair), 0);
  expect_status_bit(21, ChannelSlaveBit, 0, "no slave");
  expect_status_bit(21, ChannelRunningBit, 1, "channel 21 still running");
  command(21, CommandCommit, 3'b001);
  wait_settled(21);
endtask

// Arm timing of one commit against the write response and the copy
task automatic check_arm_timing(int unsigned channel, command_op_e op, group_mask_t groups,
                                bit measure_response, string what);
  int unsigned cfg_mark = cfg_log.size();
  int unsigned arm_mark = arm_log.size();
  int unsigned b_mark = b_rise_cycle.size();
  group_mask_t copied = op == CommandStart ? 3'b111 : groups;
  int unsigned accesses;
  longint unsigned arm_at;
  longint unsigned last_access;

  command(channel, op, groups);
  while (arm_log.size() == arm_mark) @(negedge clk);
  arm_at = arm_cycle[arm_mark];
  accesses = cfg_log.size() - cfg_mark;
  last_access = cfg_cycle[cfg_log.size()-1];
  $display("[%0d] %s: %0d bus accesses, arm %0d cycles after the last one, %0d after the response",
           cycle, what, accesses, arm_at - last_access, arm_at - b_rise_cycle[b_mark]);
  check_equal($sformatf("%s: arm after the last bus access", what), 32'(arm_at - last_access), 2);
  check_equal($sformatf("%s: bus accesses", what), accesses,
              1 + (copied[GroupCorr] ? 24 : 0) + (copied[GroupInteg] ? 16 : 0) + (copied[GroupLoop] ? 16 : 0));
  if (measure_response) begin
    check_equal($sformatf("%s: arm after the write response", what),
                32'(arm_at - b_rise_cycle[b_mark]), 32'(accesses + 3));
  end
  wait_settled(channel);
endtask

task automatic test_arm_timing();
  int unsigned saved_ready = ready_percent;
  int unsigned saved_cfg_ready = cfg_ready_percent;
  group_mask_t masks[7] = '{3'b010, 3'b001, 3'b100, 3'b111, 3'b011, 3'b101, 3'b110};

  wait_init();

  // Measure on an idle copy engine and a ready bus
  $display("[%0d] arm timing with a ready bus", cycle);
  ready_percent = 100;
  cfg_ready_percent = 100;
  repeat (4) @(negedge clk);
  check_arm_timing(5, CommandStart, 3'b111, 1, "start");
  foreach (masks[m]) check_arm_timing(5, CommandCommit, masks[m], 1, $sformatf("commit %03b", masks[m]));
  check_arm_timing(5, CommandStart, 3'b111, 1, "retask");

  // Keep the two cycles after the copy under backpressure
  $display("[%0d] arm timing with a stalling bus", cycle);
  ready_percent = saved_ready;
  cfg_ready_percent = saved_cfg_ready;
  for (int k = 0; k < 14; k++) begin
    check_arm_timing(7, k == 0 ? CommandStart : CommandCommit, masks[k%7], 0,
                     $sformatf("stalled commit %0d", k));
  end
endtask

// Published configuration of one channel: host words from a page snapshot, sequencer words given
task automatic check_published(int unsigned channel, logic [31:0] host[PageWords],
                               logic [SeqWords-1:0][31:0] seq_words, string what);
  for (int unsigned w = 0; w < SeqFirst; w++) check_active_slot(channel, w, host[w], what);
  for (int unsigned k = 0; k < SeqWords; k++) check_active_slot(channel, SeqFirst + k, seq_words[k], what);
endtask

task automatic edit_host_words(int unsigned channel, logic [31:0] tag);
  for (int unsigned w = 0; w < SeqFirst; w++) begin
    logic [31:0] value = tag | 32'(w);
    if (w == PageCorrCtrl) value[PairBit] = 1'b0;
    page_write(channel, w, value);
  end
endtask

task automatic wait_accesses(int unsigned channel, int unsigned mark, int unsigned count);
  forever begin
    int unsigned seen = 0;
    for (int unsigned i = mark; i < cfg_log.size(); i++) if (cfg_log[i].channel == channel_t'(channel)) seen++;
    if (seen >= count) break;
    @(negedge clk);
  end
endtask

task automatic test_abort_slot();
  int unsigned channel = 17;
  logic [31:0] published[PageWords];
  logic [SeqWords-1:0][31:0] seq_published;
  logic [SeqWords-1:0][31:0] seq_cancelled;
  int unsigned mark;
  int unsigned generation;
  int unsigned checked;

  wait_init();

  // Publish a full configuration with sequencer words
  $display("[%0d] publishing a configuration on channel %0d", cycle, channel);
  edit_host_words(channel, 32'hA100_0000);
  start_channel(channel);
  for (int k = 0; k < SeqWords; k++) seq_published[k] = 32'h5100_0000 | 32'(k);
  seq_published[0] = 32'(StageTrack);
  seq_commit(channel, 3'b000, seq_published);
  wait_settled(channel);
  published = page_model[channel];
  check_published(channel, published, seq_published, "published");

  // Abort in the middle of a copy of all three groups
  $display("[%0d] abort in the middle of a copy", cycle);
  edit_host_words(channel, 32'hB200_0000);
  mark = cfg_log.size();
  command(channel, CommandCommit, 3'b111);
  wait_accesses(channel, mark, 20);
  command(channel, CommandAbort, 3'b000);
  wait_settled(channel);
  expect_status_bit(channel, ChannelRunningBit, 0, "stopped by the abort");
  check_published(channel, published, seq_published, "after an abort in mid-copy");
  start_channel(channel);
  published = page_model[channel];
  check_published(channel, published, seq_published, "start after an abort in mid-copy");

  // Abort just after a copy that waits for the NH20 boundary
  $display("[%0d] abort just after a copy", cycle);
  edit_host_words(channel, 32'hC300_0000);
  mark = arm_log.size();
  generation = corr_generation[channel];
  command(channel, CommandCommit, 3'b010);
  while (arm_log.size() == mark) @(negedge clk);
  command(channel, CommandAbort, 3'b000);
  wait_settled(channel);
  if (corr_generation[channel] == (generation + 1) % 256) begin
    check_published(channel, published, seq_published, "after an abort just after a copy");
  end else begin
    $display("[%0d] the held commit switched before the abort", cycle);
    for (int unsigned w = GroupIntegFirst; w <= GroupIntegLast; w++) published[w] = page_model[channel][w];
    check_published(channel, published, seq_published, "after a switch and an abort");
  end
  start_channel(channel);
  published = page_model[channel];
  check_published(channel, published, seq_published, "start after an abort just after a copy");

  // Abort while a sequencer commit is being copied
  $display("[%0d] abort during a sequencer copy", cycle);
  for (int k = 0; k < SeqWords; k++) seq_cancelled[k] = 32'h5200_0000 | 32'(k);
  mark = cfg_log.size();
  seq_commit(channel, 3'b000, seq_cancelled);
  wait_accesses(channel, mark, 3);
  command(channel, CommandAbort, 3'b000);
  wait_settled(channel);
  check_published(channel, published, seq_published, "after an abort of a sequencer copy");
  start_channel(channel);
  check_published(channel, published, seq_published, "start after an abort of a sequencer copy");

  // Abort an idle channel whose start is copied but has not begun
  $display("[%0d] abort before the start sample", cycle);
  command(channel, CommandAbort, 3'b000);
  wait_settled(channel);
  edit_host_words(channel, 32'hD400_0000);
  mark = arm_log.size();
  generation = corr_generation[channel];
  command(channel, CommandStart, 3'b111);
  while (arm_log.size() == mark) @(negedge clk);
  command(channel, CommandAbort, 3'b000);
  wait_settled(channel);
  if (corr_generation[channel] != (generation + 1) % 256) begin
    $display("[%0d] the start began before the abort", cycle);
    published = page_model[channel];
  end
  check_published(channel, published, seq_published, "after an abort before the start");
  start_channel(channel);
  check_published(channel, page_model[channel], seq_published, "start after an abort before the start");

  checked = restore_checks;
  $display("[%0d] %0d aborts checked against the slot they stopped on", cycle, checked);
  check_equal("aborts checked", 32'(checked != 0), 1);
endtask

// Send a command without waiting for its write response
task automatic command_posted(int unsigned channel, command_op_e op);
  fork
    drive_aw(RegCommand, 0);
    drive_w(command_word(channel, op, 3'b000), 4'hF, 0);
  join
endtask

// Aborts of running channels a few cycles apart, and aborts while another channel's restore is on
// the bus, each timed against the abort limit and checked for exactly one restore
task automatic test_abort_burst();
  localparam int unsigned AbortLimitCycles = 4092;
  int unsigned burst[$] = '{2, 3, 9, 20, 21, 30, 47};
  int unsigned during_restore[$] = '{40, 42};
  int unsigned aborted[$];
  longint unsigned sent[NumChannels];
  longint unsigned ended[NumChannels];
  int unsigned abort_mark;
  int unsigned cfg_mark;
  int unsigned restore_mark;
  int unsigned restores;
  int unsigned responses;
  longint unsigned started;
  longint unsigned slowest = 0;
  logic [31:0] status;

  wait_init();

  // Start every channel that will be aborted
  foreach (burst[k]) start_channel(burst[k]);
  start_channel(41);
  foreach (during_restore[k]) start_channel(during_restore[k]);
  $display("[%0d] %0d channels running", cycle, burst.size() + during_restore.size() + 1);

  abort_mark = abort_log.size();
  cfg_mark = cfg_log.size();
  restore_mark = restore_checks;
  foreach (ended[c]) ended[c] = 0;

  // Post the aborts as fast as the host port takes them, with up to four idle cycles between
  responses = b_queue.size();
  foreach (burst[k]) begin
    sent[burst[k]] = cycle;
    command_posted(burst[k], CommandAbort);
    aborted.push_back(burst[k]);
    repeat ($urandom_range(0, 4)) @(negedge clk);
  end
  $display("[%0d] %0d aborts posted in %0d cycles", cycle, burst.size(), cycle - sent[burst[0]]);

  // Abort channel 41, then two more while its restore copy is on the bus
  sent[41] = cycle;
  command_posted(41, CommandAbort);
  aborted.push_back(41);
  started = cycle;
  while (!(dut.copy.active && dut.copy.restore_copy && dut.copy.channel == channel_t'(41))) begin
    if (cycle - started > AbortLimitCycles) begin
      fail("restore of channel 41 never began");
      break;
    end
    @(negedge clk);
  end
  $display("[%0d] restore of channel 41 in progress, aborting channels %p", cycle, during_restore);
  foreach (during_restore[k]) begin
    sent[during_restore[k]] = cycle;
    command_posted(during_restore[k], CommandAbort);
    aborted.push_back(during_restore[k]);
  end

  // Collect the write responses
  started = cycle;
  while (b_queue.size() < responses + aborted.size() && cycle - started < 1000) @(negedge clk);
  check_equal("abort write responses", b_queue.size() - responses, aborted.size());
  while (b_queue.size() > responses) check_equal("abort write response", 32'(b_queue.pop_front()), 32'(Okay));

  // Time every abort to its end
  started = cycle;
  forever begin
    bit pending = 0;
    foreach (aborted[k]) begin
      if (ended[aborted[k]] == 0 && !dut.aborting[aborted[k]]) ended[aborted[k]] = cycle;
      if (ended[aborted[k]] == 0) pending = 1;
    end
    if (!pending || cycle - started > 2 * AbortLimitCycles) break;
    @(negedge clk);
  end
  foreach (aborted[k]) begin
    int unsigned c = aborted[k];
    if (ended[c] == 0) begin
      fail($sformatf("channel %0d: abort never ended", c));
    end else begin
      checks++;
      if (ended[c] - sent[c] > slowest) slowest = ended[c] - sent[c];
      if (ended[c] - sent[c] > AbortLimitCycles)
        fail($sformatf("channel %0d: abort took %0d cycles", c, ended[c] - sent[c]));
    end
  end

  // One abort sent and one restore copy for each channel
  foreach (aborted[k]) begin
    int unsigned c = aborted[k];
    int unsigned abort_count = 0;
    restores = 0;
    for (int i = abort_mark; i < abort_log.size(); i++) if (abort_log[i] == channel_t'(c)) abort_count++;
    for (int i = cfg_mark; i < cfg_log.size(); i++)
      if (cfg_log[i].op == CfgCopy && cfg_log[i].channel == channel_t'(c)) restores++;
    check_equal($sformatf("aborts sent for channel %0d", c), abort_count, 1);
    check_equal($sformatf("restore copies of channel %0d", c), restores, 1);
    read_status(c, status);
    check_equal($sformatf("channel %0d status flags after the abort", c),
                32'({status[ChannelAbortBit], status[ChannelRunningBit], status[ChannelCommitBit]}), 0);
    check_equal($sformatf("channel %0d generation after the abort", c),
                32'(status[ChannelGenerationLsb+:8]), corr_generation[c]);
    check_equal($sformatf("channel %0d task after the abort", c), 32'(status[ChannelTaskLsb+:8]),
                corr_task[c]);
  end
  check_equal("restored slots checked", restore_checks - restore_mark, aborted.size());
  $display("[%0d] %0d aborts ended, slowest %0d cycles", cycle, aborted.size(), slowest);
endtask


task automatic run_test(string name);
  case (name)
    "reset": test_reset();
    "axi": test_axi(3000);
    "commit": test_commit();
    "abort": test_abort();
    "pair": test_pair();
    "stress": test_stress(1500);
    "stress_reset": test_stress(1200, 600);
    "meet": test_meet();
    "pair_single": test_pair_single();
    "window_timeout": test_window_timeout();
    "fair": test_fair();
    "arm_timing": test_arm_timing();
    "abort_slot": test_abort_slot();
    "abort_burst": test_abort_burst();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
