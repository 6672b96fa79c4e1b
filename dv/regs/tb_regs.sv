// Register file testbench

module tb_regs
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter int unsigned NumAntennas = 2
);

  localparam int unsigned NumChannels = 48;
  localparam int unsigned NumSlices = 12;
  localparam int unsigned FftLog2 = 15;
  localparam int unsigned NumUnits = 5;
  localparam int unsigned NumWindows = 10;
  localparam int unsigned BoundaryPeriod = 24;
  localparam int unsigned InitCycles = NumChannels * PageWords;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] Slverr = 2'b10;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  string test_name;
  int unsigned ready_percent = 70;
  int unsigned cfg_ready_percent = 70;
  int unsigned max_delay = 3;
  bit unit_stalls = 0;
  longint unsigned watchdog = 2_000_000;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;
  always_comb chp_ram_check_pkg::hardware_reset = rst;

  // Interfaces
  chp_cfg_if cfg ();
  chp_cfg_if corr_cfg ();
  chp_cfg_if idu_cfg ();
  chp_cfg_if loop_cfg ();
  chp_commit_if commit ();
  chp_unit_ctrl_if ctrl[NumUnits] ();
  chp_stream_if #(.payload_t(seq_commit_t)) seq_commits ();
  chp_csr_if csr[NumWindows] ();

  logic awvalid = 1'b0;
  logic awready;
  logic [15:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [15:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic [9:0] nh10;
  logic [19:0] nh20;
  logic [6:0] viterbi_g1;
  logic [6:0] viterbi_g2;
  logic irq;

  chp_regs #(
      .NumChannels(NumChannels),
      .NumAntennas(NumAntennas),
      .NumSlices(NumSlices),
      .FftLog2(FftLog2)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .cfg(cfg),
      .commit(commit),
      .idu_ctrl(ctrl[0]),
      .loop_ctrl(ctrl[1]),
      .dma_ctrl(ctrl[2]),
      .seq_ctrl(ctrl[3]),
      .fec_ctrl(ctrl[4]),
      .seq_commits(seq_commits),
      .fe_csr(csr[0]),
      .timebase_csr(csr[1]),
      .corr_csr(csr[2]),
      .idu_csr(csr[3]),
      .loop_csr(csr[4]),
      .dma_csr(csr[5]),
      .fec_csr(csr[6]),
      .acq_csr(csr[7]),
      .snapshot_csr(csr[8]),
      .seq_csr(csr[9]),
      .nh10(nh10),
      .nh20(nh20),
      .viterbi_g1(viterbi_g1),
      .viterbi_g2(viterbi_g2),
      .irq(irq)
  );

  // Keep the tasks and functions in a class, because Verilator inlines a module task into every
  // caller, which turned the whole testbench into one coroutine that took most of the build
  typedef class regs_bench;
  regs_bench bench = new;

  // Random response backpressure and response capture
  logic [ 1:0] b_queue[$];
  logic [33:0] r_queue[$];

  always @(negedge clk) begin
    bready <= $urandom_range(99) < ready_percent;
    rready <= $urandom_range(99) < ready_percent;
    #1;
    if (rst) begin
      b_queue.delete();
      r_queue.delete();
    end else begin
      if (bvalid && bready) b_queue.push_back(bresp);
      if (rvalid && rready) r_queue.push_back({rresp, rdata});
    end
  end

  // Host view of the shadow pages
  logic [31:0] page_model[NumChannels][PageWords];

  // Unit register windows: answer after a few cycles, SLVERR at word 0xFF. A hung window keeps its
  // request and answers it once released.
  logic [7:0] csr_address[NumWindows];
  logic [31:0] csr_data[NumWindows];
  logic [3:0] csr_strobe[NumWindows];
  logic csr_was_write[NumWindows];
  int unsigned csr_requests[NumWindows];
  bit csr_interrupt[NumWindows];
  bit csr_hang[NumWindows];

  for (genvar u = 0; u < NumWindows; u++) begin : g_window
    int countdown = -1;
    bit held = 0;
    always @(posedge clk) begin
      csr[u].response  <= 1'b0;
      csr[u].interrupt <= csr_interrupt[u];
      if (rst) begin
        countdown = -1;
        held = 0;
        csr[u].error <= 1'b0;
        csr[u].read_data <= '0;
      end else begin
        if (held && !csr_hang[u]) begin
          held = 0;
          countdown = 0;
        end
        if (csr[u].request) begin
          if (csr_hang[u]) held = 1;
          else countdown = $urandom_range(1, 4);
          csr_address[u] <= csr[u].address;
          csr_data[u] <= csr[u].write_data;
          csr_strobe[u] <= csr[u].write_strobe;
          csr_was_write[u] <= csr[u].write;
          csr_requests[u] <= csr_requests[u] + 1;
        end
        if (countdown == 0) begin
          csr[u].response <= 1'b1;
          csr[u].error <= csr_address[u] == 8'hFF;
          csr[u].read_data <= csr_was_write[u] ? 32'h0 : {8'(u), 16'h5A00, csr_address[u]};
        end
        if (countdown >= 0) countdown--;
      end
    end
  end

  // Downstream units: done and abort acknowledgement after a random delay
  int unsigned unit_switches[NumUnits];
  int unsigned unit_aborts[NumUnits];
  bit hold_done[NumUnits];

  for (genvar u = 0; u < NumUnits; u++) begin : g_unit
    channel_t done_queue[$];
    longint unsigned done_due[$];
    channel_t ack_queue[$];
    longint unsigned ack_due[$];
    always @(posedge clk) begin
      ctrl[u].done_valid <= 1'b0;
      ctrl[u].abort_ack_valid <= 1'b0;
      if (rst) begin
        done_queue.delete();
        done_due.delete();
        ack_queue.delete();
        ack_due.delete();
      end else begin
        if (ctrl[u].switch_valid) begin
          done_queue.push_back(ctrl[u].switch_event.channel);
          done_due.push_back(cycle + $urandom_range(1, 12));
          unit_switches[u]++;
        end
        if (ctrl[u].abort_valid) begin
          ack_queue.push_back(ctrl[u].abort_channel);
          ack_due.push_back(cycle + $urandom_range(1, 12));
          unit_aborts[u]++;
        end
        foreach (done_queue[i]) begin
          if (done_due[i] <= cycle && !hold_done[u]) begin
            ctrl[u].done_valid   <= 1'b1;
            ctrl[u].done_channel <= done_queue[i];
            done_queue.delete(i);
            done_due.delete(i);
            break;
          end
        end
        foreach (ack_queue[i]) begin
          if (ack_due[i] <= cycle) begin
            ctrl[u].abort_ack_valid   <= 1'b1;
            ctrl[u].abort_ack_channel <= ack_queue[i];
            ack_queue.delete(i);
            ack_due.delete(i);
            break;
          end
        end
      end
    end

    // Check that no abort ends while this unit still owes its acknowledgement
    logic [NumChannels-1:0] aborting_q;

    always @(posedge clk) begin
      aborting_q <= rst ? '0 : dut.aborting;
      if (!rst) begin
        foreach (ack_queue[i]) begin
          if (aborting_q[ack_queue[i]] && !dut.aborting[ack_queue[i]]) begin
            bench.fail($sformatf("channel %0d: abort ended before unit %0d acknowledged it", ack_queue[i], u));
          end
        end
      end
    end
  end

  // Correlator stand-in: two slots per channel, dump boundaries, starts and aborts
  logic [31:0] slots[NumChannels][2][PageWords];
  int unsigned corr_generation[NumChannels];
  int unsigned corr_task[NumChannels];
  bit corr_running[NumChannels];
  bit corr_armed[NumChannels];
  arm_t corr_arm[NumChannels];
  int corr_start_countdown[NumChannels];
  int corr_abort_countdown[NumChannels];
  int unsigned corr_epoch[NumChannels];
  bit refuse_next_start[NumChannels];
  bit retask_stops[NumChannels];
  cfg_access_t cfg_log[$];
  arm_t arm_log[$];
  longint unsigned arm_cycle[$];
  channel_t abort_log[$];
  longint unsigned abort_cycle[$];
  longint unsigned cfg_cycle[$];
  switch_t switch_queue[$];
  logic [31:0] stop_slot[NumChannels][PageWords];
  bit stop_is_slave[NumChannels];
  int unsigned restore_checks = 0;
  switch_t abort_done_queue[$];
  channel_t refuse_queue[$];

  // Split the configuration bus to the three units as the core does
  chp_regs_cfg_split cfg_split (
      .bus (cfg),
      .corr(corr_cfg),
      .idu (idu_cfg),
      .loop(loop_cfg)
  );

  // Stall the units. By default only the correlator stalls, at random. With +unit_stalls each unit
  // stalls the way its design does: the correlator for one cycle after each copy it takes, the loop
  // engine for its 20-word slot copy, which its jobs hold up while any channel runs, and the
  // integration unit in random dump lookups.
  logic corr_took_copy = 1'b0;
  logic loop_took_copy = 1'b0;
  int unsigned loop_busy = 0;

  always @(posedge clk) begin
    corr_took_copy <= corr_cfg.valid && corr_cfg.ready && corr_cfg.access.op == CfgCopy;
    loop_took_copy <= loop_cfg.valid && loop_cfg.ready && loop_cfg.access.op == CfgCopy;
  end

  always @(negedge clk) begin
    if (unit_stalls) begin
      if (loop_took_copy) loop_busy = 21;
      else if (loop_busy > 0 && !(dut.running != '0 && $urandom_range(3) == 0)) loop_busy--;
      corr_cfg.ready <= !corr_took_copy;
      idu_cfg.ready  <= $urandom_range(7) != 0;
      loop_cfg.ready <= loop_busy == 0;
    end else begin
      corr_cfg.ready <= $urandom_range(99) < cfg_ready_percent;
      idu_cfg.ready  <= 1'b1;
      loop_cfg.ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    commit.switch_valid <= 1'b0;
    commit.abort_done_valid <= 1'b0;
    commit.refuse_valid <= 1'b0;
    if (rst) begin
      switch_queue.delete();
      abort_done_queue.delete();
      refuse_queue.delete();
      for (int c = 0; c < NumChannels; c++) begin
        corr_generation[c] = 0;
        corr_task[c] = 0;
        corr_running[c] = 0;
        corr_armed[c] = 0;
        corr_start_countdown[c] = -1;
        corr_abort_countdown[c] = -1;
        corr_epoch[c] = 0;
      end
    end else begin
      // Apply configuration accesses and guard the active slot of a running channel
      if (cfg.valid && cfg.ready) begin
        automatic cfg_access_t a = cfg.access;
        cfg_log.push_back(a);
        cfg_cycle.push_back(cycle);
        if (corr_running[a.channel] && a.slot == corr_generation[a.channel][0]) begin
          bench.fail($sformatf("configuration access to the active slot of running channel %0d", a.channel
               ));
        end
        if (a.op == CfgCopy) begin
          slots[a.channel][a.slot] = slots[a.channel][!a.slot];
        end else begin
          slots[a.channel][a.slot][a.word] = a.data;
        end
      end

      // Take arms
      if (commit.arm_valid) begin
        automatic arm_t a = commit.arm;
        arm_log.push_back(a);
        arm_cycle.push_back(cycle);
        if (corr_armed[a.channel] || corr_start_countdown[a.channel] >= 0) begin
          bench.fail($sformatf("channel %0d armed twice", a.channel));
        end
        if (a.kind == ArmStart) begin
          if (refuse_next_start[a.channel]) begin
            refuse_next_start[a.channel] = 0;
            refuse_queue.push_back(a.channel);
          end else begin
            corr_start_countdown[a.channel] = $urandom_range(5, 40);
          end
        end else begin
          corr_armed[a.channel] = 1;
          corr_arm[a.channel]   = a;
        end
      end

      // Take aborts
      if (commit.abort_valid) begin
        abort_log.push_back(commit.abort_channel);
        abort_cycle.push_back(cycle);
        corr_abort_countdown[commit.abort_channel] = $urandom_range(10, 30);
      end

      for (int c = 0; c < NumChannels; c++) begin
        // Start at the start sample
        if (corr_start_countdown[c] == 0) begin
          corr_generation[c] = (corr_generation[c] + 1) % 256;
          corr_task[c] = (corr_task[c] + 1) % 256;
          corr_running[c] = 1;
          switch_queue.push_back('{channel_t'(c), generation_t'(corr_generation[c]),
                                 task_num_t'(corr_task[c]), 1'b1});
        end
        if (corr_start_countdown[c] >= 0) corr_start_countdown[c]--;

        // Switch at a dump boundary, held to an NH20 boundary when asked
        if (corr_running[c] && (cycle + longint'(c) * 5) % BoundaryPeriod == 0) begin
          if (corr_armed[c] && (!corr_arm[c].nh20_hold || corr_epoch[c] % 20 == 19)) begin
            corr_armed[c] = 0;
            corr_generation[c] = (corr_generation[c] + 1) % 256;
            if (corr_arm[c].kind == ArmRetask) corr_task[c] = (corr_task[c] + 1) % 256;
            if (corr_arm[c].kind == ArmRetask && retask_stops[c]) corr_running[c] = 0;
            switch_queue.push_back('{channel_t'(c), generation_t'(corr_generation[c]),
                                   task_num_t'(corr_task[c]),
                                   corr_arm[c].kind == ArmRetask && !retask_stops[c]});
          end
          corr_epoch[c]++;
        end

        // Abort at the next tick, keeping the slot the channel stops on
        if (corr_abort_countdown[c] == 0) begin
          stop_slot[c] = slots[c][corr_generation[c]%2];
          stop_is_slave[c] = dut.slave[c];
          corr_armed[c] = 0;
          corr_start_countdown[c] = -1;
          corr_running[c] = 0;
          corr_generation[c] = (corr_generation[c] + 1) % 256;
          corr_task[c] = (corr_task[c] + 1) % 256;
          abort_done_queue.push_back('{channel_t'(c), generation_t'(corr_generation[c]),
                                     task_num_t'(corr_task[c]), 1'b0});
        end
        if (corr_abort_countdown[c] >= 0) corr_abort_countdown[c]--;
      end

      // Report one event of each kind per cycle
      if (switch_queue.size() != 0) begin
        commit.switch_valid <= 1'b1;
        commit.switch_event <= switch_queue.pop_front();
      end
      if (abort_done_queue.size() != 0) begin
        commit.abort_done_valid <= 1'b1;
        commit.abort_done <= abort_done_queue.pop_front();
      end
      if (refuse_queue.size() != 0) begin
        commit.refuse_valid   <= 1'b1;
        commit.refuse_channel <= refuse_queue.pop_front();
      end
    end
  end

  // Cycles in which a write response first goes valid
  longint unsigned b_rise_cycle[$];
  logic b_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      b_seen <= 1'b0;
    end else begin
      b_seen <= bvalid && !bready;
      if (bvalid && !b_seen) b_rise_cycle.push_back(cycle);
    end
  end

  // Check that the slot an abort leaves active holds the configuration the channel stopped on
  logic [NumChannels-1:0] aborting_before = '0;

  always @(posedge clk) begin
    aborting_before <= rst ? '0 : dut.aborting;
    if (!rst) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (aborting_before[c] && !dut.aborting[c] && !stop_is_slave[c]) begin
          checks++;
          restore_checks++;
          for (int w = 0; w < PageWords; w++) begin
            if (slots[c][corr_generation[c]%2][w] !== stop_slot[c][w]) begin
              bench.fail($sformatf("channel %0d: word %0d of the slot left active by the abort is 0x%08h, stopped on 0x%08h",
                             c, w, slots[c][corr_generation[c]%2][w], stop_slot[c][w]));
              break;
            end
          end
        end
      end
    end
  end

  class regs_bench;

  // Report helpers
  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic void check_equal(string what, logic [31:0] seen, logic [31:0] expected);
    checks++;
    if (seen !== expected)
      fail($sformatf("%s: seen 0x%08h, expected 0x%08h", what, seen, expected));
  endfunction

  // Host channels, each driven at the falling edge and taken at the next rising edge
  task automatic drive_aw(logic [15:0] address, int unsigned delay);
    repeat (delay) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    forever begin
      #1;
      if (rst) break;
      if (awready) begin
        @(posedge clk);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strobe, int unsigned delay);
    repeat (delay) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strobe;
    forever begin
      #1;
      if (rst) break;
      if (wready) begin
        @(posedge clk);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic drive_ar(logic [15:0] address, int unsigned delay);
    repeat (delay) @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    forever begin
      #1;
      if (rst) break;
      if (arready) begin
        @(posedge clk);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic axi_write(logic [15:0] address, logic [31:0] data, output logic [1:0] response,
                           input logic [3:0] strobe = 4'hF);
    fork
      drive_aw(address, $urandom_range(max_delay));
      drive_w(data, strobe, $urandom_range(max_delay));
    join
    response = 2'bxx;
    while (b_queue.size() == 0 && !rst) @(negedge clk);
    #2;
    if (b_queue.size() != 0) response = b_queue.pop_front();
  endtask

  task automatic axi_read(logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    drive_ar(address, $urandom_range(max_delay));
    data = 'x;
    response = 2'bxx;
    while (r_queue.size() == 0 && !rst) @(negedge clk);
    #2;
    if (r_queue.size() != 0) {response, data} = r_queue.pop_front();
  endtask

  task automatic write_ok(logic [15:0] address, logic [31:0] data);
    logic [1:0] response;
    axi_write(address, data, response);
    check_equal($sformatf("write response at 0x%04h", address), 32'(response), 32'(Okay));
  endtask

  task automatic write_expect(logic [15:0] address, logic [31:0] data, logic [1:0] expected);
    logic [1:0] response;
    axi_write(address, data, response);
    check_equal($sformatf("write response at 0x%04h", address), 32'(response), 32'(expected));
  endtask

  task automatic read_check(logic [15:0] address, logic [31:0] expected,
                            logic [1:0] expected_response = Okay);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    check_equal($sformatf("read response at 0x%04h", address), 32'(response),
                32'(expected_response));
    if (expected_response == Okay)
      check_equal($sformatf("read data at 0x%04h", address), data, expected);
  endtask

  function automatic logic [15:0] page_address(int unsigned channel, int unsigned word);
    return PageBase + 16'(channel * PageBytes + word * 4);
  endfunction

  function automatic logic [15:0] status_address(int unsigned channel);
    return RegChannelStatusBase + 16'(channel * 4);
  endfunction

  function automatic void reset_page_model();
    for (int unsigned c = 0; c < NumChannels; c++) begin
      for (int unsigned w = 0; w < PageWords; w++)
      page_model[c][w] = page_reset_value(page_word_t'(w));
    end
  endfunction

  task automatic page_write(int unsigned channel, int unsigned word, logic [31:0] data);
    write_ok(page_address(channel, word), data);
    page_model[channel][word] = data;
  endtask

  // Sequencer port
  task automatic seq_commit(int unsigned channel, group_mask_t groups,
                            logic [SeqWords-1:0][31:0] words);
    @(negedge clk);
    seq_commits.valid   = 1'b1;
    seq_commits.payload = '{channel_t'(channel), groups, words};
    forever begin
      #1;
      if (seq_commits.ready) begin
        @(posedge clk);
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    seq_commits.valid = 1'b0;

    // Wait until the buffer has stored the words in the page
    forever begin
      #1;
      if (seq_commits.ready) break;
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // Command helpers
  function automatic logic [31:0] command_word(int unsigned channel, command_op_e op,
                                               group_mask_t groups);
    return (32'(groups) << CommandGroupLsb) | (32'(op) << CommandOpLsb) | (32'(channel) << CommandChannelLsb);
  endfunction

  task automatic command(int unsigned channel, command_op_e op, group_mask_t groups,
                         logic [1:0] expected = Okay);
    write_expect(RegCommand, command_word(channel, op, groups), expected);
  endtask

  task automatic read_status(int unsigned channel, output logic [31:0] status);
    logic [1:0] response;
    axi_read(status_address(channel), status, response);
  endtask

  // Wait until the channel has no commit, queue or abort left
  task automatic wait_settled(int unsigned channel, int unsigned limit = 20000);
    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      read_status(channel, status);
      if (!status[ChannelCommitBit] && !status[ChannelHostQueuedBit] && !status[ChannelSeqQueuedBit]
          && !status[ChannelAbortBit])
        break;
      if (cycle - start > limit) begin
        fail($sformatf("channel %0d did not settle, status 0x%08h", channel, status));
        break;
      end
    end
  endtask

  task automatic wait_unlocked(int unsigned channel);
    logic [31:0] status;
    longint unsigned start = cycle;
    forever begin
      read_status(channel, status);
      if (!status[ChannelLockedBit]) break;
      if (cycle - start > 20000) begin
        fail($sformatf("channel %0d stays locked", channel));
        break;
      end
    end
  endtask

  task automatic expect_status_bit(int unsigned channel, int unsigned bit_index, bit expected,
                                   string what);
    logic [31:0] status;
    read_status(channel, status);
    check_equal($sformatf("channel %0d %s", channel, what), 32'(status[bit_index]), 32'(expected));
  endtask

  task automatic check_active_slot(int unsigned channel, int unsigned word, logic [31:0] expected,
                                   string what);
    check_equal($sformatf("channel %0d active slot word %0d (%s)", channel, word, what),
                slots[channel][corr_generation[channel]%2][word], expected);
  endtask

  task automatic start_channel(int unsigned channel);
    command(channel, CommandStart, 3'b111);
    wait_settled(channel);
    expect_status_bit(channel, ChannelRunningBit, 1, "running after start");
  endtask

  task automatic clear_errors();
    write_ok(RegError, '1);
    write_ok(RegIrqStatus, '1);
  endtask

  task automatic expect_error(int unsigned bit_index, string what);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(RegError, data, response);
    check_equal($sformatf("error bit %s", what), 32'(data[bit_index]), 32'd1);
    write_ok(RegError, 32'd1 << bit_index);
  endtask

  // Reset, then wait for the pages to be initialized
  task automatic hardware_reset(int unsigned cycles);
    @(negedge clk);
    rst = 1'b1;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    seq_commits.valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    reset_page_model();
  endtask

  task automatic wait_init();
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(RegStatus, data, response);
    check_equal("status after initialization", data, 32'(1 << StatusInitDone));
  endtask

  // Tests
  `include "tb_regs_tests.svh"

  endclass

  initial begin
    for (int u = 0; u < NumWindows; u++) begin
      csr_interrupt[u] = 0;
      csr_requests[u]  = 0;
      csr_hang[u] = 0;
    end
    for (int c = 0; c < NumChannels; c++) refuse_next_start[c] = 0;
    for (int c = 0; c < NumChannels; c++) retask_stops[c] = 0;
    for (int u = 0; u < NumUnits; u++) hold_done[u] = 0;
    for (int c = 0; c < NumChannels; c++) begin
      for (int s = 0; s < 2; s++) begin
        for (int w = 0; w < PageWords; w++) slots[c][s][w] = 32'hDEAD_0000 | 32'(w);
      end
    end
    seq_commits.valid   = 1'b0;
    seq_commits.payload = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset";
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("cfg_ready_percent=%d", cfg_ready_percent));
    void'($value$plusargs("max_delay=%d", max_delay));
    unit_stalls = $test$plusargs("unit_stalls");
    $display("tb_regs: test %s, ready %0d%%, configuration bus ready %0d%%%s", test_name,
             ready_percent, cfg_ready_percent, unit_stalls ? ", unit stalls" : "");
    bench.hardware_reset($urandom_range(2, 9));
    bench.run_test(test_name);
    repeat (20) @(negedge clk);
    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_regs: %0d errors", errors);
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("[%0d] ERROR cycle watchdog expired", cycle);
      $display("TEST FAILED");
      $fatal(1, "tb_regs: watchdog");
    end
  end

endmodule
