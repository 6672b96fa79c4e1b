// Front-end conditioner top-level tests

package chp_frontend_tests;
  timeunit 1ns;
  timeprecision 1ps;

  import chp_pkg::*;
  import chp_env_pkg::*;
  import ref_fe_pkg::*;
  import chp_top_tests::*;

  function automatic logic [15:0] fe_register(logic [9:0] offset);
    return chp_regs_pkg::WindowFe + 16'(offset);
  endfunction

  // Conditioned samples, decimated stream and gain codes against the model while a channel runs
  task automatic test_fe_conditioning(chp_env env, string name);
    corr_bench bench = new(env);
    ref_fe_model model = new(env.fe, env.num_antennas);
    chp_satellite satellite = random_satellite(chp_l5_code::random_prn());
    chp_channel_setup setup = new();
    int channel = chp_random::range(0, env.num_channels - 1);
    int distinct = 0;

    satellite.cn0_dbhz = 55.0;
    env.fe.add_satellite(satellite);
    env.fe.history = 1;
    env.fresh_start();
    env.subscribe(model);
    env.wait_init_done();
    env.wait_alignment(bench.offset);
    model.align(bench.offset);
    chp_report::info(name, $sformatf("design sample 0 is model sample %0d, %0d ticks checked from reset values",
                                     bench.offset, model.ticks_checked));

    // Reprogram with the samples stopped, so the model knows the tick each setting applies from
    env.fe.stop();
    env.cycles(40);
    for (int a = 0; a < env.num_antennas; a++) begin
      env.fe.dc_offset_i[a] = 1.6 + 0.5 * a;
      env.fe.dc_offset_q[a] = -2.2;
      env.host.write_ok(fe_register(chp_regs_pkg::FeGainBase + 10'(4 * a)), 32'd1);
      model.write_gain(a, 1);
    end
    env.host.write_ok(fe_register(chp_regs_pkg::FeDcShift), 32'd4);
    model.dc_shift = 4;
    env.host.write_ok(fe_register(chp_regs_pkg::FeGainLoopShift), 32'd0);
    model.gain_shift = 0;
    env.fe.resume();
    chp_report::info(name, "DC offset on, DC shift 4, gain loop shift 0, gain code 1");

    setup.from_satellite(satellite, bench.now() + 4000, bench.offset);
    bench.start_channel(channel, setup);
    bench.wait_dumps(5);

    // Freeze the loop and load a code by hand
    env.fe.stop();
    env.cycles(40);
    env.host.write_ok(fe_register(chp_regs_pkg::FeControl), 32'h3);
    model.gain_freeze = 1;
    env.host.write_ok(fe_register(chp_regs_pkg::FeGainBase), 32'd6);
    model.write_gain(0, 6);
    env.fe.resume();
    chp_report::info(name, "gain loop frozen with antenna 0 at code 6");
    bench.wait_dumps(2);

    bench.end_test();
    chp_report::info(name, model.summary());
    foreach (model.gain_codes_seen[code]) if (model.gain_codes_seen[code] > 0) distinct++;
    chp_report::info(name, $sformatf("samples per gain code 0 to 7: %p", model.gain_codes_seen));
    if (distinct < 3) chp_report::error(name, $sformatf("the gain loop used only %0d codes", distinct));
    if (model.decimated_checked < model.ticks_checked / 2 - 2)
      chp_report::error(name, $sformatf("%0d decimated samples for %0d ticks", model.decimated_checked,
                                        model.ticks_checked));
    if (model.ticks_checked < 100_000) chp_report::error(name, "too few ticks checked");
  endtask

  // Stop the samples so that a register write applies from a tick the model knows
  task automatic pause_samples(chp_env env);
    env.fe.stop();
    env.cycles(40);
  endtask

  task automatic wait_ticks(chp_env env, ref_fe_model model, longint count);
    longint target = model.next_tick + count;
    while (model.next_tick < target) env.cycles(64);
  endtask

  task automatic check_duty(chp_env env, ref_fe_model model, string name, string label);
    logic [31:0] value;
    for (int a = 0; a < env.num_antennas; a++) begin
      env.host.read_ok(fe_register(chp_regs_pkg::FeBlankDutyBase + 10'(4 * a)), value);
      if (value != 32'(model.duty[a]))
        chp_report::error(name, $sformatf("%s: FeBlankDuty of antenna %0d is %0d, model %0d", label, a, value,
                                          model.duty[a]));
    end
    chp_report::info(name, $sformatf("%s: duty %p in windows of %0d ticks", label, model.duty, model.blank_window));
  endtask

  task automatic check_histogram(chp_env env, ref_fe_model model, string name, string label);
    logic [31:0] value;
    int wrong = 0;
    for (int a = 0; a < env.num_antennas; a++) begin
      for (int b = 0; b < int'(chp_regs_pkg::FeHistogramBins); b++) begin
        env.host.read_ok(fe_register(chp_regs_pkg::FeHistogramBase + 10'(chp_regs_pkg::FeHistogramStride * a + 4 * b)),
                         value);
        if (value != model.histogram_bin(a, b)) begin
          wrong++;
          chp_report::error(name, $sformatf("%s: histogram of antenna %0d bin %0d is %0d, model %0d", label, a, b,
                                            value, model.histogram_bin(a, b)));
        end
      end
    end
    chp_report::info(name, $sformatf("%s: histogram %p, %0d bins wrong", label, model.histogram, wrong));
  endtask

  // Pulse blanking, duty and histogram of every antenna against the model, with pulses on each
  // antenna of their own and window lengths written in mid-window
  task automatic test_fe_blanking(chp_env env, string name);
    ref_fe_model model = new(env.fe, env.num_antennas);
    chp_dme_source pulses[2];
    int hold_before = chp_random::range(0, 16);
    int hold_after = chp_random::range(8, 96);
    int blanked_before[2];
    int position;
    int window;
    longint offset;

    // Restart from model sample 0 so that the model sees every tick from reset
    env.fe.history = 1;
    env.fresh_start();
    env.subscribe(model);
    env.wait_init_done();
    env.wait_alignment(offset);
    model.align(offset);

    // Program the gain loop and the blanker with the samples stopped
    pause_samples(env);
    model.blank_window = chp_random::range(1_500, 4_000);
    env.host.write_ok(fe_register(chp_regs_pkg::FeGainTarget), 32'd30);
    model.gain_target = 30;
    env.host.write_ok(fe_register(chp_regs_pkg::FeGainLoopShift), 32'd0);
    model.gain_shift = 0;
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankThreshold), 32'd7);
    model.blank_threshold = 7;
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankHold),
                      (32'(hold_after) << chp_regs_pkg::FeHoldAfterLsb) | 32'(hold_before));
    model.hold_before = hold_before;
    model.hold_after = hold_after;
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankWindow), 32'(model.blank_window));
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankControl), 32'd1 << chp_regs_pkg::FeBlankEnable);
    model.blank_enable = 1;
    chp_report::info(name, $sformatf("gain target 30, blanking at threshold 7, hold-off %0d before and %0d after, window %0d ticks",
                                     hold_before, hold_after, model.blank_window));

    // Pulse pairs of their own on each antenna, at different rates
    for (int a = 0; a < env.num_antennas; a++) begin
      pulses[a] = new();
      pulses[a].amplitude = 30.0;
      pulses[a].offset_hz = real'(chp_random::range(-900, 900)) * 1.0e3;
      pulses[a].pairs_per_second = a == 0 ? 4_000.0 : 9_000.0;
      pulses[a].on_antenna = '{a == 0, a == 1};
      env.fe.add_interferer(pulses[a]);
    end
    env.fe.resume();
    wait_ticks(env, model, longint'(model.blank_window) + 4_000);
    pause_samples(env);

    // Read the duty of eight windows in a row, so that some end on a blanked tick
    for (int w = 0; w < 8; w++) begin
      env.fe.resume();
      wait_ticks(env, model, longint'(model.blank_window - model.window_position) + chp_random::range(20, 200));
      pause_samples(env);
      check_duty(env, model, name, $sformatf("window %0d with pulses on every antenna", w));
    end
    check_histogram(env, model, name, "pulses on every antenna");
    if (model.blanked_on[0] == 0 || model.blanked_on[env.num_antennas-1] == 0)
      chp_report::error(name, $sformatf("blanked ticks %p with pulses on every antenna", model.blanked_on));
    blanked_before = model.blanked_on;

    // Pulses on the last antenna only, so that noise alone blanks the first, and rarely at this gain
    pulses[0].enabled = 0;
    env.fe.resume();
    wait_ticks(env, model, 2 * longint'(model.blank_window) + 500);
    pause_samples(env);
    check_duty(env, model, name, "pulses on the last antenna");
    chp_report::info(name, $sformatf("blanked ticks of each antenna %p before, %p now", blanked_before,
                                     model.blanked_on));
    if (env.num_antennas > 1 &&
        4 * (model.blanked_on[0] - blanked_before[0]) >= model.blanked_on[1] - blanked_before[1])
      chp_report::error(name, "antenna 0 blanked a quarter as much as antenna 1 or more without pulses of its own");

    // Shorter window written past its new end, which ends the running window at the next tick
    pulses[0].enabled = 1;
    if (model.window_position < 100) begin
      env.fe.resume();
      wait_ticks(env, model, 200);
      pause_samples(env);
    end
    position = model.window_position;
    window = chp_random::range(position / 2 + 1, position + 1);
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankWindow), 32'(window));
    model.blank_window = window;
    chp_report::info(name, $sformatf("window of %0d ticks written at position %0d", window, position));
    env.fe.resume();
    wait_ticks(env, model, longint'(window) / 2 + 1);
    pause_samples(env);
    check_duty(env, model, name, "after the shorter window");

    // Longer window written in mid-window, which extends the running window
    position = model.window_position;
    window = position + chp_random::range(800, 2_500);
    env.host.write_ok(fe_register(chp_regs_pkg::FeBlankWindow), 32'(window));
    model.blank_window = window;
    chp_report::info(name, $sformatf("window of %0d ticks written at position %0d", window, position));
    env.fe.resume();
    wait_ticks(env, model, longint'(window - position) - 100);
    pause_samples(env);
    check_duty(env, model, name, "before the longer window ends");
    env.fe.resume();
    wait_ticks(env, model, 300);
    pause_samples(env);
    check_duty(env, model, name, "after the longer window");
    check_histogram(env, model, name, "at the end");

    chp_report::info(name, model.summary());
    if (model.errors > 0) chp_report::error(name, $sformatf("%0d front-end model mismatches", model.errors));
    if (model.blanked == 0) chp_report::error(name, "no sample was blanked");
    env.fe.resume();
  endtask

  task automatic run(chp_env env, string name, output bit found);
    found = 1;
    case (name)
      "fe_conditioning": test_fe_conditioning(env, name);
      "fe_blanking": test_fe_blanking(env, name);
      default: found = 0;
    endcase
  endtask
endpackage
