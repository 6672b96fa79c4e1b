// Behavioural reference of the IDU for its unit test

package idu_ref_pkg;
  import chp_pkg::*;

  localparam int NormalBits = 20;
  localparam int NbpShift = AccWidth - 20;

  typedef struct {
    int data_ms;
    int pilot_ms;
    int combine;
    bit pll_dot;
    bit fll_two_quadrant;
    bit dump_record;
    int phase_lock_shift;
    int frequency_lock_shift;
    int phase_lock_threshold;
    int frequency_lock_threshold;
    int cn0_shift;
    int code_lock_threshold;
    int nh_phase;
    int symbol_shift;
    int stage;
    bit nh_known;
    int data_ms_override;
    int pilot_ms_override;
    int combine_override;
    bit restart;
  } slot_cfg_t;

  typedef struct {
    longint re;
    longint im;
  } complex_t;

  // Apply one page word to a slot as the configuration bus does
  function automatic slot_cfg_t slot_apply(slot_cfg_t slot, int word, bit [31:0] data);
    slot_cfg_t s;
    s = slot;
    case (word)
      24: begin
        s.data_ms = int'(data[4:0]);
        s.pilot_ms = int'(data[14:8]);
        s.combine = int'(data[17:16]);
        s.pll_dot = data[19:18] == 2'd1;
        s.fll_two_quadrant = data[21:20] == 2'd1;
        s.dump_record = data[24];
        s.symbol_shift = int'(data[29:25]);
      end
      25: begin
        s.phase_lock_shift = int'(data[3:0]);
        s.frequency_lock_shift = int'(data[7:4]);
      end
      26: begin
        s.phase_lock_threshold = int'($signed(data[15:0]));
        s.frequency_lock_threshold = int'(data[31:16]);
      end
      27: begin
        s.cn0_shift = int'(data[3:0]);
        s.code_lock_threshold = int'(data[31:16]);
      end
      56: begin
        s.stage = int'(data[2:0]);
        s.nh_known = data[5];
        s.data_ms_override = int'(data[12:8]);
        s.pilot_ms_override = int'(data[22:16]);
        s.combine_override = int'(data[25:24]);
      end
      57: s.nh_phase = int'(data[4:0]);
      default: ;
    endcase
    if (word <= 39) s.restart = 1'b1;
    return s;
  endfunction

  function automatic slot_cfg_t slot_after_reset();
    slot_cfg_t s;
    s = '{default: 0};
    s = slot_apply(s, 24, 32'h0001_0101);
    s = slot_apply(s, 25, 32'h0000_0087);
    s = slot_apply(s, 26, 32'h3600_1800);
    s = slot_apply(s, 27, 32'h1A00_0003);
    s = slot_apply(s, 57, 32'h0000_0000);
    s.restart = 1'b0;
    return s;
  endfunction

  function automatic int bit_length(longint unsigned value);
    int length;
    length = 0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) length = i + 1;
    end
    return length;
  endfunction

  function automatic longint unsigned absolute(longint value);
    return (value < 0) ? longint'(-value) : longint'(value);
  endfunction

  function automatic longint scale(longint value, int length);
    if (length > NormalBits) return value >>> (length - NormalBits);
    return value <<< (NormalBits - length);
  endfunction

  // CORDIC as written in the tracking document
  localparam longint AtanTable[16] = '{32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81, 41,
                                       20, 10, 5, 3, 1};

  function automatic void circular(longint x_in, longint y_in, output int angle,
                                   output longint magnitude);
    longint x;
    longint y;
    longint z;
    longint x_next;
    x = x_in * 4;
    y = y_in * 4;
    z = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      z = 131072;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + AtanTable[i];
      end else begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - AtanTable[i];
      end
      x = x_next;
    end
    z = ((z + 2) >>> 2) & 64'hFFFF;
    angle = (z >= 32768) ? int'(z) - 65536 : int'(z);
    magnitude = x >>> 2;
  endfunction

  function automatic int linear(longint x_in, longint y_in);
    longint divisor;
    longint y;
    longint z;
    divisor = x_in * 4;
    y = y_in * 4;
    z = 0;
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        y = y - (divisor >>> i);
        z = z + (longint'(1) << (15 - i));
      end else begin
        y = y + (divisor >>> i);
        z = z - (longint'(1) << (15 - i));
      end
    end
    return int'(z);
  endfunction

  // Ratio y/x with its own normalization, 0 for a zero divisor
  function automatic int ratio(longint x, longint y);
    int length;
    longint unsigned largest;
    if (x == 0) return 0;
    largest = (absolute(x) > absolute(y)) ? absolute(x) : absolute(y);
    length = bit_length(largest);
    return linear(scale(x, length), scale(y, length));
  endfunction

  function automatic int wrap16(longint value);
    longint wrapped;
    wrapped = value & 64'hFFFF;
    return (wrapped >= 32768) ? int'(wrapped) - 65536 : int'(wrapped);
  endfunction

  function automatic int saturate16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic int log_table(int f);
    return int'($floor(1024.0 * $ln(1.0 + real'(f) / 64.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic int lg(longint value);
    int e;
    int f;
    e = bit_length(longint'(value)) - 1;
    if (e >= 6) f = int'((value >> (e - 6)) & 63);
    else f = int'((value << (6 - e)) & 63);
    return 1024 * e + log_table(f);
  endfunction

  // Largest interval sum seen, which must stay inside the 36-bit packet fields
  longint largest_sum;

  function automatic longint track_sum(longint value);
    if (absolute(value) > largest_sum) largest_sum = absolute(value);
    return value;
  endfunction

  function automatic int smooth(int state, int sample, int shift);
    return state + ((sample - state) >>> shift);
  endfunction

  // Lock smoothing shift of an interval: the field less floor(log2(length in ms)), but not below 3
  // or the field itself
  function automatic int interval_shift(int shift, int length);
    int reduced;
    reduced = shift;
    for (int span = 2; span <= length; span *= 2) reduced--;
    if (reduced < 3) reduced = (shift < 3) ? shift : 3;
    return reduced;
  endfunction

  typedef struct {
    bit known;
    int generation;
    int task_num;
    bit running;
    bit after_end;
    bit fll_ready;
    int periods;
    bit block_running;
    complex_t sum[3];
    complex_t segment[3];
    complex_t block_sum;
    longint block_power;
    int theta_prev;
    int phase_filter;
    int frequency_filter;
    int mu;
    bit mu_valid;
    int cn0;
    lock_flags_t locks;
    bit pair_known;
    int pair_theta;
    longint pair_epoch;
    bit pair_slave;
    bit symbol_running;
    bit symbol_first;
    longint symbol_sum;
    int grid;
    bit search_running;
    int search_periods;
    longint search_energy;
    longint search_re[20];
    longint search_im[20];
    longint search_power[20];
  } channel_state_t;

  class idu_model;
    int num_channels;
    int num_antennas;
    slot_cfg_t slots[MaxChannels][2];
    channel_state_t channels[MaxChannels];
    bit [9:0] nh10;
    bit [19:0] nh20;
    int record_sequence;
    int debug_channel = -1;
    longint discarded;
    int nh20_threshold;
    int nh20_periods;
    longint packets_sent;
    packet_t packets[$];
    record_t records[$];
    event_t events[$];
    symbol_t symbols[$];
    // Channel whose dump produced each expected record
    int record_channels[$];
    int abort_drops;
    bit stale[MaxChannels];
    int stale_task[MaxChannels];
    int stale_drops;

    function new(int num_channels, int num_antennas);
      this.num_channels = num_channels;
      this.num_antennas = num_antennas;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < MaxChannels; c++) begin
        slots[c][0] = slot_after_reset();
        slots[c][1] = slot_after_reset();
        channels[c] = '{default: 0};
      end
      record_sequence = 0;
      discarded = 0;
      nh20_threshold = 152;
      nh20_periods = 4;
      packets_sent = 0;
      packets.delete();
      records.delete();
      events.delete();
      symbols.delete();
      record_channels.delete();
      abort_drops = 0;
      stale_drops = 0;
      for (int c = 0; c < MaxChannels; c++) stale[c] = 0;
    endfunction

    function void copy(int channel, bit slot);
      slots[channel][slot] = slots[channel][!slot];
      slots[channel][slot].restart = 1'b0;
    endfunction

    function void write(int channel, bit slot, int word, bit [31:0] data);
      slots[channel][slot] = slot_apply(slots[channel][slot], word, data);
    endfunction

    // Forget the channel and drop what it still had queued
    function void abort(int channel);
      stale[channel] = channels[channel].known;
      stale_task[channel] = channels[channel].task_num;
      channels[channel].known = 1'b0;
      for (int i = symbols.size() - 1; i >= 0; i--) begin
        if (int'(symbols[i].channel) == channel) symbols.delete(i);
      end
      for (int i = packets.size() - 1; i >= 0; i--) begin
        if (int'(packets[i].channel) == channel) begin
          packets.delete(i);
          packets_sent--;
          abort_drops++;
        end
      end
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (int'(events[i].channel) == channel) events.delete(i);
      end
      for (int i = records.size() - 1; i >= 0; i--) begin
        if (record_channels[i] == channel) begin
          records.delete(i);
          record_channels.delete(i);
        end
      end
    endfunction

    function int data_length(int ms);
      if (ms >= 20) return 20;
      if (ms >= 10) return 10;
      if (ms >= 5) return 5;
      if (ms >= 2) return 2;
      return 1;
    endfunction

    function int pilot_length(int ms);
      if (ms >= 100) return 100;
      if (ms >= 80) return 80;
      if (ms >= 60) return 60;
      if (ms >= 40) return 40;
      if (ms >= 20) return 20;
      if (ms >= 10) return 10;
      if (ms >= 5) return 5;
      if (ms >= 4) return 4;
      if (ms >= 2) return 2;
      return 1;
    endfunction

    // Process one dump in arrival order
    function void dump(dump_t d);
      slot_cfg_t cfg;
      int c;
      bit fresh;
      bit restart;
      int phase;
      int k;
      int j;
      int length;
      bit pilot_only;
      bit has_data;
      bit has_pilot;
      bit decide;
      bit grid_start;
      bit grid_end;
      int periods;
      bit interval_start;
      bit in_interval;
      bit interval_end;
      bit fll_valid;
      bit in_block;
      bit block_end;
      complex_t data[3];
      complex_t pilot[3];
      complex_t q;
      int data_sign;
      int pilot_sign;
      int data_ms;
      int pilot_ms;
      int combine;
      bit searching;
      bit coarse;
      int grid;

      c = int'(d.channel);
      cfg = slots[c][d.generation[0]];
      if (stale[c] && !d.slave && int'(d.task_num) == stale_task[c]) begin
        stale_drops++;
        return;
      end
      stale[c] = 0;

      if (cfg.dump_record) begin
        record_t r;
        r = '0;
        r.header.record_type = RecordDump;
        r.header.channel = 8'(d.channel);
        r.header.generation = d.generation;
        r.header.task_num = d.task_num;
        r.header.sequence_num = 16'(record_sequence);
        r.header.flags = {14'd0, d.last, d.slave};
        r.time_stamp = d.sample_time;
        r.payload = 384'({16'(d.sums.noise.im >>> 12), 16'(d.sums.noise.re >>> 12), d.epoch[15:0],
                          d.sums.data_early, d.sums.data_prompt, d.sums.data_late,
                          d.sums.pilot_early, d.sums.pilot_prompt, d.sums.pilot_late});
        records.push_back(r);
        record_channels.push_back(c);
        record_sequence++;
      end

      // Stage overrides and the coarse mode
      data_ms = cfg.data_ms_override != 0 ? cfg.data_ms_override : cfg.data_ms;
      pilot_ms = cfg.pilot_ms_override != 0 ? cfg.pilot_ms_override : cfg.pilot_ms;
      combine = cfg.combine_override != 0 ? cfg.combine_override : cfg.combine;
      if (combine == 3) combine = 2;
      length = (combine == 1) ? pilot_length(pilot_ms) : data_length(data_ms);
      searching = !cfg.nh_known && (cfg.stage == 2 || cfg.stage == 3 || cfg.stage == 5);
      coarse = searching && length == 1;
      phase = (cfg.nh_phase >= 20) ? cfg.nh_phase - 20 : cfg.nh_phase;
      grid = (length << 8) | (combine << 6) | (phase << 1) | int'(coarse);

      fresh = !channels[c].known || int'(d.task_num) != channels[c].task_num;
      restart = !fresh && int'(d.generation) != channels[c].generation
          && (cfg.restart || grid != channels[c].grid);
      if (fresh) begin
        channels[c].running = 0;
        channels[c].after_end = 0;
        channels[c].fll_ready = 0;
        channels[c].block_running = 0;
        channels[c].theta_prev = 0;
        channels[c].phase_filter = 0;
        channels[c].frequency_filter = 16384;
        channels[c].mu = 0;
        channels[c].mu_valid = 0;
        channels[c].cn0 = 0;
        channels[c].locks = '0;
      end
      if (fresh) channels[c].symbol_running = 0;
      if (restart && channels[c].symbol_running) begin
        symbols.push_back(make_symbol(d, 1'b1, channels[c].symbol_first, 0));
        channels[c].symbol_running = 0;
      end
      if (restart) begin
        if (channels[c].running) discarded++;
        channels[c].running = 0;
        channels[c].after_end = 0;
        channels[c].block_running = 0;
      end

      // Grid position
      k = int'((longint'(d.epoch) + phase) % 20);
      j = k % 10;
      pilot_only = !coarse && combine == 1;
      has_data = !pilot_only;
      has_pilot = coarse || combine != 0;
      decide = !coarse && ((combine >= 2) || (combine == 0 && length == 20));
      periods = channels[c].running ? channels[c].periods : 0;
      if (length <= 20) begin
        grid_start = (k % length) == 0;
        grid_end = (k % length) == length - 1;
      end else begin
        grid_start = k == 0;
        grid_end = k == 19 && periods == length / 20 - 1;
      end
      interval_start = !channels[c].running && grid_start;
      in_interval = channels[c].running || grid_start;
      interval_end = in_interval && grid_end;
      fll_valid = interval_start ? channels[c].after_end : channels[c].fll_ready;

      // Wipe off the NH codes
      data_sign = nh10[9 - j] ? -1 : 1;
      pilot_sign = nh20[19 - k] ? -1 : 1;
      if (coarse) begin
        longint dr;
        longint di;
        longint pr;
        longint pi;
        dr = longint'(d.sums.data_prompt.re);
        di = longint'(d.sums.data_prompt.im);
        pr = longint'(d.sums.pilot_prompt.re);
        pi = longint'(d.sums.pilot_prompt.im);
        data_sign = 1;
        pilot_sign = (absolute(dr - pr) + absolute(di - pi) > absolute(dr + pr) + absolute(di + pi)) ? -1 : 1;
      end
      data[0] = '{re: data_sign * longint'(d.sums.data_early.re), im: data_sign * longint'(d.sums.data_early.im)};
      data[1] = '{re: data_sign * longint'(d.sums.data_prompt.re), im: data_sign * longint'(d.sums.data_prompt.im)};
      data[2] = '{re: data_sign * longint'(d.sums.data_late.re), im: data_sign * longint'(d.sums.data_late.im)};
      pilot[0] = '{re: pilot_sign * longint'(d.sums.pilot_early.re), im: pilot_sign * longint'(d.sums.pilot_early.im)};
      pilot[1] = '{re: pilot_sign * longint'(d.sums.pilot_prompt.re), im: pilot_sign * longint'(d.sums.pilot_prompt.im)};
      pilot[2] = '{re: pilot_sign * longint'(d.sums.pilot_late.re), im: pilot_sign * longint'(d.sums.pilot_late.im)};
      q = (combine == 0) ? data[1] : pilot[1];
      if (coarse) begin
        q.re = longint'(d.sums.pilot_prompt.re);
        q.im = longint'(d.sums.pilot_prompt.im);
        if (q.re < 0) begin
          q.re = -q.re;
          q.im = -q.im;
        end
      end

      // Coherent sums
      if (in_interval) begin
        for (int t = 0; t < 3; t++) begin
          if (interval_start) channels[c].sum[t] = '{re: 0, im: 0};
          if (has_pilot) begin
            channels[c].sum[t].re = track_sum(channels[c].sum[t].re + pilot[t].re);
            channels[c].sum[t].im = track_sum(channels[c].sum[t].im + pilot[t].im);
          end
          if (interval_start || j == 0) channels[c].segment[t] = data[t];
          else begin
            channels[c].segment[t].re += data[t].re;
            channels[c].segment[t].im += data[t].im;
          end
        end
        if (has_data && (j == 9 || grid_end)) begin
          int symbol;
          symbol = (decide && channels[c].segment[1].re < 0) ? -1 : 1;
          for (int t = 0; t < 3; t++) begin
            channels[c].sum[t].re = track_sum(channels[c].sum[t].re + symbol * channels[c].segment[t].re);
            channels[c].sum[t].im = track_sum(channels[c].sum[t].im + symbol * channels[c].segment[t].im);
          end
        end
      end

      // Soft symbol over the ten dumps of a data symbol
      if (!d.slave && !searching && j == 0) begin
        channels[c].symbol_running = 1;
        channels[c].symbol_first = k == 0;
        channels[c].symbol_sum = data[1].re;
      end else if (channels[c].symbol_running) begin
        channels[c].symbol_sum += data[1].re;
      end
      if (channels[c].symbol_running && j == 9) begin
        longint value;
        value = channels[c].symbol_sum >>> cfg.symbol_shift;
        if (value > 127) value = 127;
        if (value < -127) value = -127;
        symbols.push_back(make_symbol(d, 1'b0, channels[c].symbol_first, int'(value)));
        channels[c].symbol_running = 0;
      end

      // C/N0 block
      in_block = channels[c].block_running || j == 0;
      block_end = in_block && j == 9;
      if (in_block) begin
        if (j == 0) begin
          channels[c].block_sum = q;
          channels[c].block_power = q.re * q.re + q.im * q.im;
        end else begin
          channels[c].block_sum.re += q.re;
          channels[c].block_sum.im += q.im;
          channels[c].block_power += q.re * q.re + q.im * q.im;
        end
      end

      if (c == debug_channel) begin
        $display("model ch %0d ep %0d gen %0d k %0d j %0d L %0d comb %0d fresh %0b restart %0b start %0b in %0b end %0b dsign %0d psign %0d C.P %0d %0d S.P %0d %0d",
                 c, d.epoch, d.generation, k, j, length, cfg.combine, fresh, restart, interval_start,
                 in_interval, interval_end, data_sign, pilot_sign, channels[c].sum[1].re,
                 channels[c].sum[1].im, channels[c].segment[1].re, channels[c].segment[1].im);
      end
      channels[c].known = 1;
      channels[c].generation = int'(d.generation);
      channels[c].task_num = int'(d.task_num);
      channels[c].running = in_interval && !interval_end;
      channels[c].after_end = interval_end;
      channels[c].fll_ready = in_interval && fll_valid;
      channels[c].periods = (k == 19) ? periods + 1 : periods;
      channels[c].block_running = in_block && !block_end;
      channels[c].grid = grid;
      search(d, cfg, fresh || restart);

      if (fresh && !interval_end) channels[c].pair_known = 0;
      if (block_end) update_cn0(c, cfg, coarse);
      if (interval_end) finish_interval(d, cfg, length, fll_valid, coarse);
    endfunction

    // Size of a complex value as max plus half min
    function longint envelope(longint x, longint y);
      longint a;
      longint b;
      a = absolute(x);
      b = absolute(y);
      return (a >= b) ? a + (b >>> 1) : b + (a >>> 1);
    endfunction

    // NH20 search over whole periods of the epoch
    function void search(dump_t d, slot_cfg_t cfg, bit cleared);
      int c;
      int position;
      bit enable;
      bit running;
      longint re;
      longint im;
      c = int'(d.channel);
      position = int'(longint'(d.epoch) % 20);
      enable = !d.slave && !cfg.nh_known && cfg.stage == 3;
      running = enable && !cleared && channels[c].search_running;
      if (!running && !(enable && position == 0)) begin
        channels[c].search_running = 0;
        return;
      end
      if (!running) begin
        channels[c].search_periods = 0;
        channels[c].search_energy = 0;
        for (int p = 0; p < 20; p++) channels[c].search_power[p] = 0;
      end
      re = longint'(d.sums.pilot_prompt.re) >>> 12;
      im = longint'(d.sums.pilot_prompt.im) >>> 12;
      channels[c].search_energy += envelope(re, im);
      for (int p = 0; p < 20; p++) begin
        int sign;
        sign = nh20[19 - (position + p) % 20] ? -1 : 1;
        if (position == 0) begin
          channels[c].search_re[p] = 0;
          channels[c].search_im[p] = 0;
        end
        channels[c].search_re[p] += sign * re;
        channels[c].search_im[p] += sign * im;
      end
      channels[c].search_running = 1;
      if (position != 19) return;
      for (int p = 0; p < 20; p++) begin
        channels[c].search_power[p] += envelope(channels[c].search_re[p], channels[c].search_im[p]);
      end
      channels[c].search_periods++;
      if (channels[c].search_periods >= ((nh20_periods == 0) ? 1 : nh20_periods)) begin
        event_t e;
        int passed;
        int best;
        passed = 0;
        best = 0;
        for (int p = 0; p < 20; p++) begin
          if (256 * channels[c].search_power[p] >= longint'(nh20_threshold) * channels[c].search_energy) passed++;
          if (channels[c].search_power[p] > channels[c].search_power[best]) best = p;
        end
        e.kind = EventNh20Found;
        e.channel = d.channel;
        e.generation = d.generation;
        e.data = 32'(best);
        e.data[16] = passed == 1;
        e.data[17] = passed >= 2;
        events.push_back(e);
        channels[c].search_running = 0;
      end
    endfunction

    function symbol_t make_symbol(dump_t d, bit erasure, bit first, int value);
      symbol_t y;
      y.channel = d.channel;
      y.generation = d.generation;
      y.task_num = d.task_num;
      y.erasure = erasure;
      y.nh20_start = first;
      y.sample_time = d.sample_time;
      y.value = 8'(value);
      return y;
    endfunction

    function void update_cn0(int c, slot_cfg_t cfg, bit coarse);
      longint nbp;
      longint wbp;
      int n;
      int a;
      int b;
      nbp = (channels[c].block_sum.re >>> NbpShift) * (channels[c].block_sum.re >>> NbpShift)
          + (channels[c].block_sum.im >>> NbpShift) * (channels[c].block_sum.im >>> NbpShift);
      wbp = channels[c].block_power >>> (2 * NbpShift);
      if (c == debug_channel) $display("model block end ch %0d wbp %0d nbp %0d", c, wbp, nbp);
      if (wbp == 0) return;
      n = ratio(16 * wbp, nbp);
      // Map the noise-only mean of the folded coarse ratio (1 + 9/pi) to 1
      if (coarse) n = int'(((longint'(n) - 7915) * 1502) >>> 10) + 2048;
      channels[c].mu = channels[c].mu_valid ? smooth(channels[c].mu, n, cfg.cn0_shift) : n;
      channels[c].mu_valid = 1;
      if (c == debug_channel) $display("model cn0 ch %0d nbp %0d wbp %0d n %0d mu %0d", c, nbp, wbp, n, channels[c].mu);
      a = channels[c].mu - 2048;
      b = 20480 - channels[c].mu;
      if (a <= 0) channels[c].cn0 = 0;
      else if (b <= 0) channels[c].cn0 = 65535;
      else begin
        longint level;
        level = 7680 + (((longint'(lg(a)) - longint'(lg(b))) * 3083) >>> 12);
        if (level < 0) level = 0;
        if (level > 65535) level = 65535;
        channels[c].cn0 = int'(level);
      end
    endfunction

    function void finish_interval(dump_t d, slot_cfg_t cfg, int length, bit fll_valid, bit coarse);
      int c;
      longint unsigned largest;
      int shift_length;
      complex_t normal[3];
      int theta;
      longint magnitude[3];
      longint ii;
      longint qq;
      longint iq;
      int phase_ratio;
      int pll;
      int fll;
      int dll;
      bit dll_valid;
      lock_flags_t locks;
      packet_t p;

      c = int'(d.channel);
      largest = 0;
      for (int t = 0; t < 3; t++) begin
        if (absolute(channels[c].sum[t].re) > largest) largest = absolute(channels[c].sum[t].re);
        if (absolute(channels[c].sum[t].im) > largest) largest = absolute(channels[c].sum[t].im);
      end
      shift_length = bit_length(largest);
      for (int t = 0; t < 3; t++) begin
        int angle;
        normal[t].re = scale(channels[c].sum[t].re, shift_length);
        normal[t].im = scale(channels[c].sum[t].im, shift_length);
        circular(normal[t].re, normal[t].im, angle, magnitude[t]);
        if (t == 1) theta = angle;
      end

      ii = normal[1].re * normal[1].re;
      qq = normal[1].im * normal[1].im;
      iq = normal[1].re * normal[1].im;
      phase_ratio = ratio(ii + qq, ii - qq);
      if (cfg.pll_dot) pll = saturate16((longint'(ratio(ii + qq, iq)) * 20861) >>> 16);
      else pll = theta;

      fll = 0;
      if (fll_valid) begin
        fll = wrap16(longint'(theta) - longint'(channels[c].theta_prev));
        if ((cfg.fll_two_quadrant || coarse) && fll >= 16384) fll -= 32768;
        else if ((cfg.fll_two_quadrant || coarse) && fll < -16384) fll += 32768;
      end

      dll_valid = (magnitude[0] + magnitude[2]) != 0;
      dll = dll_valid ? saturate16(ratio(magnitude[0] + magnitude[2], magnitude[0] - magnitude[2])) : 0;

      // Lock detectors
      if (coarse) channels[c].phase_filter = 0;
      else channels[c].phase_filter = smooth(channels[c].phase_filter, phase_ratio,
                                                   interval_shift(cfg.phase_lock_shift, length));
      if (fll_valid) begin
        int size;
        size = (fll < 0) ? -fll : fll;
        if (cfg.fll_two_quadrant || coarse) size = 2 * size;
        channels[c].frequency_filter = smooth(channels[c].frequency_filter, size,
                                              interval_shift(cfg.frequency_lock_shift, length));
      end
      locks.phase = channels[c].phase_filter >= cfg.phase_lock_threshold;
      locks.frequency = channels[c].frequency_filter < cfg.frequency_lock_threshold;
      locks.code = channels[c].cn0 >= cfg.code_lock_threshold;

      if (!d.slave) begin
        p = '0;
        p.channel = d.channel;
        p.generation = d.generation;
        p.task_num = d.task_num;
        p.epoch = d.epoch;
        p.sample_time = d.sample_time;
        p.length_ms = 7'(length);
        p.disc_valid = '{pll: 1'b1, fll: fll_valid, dll: dll_valid};
        p.pll_error = 16'(pll);
        p.fll_error = 16'(fll);
        p.dll_error = 16'(dll);
        p.early = '{re: combined_t'(channels[c].sum[0].re), im: combined_t'(channels[c].sum[0].im)};
        p.prompt = '{re: combined_t'(channels[c].sum[1].re), im: combined_t'(channels[c].sum[1].im)};
        p.late = '{re: combined_t'(channels[c].sum[2].re), im: combined_t'(channels[c].sum[2].im)};
        p.locks = locks;
        p.cn0 = 16'(channels[c].cn0);
        packets.push_back(p);
        packets_sent++;
        if (locks != channels[c].locks) begin
          event_t e;
          e.kind = EventLockChange;
          e.channel = d.channel;
          e.generation = d.generation;
          e.data = 32'(locks);
          events.push_back(e);
        end
      end
      channels[c].locks = locks;
      channels[c].theta_prev = theta;

      // Inter-antenna phase difference
      if (num_antennas > 1) begin
        int partner;
        channels[c].pair_known = 1;
        channels[c].pair_theta = theta;
        channels[c].pair_epoch = longint'(d.epoch);
        channels[c].pair_slave = d.slave;
        partner = c ^ 1;
        if (partner < num_channels && channels[partner].pair_known
            && channels[partner].pair_epoch == longint'(d.epoch)
            && (d.slave || channels[partner].pair_slave)) begin
          record_t r;
          int master_theta;
          int slave_theta;
          master_theta = d.slave ? channels[partner].pair_theta : theta;
          slave_theta = d.slave ? theta : channels[partner].pair_theta;
          r = '0;
          r.header.record_type = RecordPair;
          r.header.channel = 8'(c & ~1);
          r.header.generation = d.generation;
          r.header.task_num = d.task_num;
          r.header.sequence_num = 16'(record_sequence);
          r.time_stamp = d.sample_time;
          r.payload[0] = {16'h0000, 16'(wrap16(longint'(slave_theta) - longint'(master_theta))), d.epoch};
          r.payload[1] = {32'h0000_0000, 16'(master_theta), 16'(slave_theta)};
          records.push_back(r);
          record_channels.push_back(c);
          record_sequence++;
        end
      end
    endfunction
  endclass

endpackage
