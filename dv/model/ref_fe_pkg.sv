// Reference model of the front-end conditioner

package ref_fe_pkg;
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_env_pkg::*;

  // Ticks are numbered from the hardware reset. The alignment locks on the delayed stream, so the
  // sample entering the delay line in tick n is model sample n + offset + FeBlankDelay. The front
  // end must send no overrun or one-antenna strobe while the model runs.
  class ref_fe_model extends chp_subscriber;
    chp_fe_model fe;
    int num_antennas;
    bit aligned;
    longint offset;

    // Register settings as they stand at the next tick
    bit dc_enable = 1;
    bit gain_freeze;
    int dc_shift = int'(FeDcShiftReset);
    int gain_target = int'(FeGainTargetReset);
    int gain_shift = int'(FeLoopShiftReset);
    bit blank_enable;
    int blank_threshold = int'(FeThresholdReset);
    int hold_before = int'(FeHoldBeforeReset);
    int hold_after = int'(FeHoldAfterReset);
    int blank_window = int'(FeWindowReset);
    bit histogram_freeze;

    longint dc[2][2];
    int y_history[2][2][4];
    bit blank_history[2][2];
    int gain[2];
    int large_count[2];
    int block_ticks[2];

    // Delay line of each antenna, oldest first, packed as blank mark, I and Q
    logic [8:0] line[2][$];
    int hold_count[2];
    longint gain_valid_from[2];
    longint next_tick;

    // Samples seen before the alignment is known and decimated samples still to come, packed as
    // antenna 0 I and Q, then antenna 1 I and Q
    logic [15:0] waiting[$];
    logic [15:0] waiting_decimated[$];
    logic [15:0] decimated_expected[$];

    // Duty windows and histogram bins, counted from reset
    int window_position;
    int window_blanked[2];
    int duty[2];
    longint histogram[2][FeHistogramBins];

    // Decimated samples of antenna 0 as stored bytes, by the tick that formed them, while recording
    bit record_decimated;
    logic [7:0] decimated_byte[longint];
    bit decimated_blanked[longint];

    int ticks_checked;
    int decimated_checked;
    int gain_checked;
    int blocks;
    int blanked;
    int blanked_on[2];
    int errors;
    int gain_codes_seen[8];

    function new(chp_fe_model fe, int num_antennas);
      this.fe = fe;
      this.num_antennas = num_antennas;
      reset();
    endfunction

    function void reset();
      aligned = 0;
      dc_enable = 1;
      gain_freeze = 0;
      dc_shift = int'(FeDcShiftReset);
      gain_target = int'(FeGainTargetReset);
      gain_shift = int'(FeLoopShiftReset);
      blank_enable = 0;
      blank_threshold = int'(FeThresholdReset);
      hold_before = int'(FeHoldBeforeReset);
      hold_after = int'(FeHoldAfterReset);
      blank_window = int'(FeWindowReset);
      histogram_freeze = 0;
      window_position = 0;
      foreach (window_blanked[a]) begin
        window_blanked[a] = 0;
        duty[a] = 0;
      end
      clear_histogram();
      record_decimated = 0;
      decimated_byte.delete();
      decimated_blanked.delete();
      foreach (dc[a, c]) dc[a][c] = 0;
      foreach (y_history[a, c, n]) y_history[a][c][n] = 0;
      foreach (blank_history[a, n]) blank_history[a][n] = 0;
      foreach (gain[a]) begin
        gain[a] = int'(FeGainReset) << 13;
        large_count[a] = 0;
        block_ticks[a] = 0;
        gain_valid_from[a] = 0;
        hold_count[a] = 0;
        line[a].delete();
        repeat (FeBlankDelay) line[a].push_back('0);
      end
      next_tick = 0;
      waiting.delete();
      waiting_decimated.delete();
      decimated_expected.delete();
    endfunction

    virtual function void hardware_reset();
      reset();
    endfunction

    function void mismatch(string message);
      errors++;
      chp_report::error("fe model", message);
    endfunction

    // Host writes to the front-end window, applied between ticks
    function void write_gain(int antenna, int code);
      gain[antenna] = code << 13;
      gain_valid_from[antenna] = next_tick + 4;
    endfunction

    function void clear_histogram();
      foreach (histogram[a, b]) histogram[a][b] = 0;
    endfunction

    // Saturating bin count as the host reads it
    function logic [31:0] histogram_bin(int antenna, int bin);
      return histogram[antenna][bin] > longint'(32'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(histogram[antenna][bin]);
    endfunction

    // Blanked samples of a capture that starts at a tick and holds a number of decimated samples
    function int capture_blanked(longint start, int length, output int missing);
      int count = 0;
      missing = 0;
      for (int m = 0; m < length; m++) begin
        longint n = start + 2 * longint'(m);
        if (!decimated_blanked.exists(n)) missing++;
        else if (decimated_blanked[n]) count++;
      end
      return count;
    endfunction

    function void align(longint offset);
      this.offset = offset;
      aligned = 1;
      while (waiting.size() > 0) tick(waiting.pop_front());
      while (waiting_decimated.size() > 0) check_decimated(waiting_decimated.pop_front());
    endfunction

    virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
      if (longint'(index) != next_tick + waiting.size())
        mismatch($sformatf("tick %0d, expected %0d", index, next_tick + waiting.size()));
      if (!aligned) waiting.push_back({i0, q0, i1, q1});
      else tick({i0, q0, i1, q1});
    endfunction

    static function int clamp(int value, int low, int high);
      return value < low ? low : value > high ? high : value;
    endfunction

    function bit is_large(int code);
      return code >= 4 || code <= -5;
    endfunction

    static function int magnitude(int code);
      return code >= 0 ? code : -1 - code;
    endfunction

    static function int part(logic [15:0] packed_samples, int index);
      return int'($signed(packed_samples[15-4*index-:4]));
    endfunction

    function void tick(logic [15:0] observed);
      longint model_sample = next_tick + offset + longint'(FeBlankDelay);
      int decimated[4];

      for (int a = 0; a < num_antennas; a++) begin
        int x[2];
        int y[2];
        int ticked[2];
        int code;
        bit hit;
        bit blank;
        logic [8:0] leaving;
        if (model_sample < 0 || model_sample >= fe.history_i[a].size()) begin
          mismatch($sformatf("tick %0d: no driven code for model sample %0d", next_tick, model_sample));
          return;
        end
        x[0] = int'(fe.history_i[a][model_sample]);
        x[1] = int'(fe.history_q[a][model_sample]);

        // Correct with the estimate before this sample, then update the estimate
        for (int c = 0; c < 2; c++) begin
          y[c] = clamp(x[c] - int'((dc[a][c] + 32768) >>> 16), -8, 7);
          if (dc_enable) dc[a][c] = dc[a][c] + (((longint'(x[c]) <<< 16) - dc[a][c]) >>> dc_shift);
          else dc[a][c] = 0;
        end

        // Count the entering samples by magnitude
        if (!histogram_freeze) begin
          histogram[a][magnitude(y[0])]++;
          histogram[a][magnitude(y[1])]++;
        end

        // Mark pulse hits and their hold-offs
        hit = blank_enable && (magnitude(y[0]) >= blank_threshold || magnitude(y[1]) >= blank_threshold);
        if (hit) begin
          for (int n = FeBlankDelay - hold_before; n < FeBlankDelay; n++) line[a][n][8] = 1'b1;
          if (hold_after > hold_count[a]) hold_count[a] = hold_after;
        end else if (hold_count[a] > 0) begin
          // Blanking cleared during a hold-off after a hit is left open by the front-end document
          if (!blank_enable) mismatch($sformatf("tick %0d antenna %0d: blanking cleared in a hold-off", next_tick, a));
          hold_count[a]--;
          hit = 1;
        end

        // Shift the delay line
        leaving = line[a].pop_front();
        line[a].push_back({hit, 4'(y[0]), 4'(y[1])});
        blank = leaving[8];
        ticked[0] = blank ? 0 : int'($signed(leaving[7:4]));
        ticked[1] = blank ? 0 : int'($signed(leaving[3:0]));
        if (blank) begin
          blanked++;
          blanked_on[a]++;
          window_blanked[a]++;
        end

        // Check the ticked sample and filter it
        for (int c = 0; c < 2; c++) begin
          if (ticked[c] != part(observed, 2 * a + c))
            mismatch($sformatf("tick %0d antenna %0d %s: %0d, expected %0d (blanked %0d)", next_tick, a,
                               c == 0 ? "I" : "Q", part(observed, 2 * a + c), ticked[c], blank));
          y_history[a][c][0] = y_history[a][c][1];
          y_history[a][c][1] = y_history[a][c][2];
          y_history[a][c][2] = y_history[a][c][3];
          y_history[a][c][3] = ticked[c];
          decimated[2*a+c] = (y_history[a][c][0] + 3 * y_history[a][c][1] + 3 * y_history[a][c][2] +
                              y_history[a][c][3] + 4) >>> 3;
        end
        blank_history[a][0] = blank_history[a][1];
        blank_history[a][1] = blank;
        if (blank_history[a][0] || blank_history[a][1]) begin
          decimated[2*a] = 0;
          decimated[2*a+1] = 0;
        end

        // The gain code that quantized the entering sample
        code = gain[a] >> 13;
        if (next_tick >= gain_valid_from[a]) begin
          gain_checked++;
          if (int'(fe.history_gain[a][model_sample]) != code)
            mismatch($sformatf("tick %0d antenna %0d: gain code %0d, expected %0d", next_tick, a,
                               fe.history_gain[a][model_sample], code));
        end
        gain_codes_seen[int'(fe.history_gain[a][model_sample])]++;

        // Count unblanked ticks and step the gain at the end of a block
        if (!blank) begin
          for (int c = 0; c < 2; c++) if (is_large(ticked[c])) large_count[a]++;
          block_ticks[a]++;
          if (block_ticks[a] == int'(FeBlockSamples)) begin
            block_ticks[a] = 0;
            if (a == 0) blocks++;
            if (!gain_freeze) begin
              gain[a] = clamp(gain[a] - ((large_count[a] - gain_target) >>> gain_shift), 0, 65535);
              gain_valid_from[a] = next_tick + 4;
            end
            large_count[a] = 0;
          end
        end
      end
      if (num_antennas == 1) begin
        decimated[2] = decimated[0];
        decimated[3] = decimated[1];
      end
      if (next_tick % 2 == 1)
        decimated_expected.push_back({4'(decimated[0]), 4'(decimated[1]), 4'(decimated[2]), 4'(decimated[3])});
      if (next_tick % 2 == 1 && record_decimated) begin
        decimated_byte[next_tick] = {4'(decimated[1]), 4'(decimated[0])};
        decimated_blanked[next_tick] = blank_history[0][0] || blank_history[0][1];
      end

      // Publish the duty at the last tick of a window
      if (window_position >= blank_window - 1) begin
        for (int a = 0; a < num_antennas; a++) begin
          duty[a] = window_blanked[a];
          window_blanked[a] = 0;
        end
        window_position = 0;
      end else begin
        window_position++;
      end
      ticks_checked++;
      next_tick++;
    endfunction

    // Decimated samples of the core's sample interface
    virtual function void decimated(sample_t i0, sample_t q0, sample_t i1, sample_t q1);
      if (!aligned) waiting_decimated.push_back({i0, q0, i1, q1});
      else check_decimated({i0, q0, i1, q1});
    endfunction

    function void check_decimated(logic [15:0] observed);
      logic [15:0] expected;
      if (decimated_expected.size() == 0) begin
        mismatch("decimated sample before its tick");
        return;
      end
      expected = decimated_expected.pop_front();
      for (int n = 0; n < 2 * num_antennas; n++) begin
        if (part(observed, n) != part(expected, n)) begin
          mismatch($sformatf("decimated sample %0d component %0d: %0d, expected %0d", decimated_checked, n,
                             part(observed, n), part(expected, n)));
          break;
        end
      end
      decimated_checked++;
    endfunction

    function string summary();
      return $sformatf("%0d ticks (%0d blanked), %0d decimated samples, %0d gain codes over %0d blocks checked",
                       ticks_checked, blanked, decimated_checked, gain_checked, blocks);
    endfunction
  endclass
endpackage
