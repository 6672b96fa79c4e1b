// Sample-path and configuration top-level tests

package chp_top_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;
  import ref_config_pkg::*;
  import ref_sample_pkg::*;

  localparam logic [15:0] FeStatus = WindowFe + 16'h020;
  localparam logic [15:0] FeOverruns = WindowFe + 16'h028;
  localparam logic [15:0] FeMismatches = WindowFe + 16'h02C;
  localparam logic [15:0] CorrChannelCounters = WindowCorr + 16'h200;
  localparam logic [15:0] TbControl = WindowTimebase + 16'h000;
  localparam logic [15:0] TbEpochPeriod = WindowTimebase + 16'h004;
  localparam int unsigned EpochEnableBit = 0;
  localparam logic [15:0] CorrStatus = WindowCorr + 16'h004;
  localparam longint CommitClearCycles = 1_000;
  localparam int ShortCode = 64;

  // Register accesses checked against the register model
  class regs_checker;
    chp_env env;
    ref_config_regs model;
    int checked;

    function new(chp_env env);
      this.env = env;
      model = new(env.num_channels, env.num_antennas);
    endfunction

    task automatic read(logic [15:0] address, input bit immediate = 0);
      logic [31:0] data;
      logic [1:0] response;
      logic [31:0] expected;
      logic [1:0] expected_response;
      bit exact;

      env.host.read(address, data, response, immediate);
      if (env.host.last_lost) return;
      model.expect_read(address, expected_response, expected, exact);
      if (!exact) return;
      checked++;
      if (response != expected_response || (response == RespOkay && data != expected)) begin
        chp_report::error("regs", $sformatf("read 0x%04h: got 0x%08h resp %0d, expected 0x%08h resp %0d",
                                            address, data, response, expected, expected_response));
      end
    endtask

    task automatic write(logic [15:0] address, logic [31:0] data, input logic [3:0] strobe = 4'hF,
                         input bit immediate = 0);
      logic [1:0] response;
      logic [1:0] expected_response;
      bit exact;

      env.host.write(address, data, response, strobe, immediate);
      if (env.host.last_lost) return;
      model.expect_write(address, data, strobe, expected_response, exact);
      if (!exact) return;
      checked++;
      if (response != expected_response) begin
        chp_report::error("regs", $sformatf("write 0x%08h strobe %b to 0x%04h: resp %0d, expected %0d", data,
                                            strobe, address, response, expected_response));
      end
    endtask

    task automatic check_globals();
      foreach (global_addresses[a]) read(global_addresses[a]);
    endtask

    task automatic check_channel_status();
      for (int c = 0; c < env.num_channels; c++) read(RegChannelStatusBase + 16'(4 * c));
    endtask

    task automatic check_pages(int first_channel, int last_channel);
      for (int c = first_channel; c <= last_channel; c++) begin
        for (int w = 0; w < PageWords; w++) read(chp_host::page_address(c, w));
      end
    endtask

    // Compare the interrupt output with the register file's own cause, masking off other units
    task automatic check_irq();
      logic [1:0] response;
      env.host.write(RegIrqEnable, 32'd1 << IrqRegs, response);
      model.irq_enable = 32'd1 << IrqRegs;
      env.cycles(3);
      if (env.control.irq !== model.irq()) begin
        chp_report::error("regs", $sformatf("irq %b, expected %b with IrqRegs %b", env.control.irq, model.irq(),
                                            model.irq_status[IrqRegs]));
      end
    endtask

    static logic [15:0] global_addresses[] = '{
      RegId, RegVersion, RegBuild, RegControl, RegStatus, RegError, RegIrqStatus, RegIrqEnable, RegCommand,
      RegNh10, RegNh20, RegViterbi
    };
  endclass

  // Addresses that the register map leaves unmapped
  function automatic logic [15:0] unmapped_address(int num_channels);
    logic [15:0] gaps[] = '{16'h000C, 16'h001C, 16'h0028, 16'h002C, 16'h0034, 16'h0038, 16'h003C};
    case (chp_random::range(0, 5))
      5: return gaps[chp_random::range(0, gaps.size() - 1)];
      0: return 16'h004C + 16'(4 * chp_random::range(0, 45));
      1: return RegChannelStatusBase + 16'(4 * chp_random::range(num_channels, 63));
      2: return 16'h0200 + 16'(4 * chp_random::range(0, 895));
      3: return WindowSeq + 16'(WindowBytes) + 16'(4 * chp_random::range(0, 511));
      default: return PageBase + 16'(PageBytes * num_channels) + 16'(4 * chp_random::range(0, 4095));
    endcase
  endfunction

  // Register reset values and an access in the first cycle after reset
  task automatic test_regs_reset(chp_env env);
    regs_checker regs = new(env);

    chp_report::info("test", "first-cycle read of RegId after reset");
    regs.read(RegId, 1);
    env.wait_init_done();
    chp_report::info("test", "global registers and channel status");
    regs.check_globals();
    regs.check_channel_status();
    chp_report::info("test", $sformatf("pages of %0d channels", env.num_channels));
    for (int c = 0; c < env.num_channels; c += 8) begin
      regs.check_pages(c, c + 7 < env.num_channels ? c + 7 : env.num_channels - 1);
      chp_report::info("test", $sformatf("pages up to channel %0d read", c + 7));
    end
    regs.check_irq();
    chp_report::info("test", $sformatf("%0d accesses checked", regs.checked));
  endtask

  // Random page and global accesses, refused writes, sticky errors and the interrupt
  task automatic test_regs_access(chp_env env);
    regs_checker regs = new(env);
    int accesses = 600;
    logic [15:0] address;
    logic [31:0] data;

    void'($value$plusargs("accesses=%d", accesses));
    regs.write(RegId, 32'h0, 4'hF, 1);
    env.wait_init_done();
    for (int n = 0; n < accesses; n++) begin
      data = $urandom;
      case (chp_random::range(0, 9))
        0, 1, 2: regs.write(chp_host::page_address(chp_random::range(0, env.num_channels - 1),
                                                   chp_random::range(0, PageWords - 1)), data,
                            chp_random::chance(85) ? 4'hF : 4'($urandom_range(14)));
        3, 4: regs.read(chp_host::page_address(chp_random::range(0, env.num_channels - 1),
                                               chp_random::range(0, PageWords - 1)));
        5: begin
          address = regs_checker::global_addresses[chp_random::range(0, regs_checker::global_addresses.size() - 1)];
          if (address == RegCommand) address = RegIrqEnable;
          if (address == RegControl) data &= ~(32'd1 << ControlResetDma);
          regs.write(address, data, chp_random::chance(90) ? 4'hF : 4'b0111);
        end
        6: regs.read(regs_checker::global_addresses[chp_random::range(0, regs_checker::global_addresses.size() - 1)]);
        7: begin
          address = unmapped_address(env.num_channels);
          if (chp_random::chance(50)) regs.read(address);
          else regs.write(address, data);
        end
        8: regs.read(RegChannelStatusBase + 16'(4 * chp_random::range(0, env.num_channels - 1)));
        default: begin
          regs.read(RegError);
          regs.write(RegError, $urandom);
        end
      endcase
      if (n % 100 == 99) chp_report::info("test", $sformatf("%0d accesses", n + 1));
    end
    regs.check_irq();
    regs.write(RegIrqStatus, 32'd1 << IrqRegs);
    regs.write(RegError, 32'hFFFF_FFFF);
    regs.model.irq_status = '0;
    regs.check_irq();
    regs.check_globals();
    chp_report::info("test", $sformatf("%0d accesses checked", regs.checked));
  endtask

  // Sample-path bench, whose correlator model checks every dump, latch, switch and abort
  class corr_bench;
    chp_env env;
    ref_corr_model model;
    ref_commit_checker commits;
    longint offset;

    function new(chp_env env);
      this.env = env;
      model = new(env.num_channels, env.num_antennas);
      env.subscribe(model);
      commits = new(env);
    endfunction

    task automatic begin_test(bit jitter = 1);
      env.fe.set_jitter(jitter && chp_random::chance(50));
      env.wait_init_done();
      env.wait_alignment(offset);
      chp_report::info("test", $sformatf("design sample 0 is model sample %0d, jitter %0d", offset, env.fe.jitter));
    endtask

    function rx_time_t now();
      return rx_time_t'(model.last_tick_index < 0 ? 0 : model.last_tick_index);
    endfunction

    task automatic wait_sample(rx_time_t index);
      while (model.last_tick_index < longint'(index)) env.cycles(1);
    endtask

    task automatic wait_dumps(int count, int limit_cycles = 3_000_000);
      int start_count = model.dumps_checked;
      for (int waited = 0; model.dumps_checked < start_count + count; waited += 100) begin
        if (waited >= limit_cycles) begin
          chp_report::error("test", $sformatf("only %0d of %0d dumps within %0d cycles",
                                              model.dumps_checked - start_count, count, limit_cycles));
          return;
        end
        env.cycles(100);
      end
    endtask

    task automatic start_channel(int channel, chp_channel_setup setup);
      setup.write_page(env.host, channel);
      env.host.start(channel);
      chp_report::info("test", $sformatf("channel %0d started on PRN %0d at sample %0d", channel, setup.prn,
                                         setup.start_sample));
    endtask

    task automatic command(int channel, command_op_e op, group_mask_t groups, logic [1:0] expected_response,
                           string what);
      logic [1:0] response;
      env.host.command(channel, op, groups, response);
      if (response != expected_response) begin
        chp_report::error("test", $sformatf("%s: response %0d, expected %0d", what, response, expected_response));
      end
    endtask

    task automatic expect_error_bit(int bit_index, string what);
      logic [31:0] errors;
      env.host.error_status(errors);
      if (!errors[bit_index]) chp_report::error("test", $sformatf("%s: RegError 0x%08h", what, errors));
      env.host.write_ok(RegError, 32'd1 << bit_index);
    endtask

    task automatic channel_status(int channel, output logic [31:0] status);
      env.host.channel_status(channel, status);
    endtask

    task automatic wait_not_busy(int channel, int limit_cycles = 2_000_000);
      logic [31:0] status;
      for (int waited = 0; waited < limit_cycles; waited += 200) begin
        env.host.channel_status(channel, status);
        if (!status[ChannelCommitBit] && !status[ChannelHostQueuedBit] && !status[ChannelAbortBit]) return;
        env.cycles(200);
      end
      chp_report::error("test", $sformatf("channel %0d still busy, status 0x%08h", channel, status));
    endtask

    // Conditioner counter against the elastic-buffer prediction over the same stretch of strobes
    task automatic check_fe_counter(logic [15:0] address, int predicted, int count_before, int status_bit,
                                    string what);
      logic [31:0] value;
      logic [31:0] status;
      env.host.read_ok(address, value);
      if (int'(value[15:0]) - count_before != predicted) begin
        chp_report::error("test", $sformatf("%s counter advanced by %0d, expected %0d", what,
                                            int'(value[15:0]) - count_before, predicted));
      end
      env.host.read_ok(FeStatus, status);
      if (predicted > 0 && !status[status_bit]) begin
        chp_report::error("test", $sformatf("FeStatus 0x%08h lacks the %s bit", status, what));
      end
      chp_report::info("test", $sformatf("%s counter advanced by %0d as predicted", what, predicted));
    endtask

    // Check that no dump was lost, which the budgets rule out
    task automatic check_dump_overruns();
      logic [31:0] counters;
      for (int c = 0; c < env.num_channels; c++) begin
        env.host.read_ok(CorrChannelCounters + 16'(4 * c), counters);
        if (counters[7:0] != 0) begin
          chp_report::error("test", $sformatf("channel %0d counted %0d dump overruns", c, counters[7:0]));
        end
      end
    endtask

    // Stop the samples, let the design drain, and settle every expectation
    task automatic end_test();
      env.fe.stop();
      env.cycles(8_000);
      model.final_check();
      commits.final_check();
      check_dump_overruns();
      env.fe.resume();
    endtask
  endclass

  function automatic chp_satellite random_satellite(int prn);
    chp_satellite satellite = new(prn);
    satellite.cn0_dbhz = 45.0 + 10.0 * chp_random::uniform();
    satellite.doppler_hz = real'(chp_random::range(-4000, 4000)) + chp_random::uniform();
    satellite.doppler_rate_hz_s = real'(chp_random::range(-20, 20));
    satellite.code_phase_chips = real'(chp_random::range(0, 200_000)) + chp_random::uniform();
    satellite.carrier_phase_cycles = chp_random::uniform();
    return satellite;
  endfunction

  // One channel open loop on a satellite at its code phase and Doppler
  task automatic test_corr_open_loop(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    dump_t last;

    satellite.cn0_dbhz = 55.0;
    env.fe.add_satellite(satellite);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    setup.epoch_init = $urandom;
    setup.spacing = chp_random::range(1, 17);
    setup.noise_delay = chp_random::range(0, 15);
    bench.start_channel(channel, setup);
    bench.wait_dumps(8);
    bench.end_test();
  endtask

  // Strong DME-like pulse pairs over a tracked satellite drive the samples to full scale
  task automatic test_corr_dme(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_dme_source dme = new();
    chp_channel_setup setup = new();

    dme.amplitude = 30.0;
    dme.offset_hz = real'(chp_random::range(-900, 900)) * 1.0e3;
    dme.pairs_per_second = 3000.0;
    env.fe.add_satellite(satellite);
    env.fe.add_interferer(dme);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(chp_random::range(0, env.num_channels - 1), setup);
    bench.wait_dumps(4);
    chp_report::info("test", $sformatf("%0d pulse pairs sent", dme.pairs_sent));
    bench.end_test();
  endtask

  // Start every channel on one sample, so all dumps complete together, with four PRNs over all channels
  task automatic test_corr_all_channels(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellites[4];
    chp_channel_setup setup;
    rx_time_t start;
    logic [31:0] fraction = $urandom;

    foreach (satellites[s]) begin
      satellites[s] = random_satellite(chp_l5_code::random_prn());
      env.fe.add_satellite(satellites[s]);
    end
    bench.begin_test();
    start = bench.now() + 12_000;
    for (int c = 0; c < env.num_channels; c++) begin
      setup = new(satellites[c % 4].prn);
      setup.start_sample = start;
      setup.code_fraction = fraction;
      setup.carrier_phase = $urandom;
      setup.carrier_freq = 32'($rtoi((satellites[c % 4].doppler_hz + real'(chp_random::range(-300, 300)))
                                     / SampleRateHz * 4294967296.0));
      setup.epoch_init = $urandom;
      setup.spacing = chp_random::range(2, 16);
      setup.noise_delay = chp_random::range(2, 15);
      bench.start_channel(c, setup);
    end
    bench.wait_dumps(2 * env.num_channels);
    bench.end_test();
  endtask

  // Latched states whose code epoch, and so a chip rollover, fell on the epoch sample itself
  class rollover_count extends chp_subscriber;
    int count;

    virtual function void latch(latch_t item);
      if (item.active && item.chip_index == 0 && item.code_fraction == 0) count++;
    endfunction
  endclass

  // Latch with a code epoch on the epoch sample for half of the channels
  task automatic test_latch_rollover(chp_env env);
    corr_bench bench = new(env);
    rollover_count rollovers = new();
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup;
    rx_time_t start;
    rx_time_t epoch;
    int epochs = 2;

    void'($value$plusargs("epochs=%d", epochs));
    env.subscribe(rollovers);
    env.fe.add_satellite(satellite);
    bench.begin_test();
    start = (bench.now() / SamplesPerMs + 2) * SamplesPerMs + 2;
    for (int c = 0; c < env.num_channels; c++) begin
      setup = new(satellite.prn);
      setup.start_sample = start + rx_time_t'(c % 2 == 0 ? 0 : chp_random::range(0, 3000));
      setup.code_fraction = c % 2 == 0 ? 32'h8000_0000 : $urandom;
      setup.code_rate = c % 2 == 0 ? 32'h8000_0000 : 32'h8000_0000 + 32'(chp_random::range(-9000, 9000));
      setup.carrier_freq = $urandom_range(400_000);
      setup.carrier_phase = $urandom;
      setup.epoch_init = $urandom;
      if (c != env.num_channels - 1) bench.start_channel(c, setup);
    end

    // Enable epochs inside a millisecond so the next millisecond sample is an epoch
    for (int e = 0; e < epochs; e++) begin
      epoch = (bench.now() / SamplesPerMs + 2) * SamplesPerMs;
      if (epoch < start + SamplesPerMs) epoch = start - 2 + SamplesPerMs;
      bench.wait_sample(epoch - 5000);
      env.host.write_ok(TbEpochPeriod, 32'd10);
      env.host.write_ok(TbControl, 32'h8 | (32'd1 << EpochEnableBit));
      bench.wait_sample(epoch + 200);
      env.host.write_ok(TbControl, 32'h8);
      chp_report::info("test", $sformatf("epoch %0d near sample %0d", e, epoch));
      env.cycles(4 * 81_840 / 10);
    end
    bench.end_test();
    if (bench.model.latches_checked != epochs * env.num_channels) begin
      chp_report::error("test", $sformatf("%0d latch records checked, expected %0d", bench.model.latches_checked,
                                          epochs * env.num_channels));
    end

    // The even channels run at exactly half a chip per sample from fraction one half
    chp_report::info("test", $sformatf("%0d latches with the code epoch on the epoch sample", rollovers.count));
    if (rollovers.count != epochs * (env.num_channels / 2))
      chp_report::error("test", $sformatf("%0d latches with the code epoch on the epoch sample, expected %0d",
                                          rollovers.count, epochs * (env.num_channels / 2)));
  endtask

  // Abort a channel whose dump waits in its dump register behind every other channel's, then restart it
  task automatic test_abort_queued(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup;
    rx_time_t first_start;
    rx_time_t start;
    rx_time_t code_epoch;
    int victim = env.num_channels - 1;
    logic [31:0] status;

    env.fe.add_satellite(satellite);
    bench.begin_test();
    first_start = bench.now() + 8000;
    for (int attempt = 0; attempt < 8 && bench.model.dumps_dropped_by_abort == 0; attempt++) begin
      // Every start lands on the same code-epoch grid, so all channels dump on one sample
      start = first_start;
      while (start < bench.now() + 8000) start += SamplesPerMs;
      for (int c = 0; c < env.num_channels; c++) begin
        setup = new(satellite.prn);
        setup.start_sample = start;
        setup.code_fraction = 32'h8000_0000;
        setup.carrier_freq = $urandom_range(100_000);
        setup.epoch_init = 32'(attempt * 100);
        if (attempt == 0 || c == victim) bench.start_channel(c, setup);
      end

      // The first code epoch is 10,229 chip advances after the start sample
      code_epoch = start + 2 * (CodeLength - 1) + SamplesPerMs;
      bench.wait_sample(code_epoch);
      env.cycles(attempt * 24);
      env.host.abort(victim);
      bench.wait_not_busy(victim);
      bench.model.settle_drops(victim);
      bench.channel_status(victim, status);
      if (status[ChannelRunningBit] || status[ChannelAbortBit]) begin
        chp_report::error("test", $sformatf("channel %0d status 0x%08h after abort", victim, status));
      end
      chp_report::info("test", $sformatf("attempt %0d: %0d dumps dropped by aborts so far", attempt,
                                         bench.model.dumps_dropped_by_abort));
    end
    bench.wait_dumps(env.num_channels);
    bench.end_test();
    if (bench.model.dumps_dropped_by_abort == 0) begin
      chp_report::error("test", "no abort met a queued dump, so the case was not exercised");
    end
  endtask

  // Commit on a running channel at the dump boundary, with the NH20 hold, a queue, a refusal and the page lock
  task automatic test_commit_running(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    logic [31:0] status;
    logic [1:0] response;

    env.fe.add_satellite(satellite);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_dumps(2);

    chp_report::info("test", "correlator commit switches at the next dump boundary");
    env.host.write_ok(chp_host::page_address(channel, PageCorrCtrl), 32'h0000_3004);
    bench.command(channel, CommandCommit, 3'b001, 2'b00, "correlator commit");
    bench.wait_not_busy(channel);
    bench.wait_dumps(2);

    chp_report::info("test", "integration commit waits for the NH20 boundary");
    env.host.write_ok(chp_host::page_address(channel, PageIntegCtrl), 32'h0001_0201);
    bench.command(channel, CommandCommit, 3'b010, 2'b00, "integration commit");
    bench.wait_not_busy(channel, 4_000_000);

    chp_report::info("test", "queued commit, refused third commit and page lock");
    env.host.write_ok(chp_host::page_address(channel, PageCorrCtrl), 32'h0000_500C);
    bench.command(channel, CommandCommit, 3'b001, 2'b00, "first commit");
    bench.command(channel, CommandCommit, 3'b101, 2'b00, "queued commit");
    bench.channel_status(channel, status);
    if (!status[ChannelHostQueuedBit] || !status[ChannelLockedBit]) begin
      chp_report::error("test", $sformatf("status 0x%08h, expected host queued and locked", status));
    end
    bench.command(channel, CommandCommit, 3'b001, 2'b10, "third commit");
    bench.expect_error_bit(ErrorQueueFull, "third commit");
    env.host.write_page(channel, PageCorrCtrl, 32'h0000_2008, response);
    if (response != 2'b10) chp_report::error("test", $sformatf("write to a locked page answered %0d", response));
    bench.expect_error_bit(ErrorPageLocked, "locked page write");
    bench.wait_not_busy(channel);
    bench.wait_dumps(2);
    bench.end_test();
  endtask

  // Idle start refused in the past and accepted in the future, idle commit, commit meeting abort
  task automatic test_commit_idle(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    logic [31:0] status;

    env.fe.add_satellite(satellite);
    bench.begin_test();

    chp_report::info("test", "commit to an idle channel");
    env.host.write_ok(chp_host::page_address(channel, PageCorrCtrl), 32'h0000_4006);
    bench.command(channel, CommandCommit, 3'b111, 2'b00, "idle commit");
    bench.wait_not_busy(channel);

    chp_report::info("test", "start with its start sample in the past");
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    setup.start_sample = bench.now() - 10;
    bench.start_channel(channel, setup);
    bench.wait_not_busy(channel);
    bench.expect_error_bit(ErrorStartRefused, "start in the past");
    bench.channel_status(channel, status);
    if (status[ChannelRunningBit]) chp_report::error("test", "refused start left the channel running");

    chp_report::info("test", "start in the future");
    setup.from_satellite(satellite, bench.now() + 6000, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_dumps(3);

    chp_report::info("test", "integration commit held for NH20, then abort");
    env.host.write_ok(chp_host::page_address(channel, PageIntegCtrl), 32'h0001_1401);
    bench.command(channel, CommandCommit, 3'b010, 2'b00, "held commit");
    env.cycles(2000);
    env.host.abort(channel);
    bench.wait_not_busy(channel);
    bench.channel_status(channel, status);
    if (status[ChannelRunningBit] || status[ChannelCommitBit]) begin
      chp_report::error("test", $sformatf("status 0x%08h after abort", status));
    end
    bench.command(channel, CommandCommit, 3'b001, 2'b00, "commit after abort");
    bench.wait_not_busy(channel);
    bench.end_test();
  endtask

  // Command refusals in rule order, and an abort of an idle channel
  task automatic test_commands(chp_env env);
    corr_bench bench = new(env);
    logic [1:0] response;
    logic [31:0] status;
    int channel = chp_random::range(0, env.num_channels - 1);

    bench.begin_test();
    for (int op = 0; op < 16; op++) begin
      if (op inside {CommandCommit, CommandStart, CommandAbort}) continue;
      env.host.write(RegCommand, bench.env.host.command_word(channel, CommandCommit, 3'b001)
                     & ~(32'hF << CommandOpLsb) | (32'(op) << CommandOpLsb), response);
      if (response != 2'b10) chp_report::error("test", $sformatf("command op %0d answered %0d", op, response));
      bench.expect_error_bit(ErrorCommand, $sformatf("command op %0d", op));
    end
    bench.command(env.num_channels, CommandCommit, 3'b001, 2'b10, "commit to a missing channel");
    bench.expect_error_bit(ErrorCommand, "commit to a missing channel");
    bench.command(env.num_channels, CommandAbort, 3'b000, 2'b10, "abort of a missing channel");
    bench.expect_error_bit(ErrorCommand, "abort of a missing channel");
    bench.command(channel, CommandCommit, 3'b000, 2'b10, "commit with an empty mask");
    bench.expect_error_bit(ErrorCommand, "commit with an empty mask");

    chp_report::info("test", "abort of an idle channel, and commands while it aborts");
    bench.command(channel, CommandAbort, 3'b000, 2'b00, "abort of an idle channel");
    bench.command(channel, CommandCommit, 3'b001, 2'b10, "commit while aborting");
    bench.expect_error_bit(ErrorCommand, "commit while aborting");
    bench.wait_not_busy(channel);
    bench.channel_status(channel, status);
    if (status[ChannelAbortBit] || status[ChannelRunningBit]) begin
      chp_report::error("test", $sformatf("status 0x%08h after the abort", status));
    end
    bench.command(channel, CommandCommit, 3'b100, 2'b00, "commit after the abort");
    bench.wait_not_busy(channel);

    chp_report::info("test", "write and read of one page word in the same cycle");
    for (int n = 0; n < 8; n++) begin
      logic [15:0] address = chp_host::page_address(chp_random::range(0, env.num_channels - 1),
                                                    chp_random::range(0, int'(SeqFirst) - 1));
      logic [31:0] data = $urandom;
      logic [31:0] read_data;
      logic [1:0] write_response;
      logic [1:0] read_response;
      env.host.write_read_together(address, data, read_data, write_response, read_response);
      if (write_response != 2'b00 || read_response != 2'b00 || read_data != data) begin
        chp_report::error("test", $sformatf("0x%04h: wrote 0x%08h (resp %0d), read 0x%08h (resp %0d) in one cycle",
                                            address, data, write_response, read_data, read_response));
      end
    end
    bench.end_test();
  endtask

  // Retask a running channel to another PRN and start sample
  task automatic test_retask(chp_env env);
    corr_bench bench = new(env);
    chp_satellite first = random_satellite(chp_random::range(1, chp_l5_code::count() / 2));
    chp_satellite second = random_satellite(chp_random::range(chp_l5_code::count() / 2 + 1, chp_l5_code::count()));
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    int neighbour = (channel + 1) % env.num_channels;

    env.fe.add_satellite(first);
    env.fe.add_satellite(second);
    bench.begin_test();
    setup.from_satellite(first, bench.now() + 4000, bench.offset);
    bench.start_channel(channel, setup);
    setup.from_satellite(second, bench.now() + 4000, bench.offset);
    bench.start_channel(neighbour, setup);
    bench.wait_dumps(4);

    chp_report::info("test", "retask");
    setup.from_satellite(second, bench.now() + 2 * SamplesPerMs + 500, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_not_busy(channel);
    bench.wait_dumps(6);
    bench.end_test();
  endtask

  // Send strobe overruns and jitter while a channel runs, with the dumps following the ticked samples
  task automatic test_sample_overrun(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();

    logic [31:0] count_before;
    int predicted;

    env.fe.add_satellite(satellite);
    bench.begin_test(0);
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(0, setup);
    env.fe.set_jitter(1);
    env.host.read_ok(FeOverruns, count_before);
    predicted = env.fe.overruns_predicted;
    for (int burst = 0; burst < 6; burst++) begin
      env.cycles(chp_random::range(5000, 20000));
      env.fe.overrun(chp_random::range(2, 12));
    end
    env.cycles(1000);
    bench.check_fe_counter(FeOverruns, env.fe.overruns_predicted - predicted, int'(count_before[15:0]), 0, "overrun");
    bench.wait_dumps(3);
    bench.end_test();
  endtask

  // Samples at the core's sample interface, by design sample index
  class sample_recorder extends chp_subscriber;
    sample_t i[2][longint];
    sample_t q[2][longint];

    virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
      i[0][longint'(index)] = i0;
      q[0][longint'(index)] = q0;
      i[1][longint'(index)] = i1;
      q[1][longint'(index)] = q1;
    endfunction
  endclass

  // Strobes on one antenna only: the missing sample ticks as zero
  task automatic test_antenna_mismatch(chp_env env);
    corr_bench bench = new(env);
    sample_recorder recorder = new();
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int checked;

    logic [31:0] count_before;
    int predicted;

    env.subscribe(recorder);
    env.fe.add_satellite(satellite);
    bench.begin_test(0);
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    setup.antenna = 1;
    bench.start_channel(1, setup);
    env.host.read_ok(FeMismatches, count_before);
    predicted = env.fe.mismatches_predicted;
    for (int burst = 0; burst < 8; burst++) begin
      env.cycles(chp_random::range(2000, 9000));
      env.fe.one_antenna(burst % 2, chp_random::range(1, 4));
    end
    env.cycles(1000);
    bench.check_fe_counter(FeMismatches, env.fe.mismatches_predicted - predicted, int'(count_before[15:0]), 1,
                           "mismatch");
    bench.wait_dumps(3);
    foreach (env.fe.single_antenna_log[n]) begin
      longint index = env.fe.single_antenna_log[n] - bench.offset;
      int missing;
      if (!recorder.i[0].exists(index)) begin
        chp_report::error("test", $sformatf("no tick for one-antenna strobe at design sample %0d", index));
        continue;
      end
      missing = 1 - env.fe.single_antenna_present[n];
      if (recorder.i[missing][index] != 0 || recorder.q[missing][index] != 0) begin
        chp_report::error("test", $sformatf("sample %0d: antenna %0d did not strobe but ticked %0d,%0d", index,
                                            missing, recorder.i[missing][index], recorder.q[missing][index]));
      end
      checked++;
    end
    chp_report::info("test", $sformatf("%0d one-antenna samples checked", checked));
    bench.end_test();
  endtask

  // A pair started on one satellite with a carrier phase difference between the antennas
  task automatic test_pair(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int master = 2 * chp_random::range(0, env.num_channels / 2 - 1);

    satellite.antenna_phase_cycles[1] = chp_random::uniform();
    satellite.cn0_dbhz = 55.0;
    env.fe.add_satellite(satellite);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    setup.pair = 1;
    setup.antenna = chp_random::range(0, 1);
    bench.start_channel(master, setup);
    bench.wait_dumps(8);
    bench.end_test();
  endtask

  // Hardware reset while channels run and the host writes pages, then an access in its first cycle
  task automatic test_reset_midtraffic(chp_env env);
    regs_checker regs = new(env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    bit stop;

    env.fe.add_satellite(satellite);
    for (int round = 0; round < 2; round++) begin
      bench.begin_test();
      setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
      bench.start_channel(round, setup);
      bench.start_channel(env.num_channels - 1, setup);
      bench.wait_dumps(2);
      stop = 0;
      fork
        begin
          while (!stop) begin
            regs.write(chp_host::page_address(chp_random::range(0, env.num_channels - 1),
                                              chp_random::range(0, int'(SeqFirst) - 1)), $urandom);
          end
        end
        begin
          env.cycles(chp_random::range(50, 400));
          chp_report::info("test", $sformatf("reset %0d in mid-traffic", round));
          stop = 1;
          env.hardware_reset();
          regs.model.reset();
          regs.read(chp_host::page_address(0, PageCodeLengths), 1);
        end
      join
      env.wait_init_done();
      regs.check_globals();
      regs.check_channel_status();
      regs.check_pages(0, 1);
      regs.check_pages(env.num_channels - 1, env.num_channels - 1);
    end

    chp_report::info("test", "channel after the resets");
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(2, setup);
    bench.wait_dumps(3);
    bench.end_test();
    chp_report::info("test", $sformatf("%0d register accesses checked", regs.checked));
  endtask

  // Pair two running channels by a master commit, which aborts the slave first, then unpair them
  task automatic test_pair_commit(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int master = 2 * chp_random::range(0, env.num_channels / 2 - 1);
    logic [31:0] status;

    satellite.antenna_phase_cycles[1] = chp_random::uniform();
    env.fe.add_satellite(satellite);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(master, setup);
    setup.antenna = 1;
    bench.start_channel(master + 1, setup);
    bench.wait_dumps(4);

    chp_report::info("test", "pairing commit of the master");
    env.host.write_ok(chp_host::page_address(master, PageCorrCtrl),
                      (setup.corr_ctrl() & ~(32'd1 << AntennaBit)) | (32'd1 << PairBit));
    bench.command(master, CommandCommit, 3'b001, 2'b00, "pairing commit");
    bench.wait_not_busy(master);
    bench.channel_status(master + 1, status);
    if (!status[ChannelSlaveBit]) begin
      chp_report::error("test", $sformatf("slave %0d status 0x%08h after pairing", master + 1, status));
    end
    bench.command(master + 1, CommandCommit, 3'b001, 2'b10, "correlator commit to the slave");
    bench.expect_error_bit(ErrorSlave, "correlator commit to the slave");
    bench.wait_dumps(6);

    chp_report::info("test", "unpairing commit of the master");
    env.host.write_ok(chp_host::page_address(master, PageCorrCtrl),
                      setup.corr_ctrl() & ~((32'd1 << AntennaBit) | (32'd1 << PairBit)));
    bench.command(master, CommandCommit, 3'b001, 2'b00, "unpairing commit");
    bench.wait_not_busy(master);
    bench.wait_dumps(2);
    bench.channel_status(master + 1, status);
    if (status[ChannelSlaveBit]) begin
      chp_report::error("test", $sformatf("channel %0d status 0x%08h after unpairing", master + 1, status));
    end
    bench.end_test();
  endtask

  // Retask a paired master: both channels stop at one boundary with the last flag and restart together
  task automatic test_pair_retask(chp_env env);
    corr_bench bench = new(env);
    chp_satellite first = random_satellite(chp_random::range(1, chp_l5_code::count() / 2));
    chp_satellite second = random_satellite(chp_random::range(chp_l5_code::count() / 2 + 1, chp_l5_code::count()));
    chp_channel_setup setup = new();
    int master = 2 * chp_random::range(0, env.num_channels / 2 - 1);

    second.antenna_phase_cycles[1] = chp_random::uniform();
    env.fe.add_satellite(first);
    env.fe.add_satellite(second);
    bench.begin_test();
    setup.from_satellite(first, bench.now() + 4000, bench.offset);
    setup.pair = 1;
    bench.start_channel(master, setup);
    bench.wait_dumps(4);

    chp_report::info("test", "retask of the master");
    setup.from_satellite(second, bench.now() + 2 * SamplesPerMs + 500, bench.offset);
    setup.pair = 1;
    bench.start_channel(master, setup);
    bench.wait_not_busy(master);
    bench.wait_dumps(6);
    bench.end_test();
  endtask

  // Switches of one channel with the cycle each was reported in
  class switch_log extends chp_subscriber;
    chp_env env;
    int channel;
    switch_t items[$];
    longint cycles[$];

    function new(chp_env env, int channel);
      this.env = env;
      this.channel = channel;
    endfunction

    virtual function void switch_event(switch_t item);
      if (int'(item.channel) != channel) return;
      items.push_back(item);
      cycles.push_back(env.cycle);
    endfunction
  endclass

  // Retask whose start sample passes before the old task's last code epoch, then a start that must run
  task automatic test_retask_passed_start(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    int code_length = chp_random::range(6_000, 6_500);
    switch_log switches = new(env, channel);
    rx_time_t retask_start;
    longint switch_cycle;
    int seen;
    int dumps;
    int waited;
    logic [31:0] status;
    logic [31:0] global;

    env.subscribe(switches);
    env.fe.add_satellite(satellite);
    bench.begin_test();

    // Start the channel on a code of a few thousand chips
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    setup.write_page(env.host, channel);
    env.host.write_ok(chp_host::page_address(channel, PageCodeLengths),
                      (32'(XaShortCycle) << XaShortLsb) | 32'(code_length));
    env.host.start(channel);
    chp_report::info("test", $sformatf("channel %0d started on a %0d-chip code at sample %0d", channel, code_length,
                                       setup.start_sample));
    bench.wait_dumps(2);

    // Retask just after a dump, with the start sample 200 samples ahead and the next code epoch far off
    dumps = bench.model.dumps_checked;
    while (bench.model.dumps_checked == dumps) env.cycles(1);
    seen = switches.items.size();
    retask_start = bench.now() + 200;
    env.host.write_ok(chp_host::page_address(channel, PageStartLo), retask_start[31:0]);
    env.host.write_ok(chp_host::page_address(channel, PageStartHi), retask_start[63:32]);
    env.host.start(channel);
    chp_report::info("test", $sformatf("retask at sample %0d with start sample %0d", bench.now(), retask_start));

    // Expect the stop one code period later, reported with started clear
    for (waited = 0; switches.items.size() == seen && waited < 8 * code_length + 20_000; waited += 16) env.cycles(16);
    if (switches.items.size() == seen) begin
      chp_report::error("test", "retask never reported its switch");
      bench.end_test();
      return;
    end
    switch_cycle = switches.cycles[seen];
    if (switches.items[seen].started) begin
      chp_report::error("test", $sformatf("switch of the retask reported started, start sample %0d had passed",
                                          retask_start));
    end

    // Expect the commit to complete within a few cycles of the switch
    do begin
      bench.channel_status(channel, status);
      env.host.read_ok(RegStatus, global);
    end while ((status[ChannelCommitBit] || global[StatusCommitPending])
               && env.cycle - switch_cycle < CommitClearCycles);
    chp_report::info("test", $sformatf("%0d cycles after the switch: channel status 0x%08h, RegStatus 0x%08h",
                                       env.cycle - switch_cycle, status, global));
    if (status[ChannelCommitBit] || global[StatusCommitPending] || status[ChannelRunningBit]) begin
      chp_report::error("test", $sformatf(
                        "channel %0d status 0x%08h, RegStatus 0x%08h %0d cycles after the retask's switch with started clear",
                        channel, status, global, env.cycle - switch_cycle));
    end

    // Start the idle channel later, on its own start sample
    setup.from_satellite(satellite, bench.now() + 6000, bench.offset);
    env.host.write_ok(chp_host::page_address(channel, PageStartLo), setup.start_sample[31:0]);
    env.host.write_ok(chp_host::page_address(channel, PageStartHi), setup.start_sample[63:32]);
    env.host.start(channel);
    chp_report::info("test", $sformatf("start of channel %0d at sample %0d", channel, setup.start_sample));
    bench.wait_not_busy(channel, 400_000);
    bench.wait_dumps(3, 400_000);
    bench.channel_status(channel, status);
    if (!status[ChannelRunningBit]) chp_report::error("test", $sformatf("status 0x%08h after the start", status));
    bench.end_test();
  endtask

  // Abort a channel 256 times so that its task number comes back to 0, then start it again
  task automatic test_abort_task_wrap(chp_env env);
    corr_bench bench = new(env);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    int aborts = 256;
    logic [31:0] status;

    void'($value$plusargs("aborts=%d", aborts));
    env.fe.add_satellite(satellite);
    bench.begin_test();
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_dumps(2);
    bench.channel_status(channel, status);
    chp_report::info("test", $sformatf("channel %0d runs task %0d", channel, status[ChannelTaskLsb+:8]));

    // Abort it until the task number wraps
    for (int n = 0; n < aborts; n++) begin
      env.host.abort(channel);
      bench.wait_not_busy(channel, 20_000);
      if (n % 64 == 63) chp_report::info("test", $sformatf("%0d aborts done", n + 1));
    end
    bench.model.settle_drops(channel);
    bench.channel_status(channel, status);
    chp_report::info("test", $sformatf("status 0x%08h after %0d aborts", status, aborts));
    if (status[ChannelTaskLsb+:8] != 8'(aborts) || status[ChannelRunningBit])
      chp_report::error("test", $sformatf("status 0x%08h after %0d aborts, expected idle with task %0d", status,
                                          aborts, aborts % 256));

    // Run the task number again
    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_dumps(4, 400_000);
    bench.end_test();
  endtask

  // Correlator model that lets a channel's dump overrun, so that a dump missing at the sink counts
  // as one that found its channel's dump register full
  class overrun_model extends ref_corr_model;
    int missing[];

    function new(int num_channels, int num_antennas);
      super.new(num_channels, num_antennas);
      missing = new[num_channels];
    endfunction

    virtual function void dump(dump_t item);
      corr_channel ch;
      if (int'(item.channel) < num_channels) begin
        advance(cycle - 1);
        ch = channels[item.channel];
        while (ch.dumps.size() > 0 && ch.dumps[0].dump.task_num == item.task_num
               && ch.dumps[0].dump.sample_time < item.sample_time) begin
          void'(ch.dumps.pop_front());
          missing[item.channel]++;
        end
      end
      super.dump(item);
    endfunction

    // Count what never arrived once the samples have stopped and the array has drained
    function void settle_missing();
      advance(longint'(1) << 62);
      foreach (channels[c]) begin
        missing[c] += channels[c].dumps.size();
        channels[c].dumps.delete();
      end
    endfunction
  endclass

  // Every channel on a 64-chip code, a dump every 128 samples on one sample, more than the sink takes
  task automatic test_dump_overrun(chp_env env);
    corr_bench bench = new(env);
    overrun_model model = new(env.num_channels, env.num_antennas);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup;
    rx_time_t start;
    int periods = 40;
    int total = 0;
    logic [31:0] counters;
    logic [31:0] corr_status;

    void'($value$plusargs("periods=%d", periods));

    // Put the overrun model in place of the bench's own
    foreach (env.subscribers[s]) if (env.subscribers[s] == bench.model) env.subscribers[s] = model;
    bench.model = model;
    env.fe.add_satellite(satellite);
    bench.begin_test();
    env.host.write_ok(CorrStatus, 32'hF);
    start = bench.now() + 12_000;
    for (int c = 0; c < env.num_channels; c++) begin
      setup = new(satellite.prn);
      setup.start_sample = start;
      setup.carrier_phase = $urandom;
      setup.carrier_freq = 32'($rtoi(satellite.doppler_hz / SampleRateHz * 4294967296.0));
      setup.epoch_init = $urandom;
      setup.write_page(env.host, c);
      env.host.write_ok(chp_host::page_address(c, PageCodeLengths), (32'(XaShortCycle) << XaShortLsb) | ShortCode);
      env.host.start(c);
    end
    chp_report::info("test", $sformatf("%0d channels start on a %0d-chip code at sample %0d", env.num_channels,
                                       ShortCode, start));
    bench.wait_sample(start + rx_time_t'(periods * 2 * ShortCode));

    // Stop, drain, and compare each channel's overrun counter with its missing dumps
    env.fe.stop();
    env.cycles(8_000);
    model.settle_missing();
    for (int c = 0; c < env.num_channels; c++) begin
      int expected = model.missing[c] > 255 ? 255 : model.missing[c];
      env.host.read_ok(CorrChannelCounters + 16'(4 * c), counters);
      total += model.missing[c];
      if (int'(counters[7:0]) != expected) begin
        chp_report::error("test", $sformatf("channel %0d: overrun counter %0d, %0d dumps missing", c, counters[7:0],
                                            model.missing[c]));
      end
    end
    env.host.read_ok(CorrStatus, corr_status);
    chp_report::info("test", $sformatf("%0d dumps checked, %0d missing, CorrStatus 0x%08h", model.dumps_checked,
                                       total, corr_status));
    if (total == 0) chp_report::error("test", "no dump overran, so the case was not exercised");
    if (corr_status[0] != (total > 0)) chp_report::error("test", $sformatf("CorrStatus 0x%08h with %0d dumps missing",
                                                                         corr_status, total));
    model.final_check();
    bench.commits.final_check();
    env.fe.resume();
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "regs_reset": test_regs_reset(env);
      "regs_access": test_regs_access(env);
      "reset_midtraffic": test_reset_midtraffic(env);
      "corr_open_loop": test_corr_open_loop(env);
      "corr_dme": test_corr_dme(env);
      "corr_all_channels": test_corr_all_channels(env);
      "latch_rollover": test_latch_rollover(env);
      "abort_queued": test_abort_queued(env);
      "commit_running": test_commit_running(env);
      "commit_idle": test_commit_idle(env);
      "retask": test_retask(env);
      "commands": test_commands(env);
      "sample_overrun": test_sample_overrun(env);
      "antenna_mismatch": test_antenna_mismatch(env);
      "pair": test_pair(env);
      "pair_commit": test_pair_commit(env);
      "pair_retask": test_pair_retask(env);
      "retask_passed_start": test_retask_passed_start(env);
      "abort_task_wrap": test_abort_task_wrap(env);
      "dump_overrun": test_dump_overrun(env);
      default: found = 0;
    endcase
  endtask
endpackage
