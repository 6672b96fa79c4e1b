// Loop engine program model and gain design for the loop engine tests

package loop_model_pkg;
  import chp_pkg::*;
  import loop_fp_ref_pkg::*;

  localparam int unsigned SlotWordCount = 18;
  localparam int unsigned SlotCarrierFreqIndex = 16;
  localparam int unsigned SlotCodeRateIndex = 17;

  localparam word_t ConstMs = 32'h3A83_126F;
  localparam word_t ConstRate = 32'h4351_EB92;
  localparam word_t ConstHz = 32'h3B9C_18F0;

  typedef word_t slot_t[SlotWordCount];

  typedef struct {
    word_t frequency;
    word_t rate;
    word_t bias;
  } loop_state_t;

  typedef struct {
    bit fault;
    bit unsupported;
    word_t carrier_freq;
    word_t code_rate;
    loop_state_t next;
    word_t carrier;
    word_t code_doppler;
  } outcome_t;

  // Slot word of a loop page word, or -1 when the engine does not keep it
  function automatic int slot_index(int page_word);
    if (page_word >= 40 && page_word <= 53) return page_word - 40;
    if (page_word == 11) return SlotCarrierFreqIndex;
    if (page_word == 14) return SlotCodeRateIndex;
    return -1;
  endfunction

  function automatic word_t scaled(int value, int shift);
    return round_real(real'(value) / real'(longint'(1) << shift));
  endfunction

  // Milliseconds from the end of a packet's interval to the next interval start on the grid of a slot
  // with the given NH phase and interval length, as the integration unit places intervals
  function automatic int interval_wait(epoch_t last_epoch, int nh_phase, int length_ms);
    epoch_t next_epoch = last_epoch + 1;
    int phase = nh_phase >= 20 ? nh_phase - 20 : nh_phase;
    int position = int'((longint'(next_epoch) + longint'(phase)) % 20);
    int step = length_ms > 20 ? 20 : length_ms;
    return (step - position % step) % step;
  endfunction

  // Track every arithmetic result for the fault rule
  class program_run;
    bit fault;

    function new();
      fault = 0;
    endfunction

    function word_t note(word_t value);
      /* verilator no_inline_task */
      if (value[30:23] == 8'hFF) fault = 1;
      return value;
    endfunction

    function word_t fadd(word_t x, word_t y);
      /* verilator no_inline_task */
      return note(add(x, y, 1'b0));
    endfunction

    function word_t fsub(word_t x, word_t y);
      /* verilator no_inline_task */
      return note(add(x, y, 1'b1));
    endfunction

    function word_t fmul(word_t x, word_t y);
      /* verilator no_inline_task */
      return note(mul(x, y));
    endfunction

    function word_t frcp(word_t x);
      /* verilator no_inline_task */
      return note(rcp(x));
    endfunction
  endclass

  // Reset values of LoopClockH0 to LoopInitRate
  localparam word_t GlobalReset[9] = '{
      32'h206C_1E4A, 32'h1EBC_E508, 32'h3F81_1CC6, 32'hBE4B_1AB5, 32'hBFB8_AAE6,
      32'h3C23_D70A, 32'h3C23_D70A, 32'h3F80_0000, 32'h3F80_0000
  };

  // Packet jobs of every program, as static functions so that the simulator keeps them whole
  class loop_reference;

    `include "loop_kalman_ref.svh"

    // The PLL spreads its proportional term over span_ms when that differs from the packet's length
    static function outcome_t run_packet(slot_t slot, loop_state_t state, packet_t packet, int span_ms = -1);
      outcome_t result;
      program_run run;
      word_t ep;
      word_t ef;
      word_t ed;
      word_t len;
      word_t period;
      word_t period_inverse;
      word_t frequency_error;
      word_t t1, t2, t3, t4, t5, t6, t7, t8, a1, w1, w2, c1, ck, aid_rate, zf, y;
      word_t f;
      word_t span, span_length, span_keep, spread;
      int loop_type;
      /* verilator no_inline_task */
      run = new();
      result = '{default: 0};
      loop_type = int'(slot[0][2:0]);
      ep = packet.disc_valid.pll ? scaled(int'(packet.pll_error), 16) : 32'd0;
      ef = packet.disc_valid.fll ? scaled(int'(packet.fll_error), 16) : 32'd0;
      ed = packet.disc_valid.dll && slot[0][DllEnableBit] ? scaled(int'(packet.dll_error), 15) : 32'd0;
      len = round_real(real'(packet.length_ms));
      if (loop_type > 2) begin
        result.unsupported = 1;
        return result;
      end

      // Spread operands m, l and k
      if (span_ms >= 0 && span_ms != int'(packet.length_ms)) begin
        span = round_real(real'(span_ms));
        span_length = len;
        span_keep = 32'd0;
      end else begin
        span = 32'h3F80_0000;
        span_length = 32'd0;
        span_keep = 32'h3F80_0000;
      end

      // Program heads
      period = run.fmul(len, ConstMs);
      if (loop_type == 0) begin
        period_inverse = run.frcp(period);
        frequency_error = run.fmul(ef, period_inverse);
      end else begin
        period_inverse = run.frcp(run.fmul(period, span));
        frequency_error = run.fmul(run.fmul(ef, span), period_inverse);
        spread = run.fadd(span_keep, run.fmul(run.fmul(period, span_length), period_inverse));
      end
      case (loop_type)
        0: begin
          t1 = run.fmul(slot[2], frequency_error);
          t2 = run.fmul(slot[1], frequency_error);
          result.next.rate = run.fadd(state.rate, t1);
          t3 = run.fmul(period, result.next.rate);
          w1 = run.fadd(state.frequency, t3);
          result.next.frequency = run.fadd(w1, t2);
          f = result.next.frequency;
        end
        1: begin
          t1 = run.fmul(slot[4], ep);
          t2 = run.fmul(slot[6], frequency_error);
          t3 = run.fmul(run.fmul(slot[3], ep), spread);
          w1 = run.fadd(state.frequency, t1);
          result.next.frequency = run.fadd(w1, t2);
          f = run.fadd(result.next.frequency, t3);
          result.next.rate = state.rate;
        end
        default: begin
          t1 = run.fmul(slot[5], ep);
          t2 = run.fmul(slot[9], frequency_error);
          a1 = run.fadd(state.rate, t1);
          result.next.rate = run.fadd(a1, t2);
          t3 = run.fmul(slot[4], ep);
          t4 = run.fmul(slot[6], frequency_error);
          w1 = run.fadd(state.frequency, t3);
          w2 = run.fadd(w1, t4);
          t5 = run.fmul(period, result.next.rate);
          result.next.frequency = run.fadd(w2, t5);
          t6 = run.fmul(run.fmul(slot[3], ep), spread);
          f = run.fadd(result.next.frequency, t6);
        end
      endcase

      t7 = run.fmul(slot[10], ed);
      result.next.bias = run.fadd(state.bias, t7);
      t8 = run.fmul(slot[7], ed);
      c1 = run.fadd(result.next.bias, t8);
      ck = run.fmul(c1, ConstRate);
      aid_rate = run.fmul(slot[8], ConstRate);
      zf = run.fmul(aid_rate, f);
      result.code_doppler = run.fadd(ck, zf);
      y = run.fmul(f, ConstRate);
      result.carrier = f;
      result.carrier_freq = to_integer(y, 1'b0);
      result.code_rate = to_integer(result.code_doppler, 1'b1);
      result.fault = run.fault;
      return result;
    endfunction



    // One packet job on the channel's full loop state, switch programs included. A job that faults
    // keeps the state words that its switch program stored before the fault. The Kalman step covers
    // the next interval, of the packet's own length unless another is given. An NH phase is given
    // when the next interval runs under the other slot, and then sets the wait before it.
    static function outcome_t run_job(slot_t slot, word_t glob[9], int loop_type, int spacing_sixteenths,
                                         inout word_t words[32], inout bit kalman_active, input packet_t packet,
                                         input int next_length_ms = -1, input int next_nh_phase = -1);
      outcome_t result;
      program_run run;
      word_t next_words[32];
      word_t ep;
      word_t len;
      word_t lenn;
      word_t wait_ms;
      word_t spacing;
      word_t hist3, hist2, hist1, lead2, lead1, tail;
      int span_ms;
      slot_t cb_slot;
      loop_state_t state;
      /* verilator no_inline_task */
      result = '{default: 0};
      if (loop_type > 3) begin
        result.unsupported = 1;
        return result;
      end
      run = new();
      next_words = words;
      ep = packet.disc_valid.pll ? scaled(int'(packet.pll_error), 16) : 32'd0;
      len = round_real(real'(packet.length_ms));
      lenn = next_length_ms < 0 ? len : round_real(real'(next_length_ms));
      wait_ms = 32'd0;
      span_ms = next_length_ms < 0 ? int'(packet.length_ms) : next_length_ms;
      if (next_length_ms >= 0 && next_nh_phase >= 0) begin
        wait_ms = round_real(real'(interval_wait(packet.epoch, next_nh_phase, next_length_ms)));
        span_ms += interval_wait(packet.epoch, next_nh_phase, next_length_ms);
      end
      spacing = round_real(real'(spacing_sixteenths) / 16.0);
      if (packet.length_ms < 2) begin
        hist3 = 32'h3F00_0000;
        hist2 = 32'h3F00_0000;
        hist1 = 32'd0;
        lead2 = 32'h3F00_0000;
        lead1 = 32'h3F80_0000;
        tail = 32'd0;
      end else begin
        hist3 = 32'd0;
        hist2 = round_real(real'(packet.length_ms + 2) / 2.0);
        hist1 = round_real(real'(packet.length_ms - 2) / 2.0);
        lead2 = 32'd0;
        lead1 = hist2;
        tail = round_real(real'(packet.length_ms) / 2.0);
      end
      if (loop_type == 3) begin
        if (!kalman_active) begin
          model_kalmanenter(words, slot, glob, packet, ep, len, lenn, wait_ms, spacing, hist3, hist2, hist1, lead2, lead1, tail, run,
                            next_words, result);
          if (run.fault) begin
            result.fault = 1;
            return result;
          end
          words = next_words;
        end
        model_kalman(words, slot, glob, packet, ep, len, lenn, wait_ms, spacing, hist3, hist2, hist1, lead2, lead1, tail, run,
                     next_words, result);
        result.fault = run.fault;
        if (!run.fault) begin
          words = next_words;
          kalman_active = 1;
        end
        return result;
      end
      if (kalman_active) begin
        model_kalmanleave(words, slot, glob, packet, ep, len, lenn, wait_ms, spacing, hist3, hist2, hist1, lead2, lead1, tail, run,
                          next_words, result);
        if (run.fault) begin
          result.fault = 1;
          return result;
        end
        words = next_words;
      end
      cb_slot = slot;
      cb_slot[0][2:0] = 3'(loop_type);
      state = '{frequency: words[0], rate: words[1], bias: words[2]};
      result = run_packet(cb_slot, state, packet, span_ms);
      if (!result.fault) begin
        words[0] = result.next.frequency;
        words[1] = result.next.rate;
        words[2] = result.next.bias;
        kalman_active = 0;
      end
      return result;
    endfunction

  endclass

  function automatic loop_state_t run_seed(slot_t slot, output bit fault);
    loop_state_t state;
    program_run run;
    word_t v0;
    word_t t;
    run = new();
    state.frequency = run.fmul(run.note(from_integer(slot[SlotCarrierFreqIndex], 1'b0)), ConstHz);
    v0 = run.fmul(run.note(from_integer(slot[SlotCodeRateIndex], 1'b1)), ConstHz);
    t = run.fmul(slot[8], state.frequency);
    state.bias = run.fsub(v0, t);
    state.rate = 32'd0;
    fault = run.fault;
    return state;
  endfunction

  // Closed-loop impulse response of the carrier loop with the engine's timing
  function automatic real realized_bandwidth(real g1, real g2, real g3, real period, real wait_time,
                                             int updates, output bit stable);
    real u_old;
    real u_last;
    real start_phase;
    real rate;
    real frequency;
    real sum;
    real mean_phase;
    real error;
    real output_rate;
    u_old = 0.0;
    u_last = 0.0;
    start_phase = 0.0;
    rate = 0.0;
    frequency = 0.0;
    sum = 0.0;
    mean_phase = 0.0;
    for (int k = 0; k < updates; k++) begin
      mean_phase = start_phase + u_old * (wait_time - wait_time * wait_time / (2.0 * period))
                   + u_last * (period - wait_time) * (period - wait_time) / (2.0 * period);
      start_phase = start_phase + u_old * wait_time + u_last * (period - wait_time);
      error = (k == 0 ? 1.0 : 0.0) - mean_phase;
      rate = rate + g3 * error;
      frequency = frequency + period * rate + g2 * error;
      output_rate = frequency + g1 * error;
      u_old = u_last;
      u_last = output_rate;
      sum += mean_phase * mean_phase;
    end
    stable = (mean_phase < 1.0e-9 && mean_phase > -1.0e-9);
    return sum / (2.0 * period);
  endfunction

  // Gains for a programmed bandwidth, found by bisection on the loop scale
  function automatic void design_pll(int order, real bandwidth, real period, real wait_time,
                                     output real g1, output real g2, output real g3);
    real low;
    real high;
    real middle;
    real realized;
    bit stable;
    low = 0.0;
    high = bandwidth * period;
    for (int i = 0; i < 40; i++) begin
      pll_gains(order, high, period, g1, g2, g3);
      realized = realized_bandwidth(g1, g2, g3, period, wait_time, 4000, stable);
      if (!stable || realized > bandwidth) break;
      high = high * 2.0;
    end
    for (int i = 0; i < 60; i++) begin
      middle = (low + high) / 2.0;
      pll_gains(order, middle, period, g1, g2, g3);
      realized = realized_bandwidth(g1, g2, g3, period, wait_time, 4000, stable);
      if (!stable || realized > bandwidth) high = middle;
      else low = middle;
    end
    pll_gains(order, low, period, g1, g2, g3);
  endfunction

  function automatic void pll_gains(int order, real scale, real period, output real g1,
                                    output real g2, output real g3);
    if (order == 3) begin
      g1 = 2.4 * scale / period;
      g2 = 1.1 * scale * scale / period;
      g3 = scale * scale * scale / (period * period);
    end else begin
      g1 = 1.414 * scale / period;
      g2 = scale * scale / period;
      g3 = 0.0;
    end
  endfunction


  // Handoff program, from the equations of the loop document
  localparam word_t ConstDopplerGain = 32'h4469_8000;
  localparam word_t ConstCodeGain = 32'h3FA0_0000;
  localparam word_t ConstCodeDoppler = 32'h2FE9_A67B;
  localparam word_t ConstChipScale = 32'h4B80_0000;
  localparam word_t ConstCodeRate = 32'h3FE9_A67B;
  localparam word_t ConstCodeChips = 32'h461F_D800;
  localparam word_t ConstOne = 32'h3F80_0000;
  localparam word_t ConstLeadEven = 32'h3FA0_0000;
  localparam word_t ConstLeadOdd = 32'h3FE0_0000;

  function automatic word_t power_float(logic [31:0] power);
    return from_integer({1'b0, power[31:1]}, 1'b0);
  endfunction

  // Centroid (y+ - y-) / (y- + y0 + y+ + 1), before its gain
  function automatic word_t peak_offset(program_run run, logic [31:0] lower, logic [31:0] centre,
                                        logic [31:0] upper);
    word_t y_lower, y_centre, y_upper, denominator;
    y_lower = power_float(lower);
    y_centre = power_float(centre);
    y_upper = power_float(upper);
    denominator = run.fadd(run.fadd(run.fadd(y_lower, y_upper), y_centre), ConstOne);
    return run.fmul(run.fsub(y_upper, y_lower), run.frcp(denominator));
  endfunction

  function automatic logic clamped(word_t value);
    return value == 32'h7FFF_FFFF || value == 32'h8000_0000;
  endfunction

  function automatic handoff_result_t handoff_reference(handoff_request_t request);
    handoff_result_t answer;
    program_run run;
    longint unsigned elapsed;
    int unsigned whole_chips;
    word_t code_offset, doppler, drift, drift_float, carrier_word, code_word;
    word_t code_doppler, twice, inverse, shrink, left_word, period_word;
    int unsigned chips_left;
    longint left, correction, advance, whole_samples, spare;
    run = new();
    answer = '0;
    answer.channel = request.channel;
    answer.task_num = request.task_num;
    answer.start_time = request.start_time;
    answer.fault = 1'b1;
    if (request.start_time <= request.result.snapshot_time) return answer;
    elapsed = request.start_time - request.result.snapshot_time;
    if (elapsed >= 64'd1 << 24 || request.result.lag >= CodeLength) return answer;

    // Integer part: the chip at the snapshot from the epoch sample, then whole chips at the nominal
    // two samples per chip
    whole_chips = int'((elapsed % (2 * CodeLength)) / 2) + (CodeLength - int'(request.result.lag));

    // Binary32 part: interpolation, with the sum after the epoch sample as the chip before, and
    // Doppler drift
    code_offset = run.fmul(peak_offset(run, request.result.late_power, request.result.peak_power,
                                       request.result.early_power), ConstCodeGain);
    doppler = run.fmul(peak_offset(run, request.result.below_power, request.result.peak_power,
                                   request.result.above_power), ConstDopplerGain);
    doppler = run.fadd(run.fmul(from_integer(request.result.carrier_freq, 1'b0), ConstHz), doppler);
    carrier_word = to_integer(run.fmul(doppler, ConstRate), 1'b0);
    code_word = to_integer(run.fmul(doppler, ConstCodeRate), 1'b1);
    drift = run.fmul(from_integer(32'(elapsed), 1'b0), run.fmul(doppler, ConstCodeDoppler));
    drift = run.fadd(drift, code_offset);
    drift_float = run.fadd(drift, elapsed[0] ? ConstLeadOdd : ConstLeadEven);
    drift = to_integer(run.fmul(drift_float, ConstChipScale), 1'b0);

    // Chips from the start to the next epoch, and their Doppler share in samples
    chips_left = CodeLength - (whole_chips % CodeLength);
    code_doppler = run.fmul(doppler, ConstCodeDoppler);
    twice = run.fadd(code_doppler, code_doppler);
    inverse = run.frcp(run.fadd(twice, ConstOne));
    shrink = run.fmul(run.fadd(twice, twice), inverse);
    left_word = run.fmul(run.fsub(run.fmul(from_integer(32'(chips_left), 1'b0), ConstChipScale),
                                  run.fmul(drift_float, ConstChipScale)), shrink);
    left_word = to_integer(left_word, 1'b0);
    period_word = to_integer(run.fmul(run.fmul(shrink, ConstCodeChips), ConstChipScale), 1'b0);
    if (run.fault || clamped(drift) || clamped(left_word) || clamped(period_word)) return answer;

    // Wrap the chips left into one period, then round the samples up
    left = (longint'(chips_left) <<< 24) - longint'(signed'(drift));
    correction = longint'(signed'(left_word));
    if (left < 0) begin
      left += longint'(CodeLength) <<< 24;
      correction += longint'(signed'(period_word));
    end else if (left >= (longint'(CodeLength) <<< 24)) begin
      left -= longint'(CodeLength) <<< 24;
      correction -= longint'(signed'(period_word));
    end
    advance = 2 * left - correction;
    whole_samples = (advance + (longint'(1) <<< 24) - 1) >>> 24;
    spare = (whole_samples <<< 24) - advance;
    answer.fault = 1'b0;
    answer.start_time = request.start_time + 64'(whole_samples);
    answer.carrier_freq = carrier_word;
    answer.code_rate = code_word;
    answer.code_chip = '0;
    answer.code_fraction = 32'(spare) <<< 7;
    return answer;
  endfunction

endpackage
