// Discriminators, lock detectors and C/N0

module chp_idu_discriminate
  import chp_pkg::*;
  import chp_idu_pkg::*;
#(
    parameter int unsigned NumChannels = 48,
    parameter int unsigned NumAntennas = 1
) (
    input logic clk,
    input logic rst,

    // Tracking state read one cycle ahead of the job
    input logic     prefetch,
    input channel_t prefetch_channel,

    // Drop the outputs of the channel's jobs in flight
    input logic     kill_valid,
    input channel_t kill_channel,

    input  logic       start,
    input  job_t       start_job,
    output logic [1:0] busy,

    // Multiplier shared with the integration window
    output logic                                  multiply_busy,
    output logic signed [  PowerOperandWidth-1:0] multiply_a,
    output logic signed [  PowerOperandWidth-1:0] multiply_b,
    input  logic signed [2*PowerOperandWidth-1:0] multiply_result,

    output logic                       packet_valid,
    output packet_t                    packet,
    output logic                       event_valid,
    output event_t                     lock_event,
    output logic                       pair_valid,
    output logic                       pair_lost,
    output record_t                    pair_record,
    output logic                       status_valid,
    output channel_t                   status_channel,
    output lock_flags_t                status_locks,
    output logic        [Cn0Width-1:0] status_cn0
);

  // Schedule of a job, in cycles after its start. Jobs start at least 32 cycles apart and every
  // shared resource is used at offsets less than 32 cycles apart, so two jobs never meet on one.
  localparam int unsigned AtNormalizeShift = 1;
  localparam int unsigned AtNormalizeApply = 2;
  localparam int unsigned AtNbpRe = 0;
  localparam int unsigned AtNbpIm = 1;
  localparam int unsigned AtNbpSum = 4;
  localparam int unsigned AtIssuePrompt = 3;
  localparam int unsigned AtIssueEarly = 4;
  localparam int unsigned AtIssueLate = 5;
  localparam int unsigned AtIssueNp = 6;
  localparam int unsigned AtPowerOperands = 8;
  localparam int unsigned AtIssuePhase = 9;
  localparam int unsigned AtIssueDot = 10;
  localparam int unsigned AtDllOperands = 26;
  localparam int unsigned AtIssueDll = 27;
  localparam int unsigned MultiplyLatency = 2;
  localparam int unsigned OperationLatency = 20;
  localparam int unsigned AtFrequency = AtIssueEarly + OperationLatency;
  localparam int unsigned AtPair = AtIssueLate + OperationLatency;
  localparam int unsigned AtFrequencyFilter = AtPair;
  localparam int unsigned AtMu = AtIssueNp + OperationLatency + 1;
  localparam int unsigned AtCn0Operands = AtMu + 1;
  localparam int unsigned AtLogarithm = AtCn0Operands + 1;
  localparam int unsigned AtPhaseFilter = AtIssuePhase + OperationLatency + 1;
  localparam int unsigned AtScaleCn0 = AtLogarithm + 1;
  localparam int unsigned AtScaleDot = AtScaleCn0 + 1;
  localparam int unsigned AtCn0 = AtScaleCn0 + MultiplyLatency;
  localparam int unsigned AtDot = AtScaleDot + MultiplyLatency;
  localparam int unsigned AtFinish = AtIssueDll + OperationLatency + 1;
  localparam int unsigned JobCycles = AtFinish + 1;
  localparam int unsigned TimerWidth = $clog2(JobCycles + 1);

  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned LongWidth = 34;

  typedef logic signed [LongWidth-1:0] long_t;
  typedef logic signed [2*PowerOperandWidth-1:0] product_t;

  // Per-job context, two jobs in flight at most
  job_t job_q[2];
  track_t track_q[2];
  logic [TimerWidth-1:0] timer[2];
  angle_t theta_q[2];
  normal_t magnitude_early_q[2];
  normal_t magnitude_late_q[2];
  ratio_t np_q[2];
  ratio_t phase_ratio_q[2];
  ratio_t dot_ratio_q[2];
  ratio_t dll_ratio_q[2];
  logic np_issued_q[2];
  logic dll_issued_q[2];

  // Step results. Each lives for fewer than 32 cycles, so one copy serves both jobs.
  logic [CombinedWidth:0] largest_q;
  logic [ShiftWidth-1:0] shift_q;
  logic shift_right_q;
  normal_sum_t early_q;
  normal_sum_t prompt_q;
  normal_sum_t late_q;
  product_t nbp_re_q;
  product_t nbp_im_q;
  operand_t nbp_q;
  product_t ii_q;
  product_t qq_q;
  product_t iq_q;
  operand_t power_sum_q;
  operand_t power_difference_q;
  operand_t envelope_sum_q;
  operand_t envelope_difference_q;
  angle_t fll_q;
  filter_t phase_filter_q;
  filter_t frequency_filter_q;
  filter_t mu_q;
  logic signed [FilterWidth+1:0] cn0_a_q;
  logic signed [FilterWidth+1:0] cn0_b_q;
  logic [LogWidth-1:0] log_a_q;
  logic [LogWidth-1:0] log_b_q;
  logic [Cn0Width-1:0] cn0_q;
  disc_t pll_dot_q;

  logic [JobCycles-1:0] at_cycle[2];
  logic [1:0] killed;
  logic [1:0] dropped;
  logic next_slot;
  track_t track_read;
  track_t track_write;

  // Tracking state store
  chp_ram_2p #(
      .Words(NumChannels),
      .Width($bits(track_t))
  ) track_ram (
      .clk(clk),
      .write_enable(status_valid && !rst),
      .write_address($clog2(NumChannels)'(status_channel)),
      .write_data(track_write),
      .read_enable(prefetch && !rst),
      .read_address($clog2(NumChannels)'(prefetch_channel)),
      .read_data(track_read)
  );


  function automatic logic [CombinedWidth:0] magnitude(combined_t value);
    return value[CombinedWidth-1] ? -(CombinedWidth + 1)'(value) : (CombinedWidth + 1)'(value);
  endfunction


  function automatic normal_t scale(combined_t value, logic right, logic [ShiftWidth-1:0] amount);
    logic signed [CombinedWidth+NormalBits:0] wide;
    wide = (CombinedWidth + NormalBits + 1)'(value);
    if (right) begin
      wide = wide >>> amount;
    end else begin
      wide = wide <<< amount;
    end
    return NormalWidth'(wide);
  endfunction

  function automatic disc_t saturate16(logic signed [LongWidth-1:0] value);
    if (value > LongWidth'(32767)) return 16'sd32767;
    if (value < -LongWidth'(32768)) return -16'sd32768;
    return DiscWidth'(value);
  endfunction


  // Decode the schedule position of each job
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      at_cycle[s] = '0;
      for (int unsigned t = 0; t < JobCycles; t++) begin
        at_cycle[s][t] = busy[s] && 32'(timer[s]) == t;
      end
    end
  end

  // Compare the smoothed detectors of the finishing job with its thresholds
  lock_flags_t locks_new;

  always_comb begin
    logic s;
    s = at_cycle[1][AtFinish];
    locks_new = track_q[s].locks;
    if (job_q[s].interval_end) begin
      locks_new.phase = phase_filter_q >= FilterWidth'(job_q[s].phase_lock_threshold);
      locks_new.frequency = frequency_filter_q <
          $signed({2'b00, job_q[s].frequency_lock_threshold});
      locks_new.code = cn0_q >= job_q[s].code_lock_threshold;
    end
  end

  // Mark the jobs of an aborted channel, whose results go nowhere
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      dropped[s] = killed[s] || (kill_valid && job_q[s].channel == kill_channel);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      killed <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (start && next_slot == 1'(s)) begin
          killed[s] <= 1'b0;
        end else if (busy[s] && kill_valid && job_q[s].channel == kill_channel) begin
          killed[s] <= 1'b1;
        end
      end
    end
  end

  // Allocate a context to every new job
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= '0;
      next_slot <= 1'b0;
      timer[0] <= '0;
      timer[1] <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (busy[s]) begin
          timer[s] <= timer[s] + 1'b1;
          if (timer[s] == TimerWidth'(AtFinish)) begin
            busy[s] <= 1'b0;
          end
        end
      end
      if (start) begin
        busy[next_slot] <= 1'b1;
        timer[next_slot] <= '0;
        next_slot <= !next_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      job_q[next_slot] <= start_job;
      if (start_job.fresh) begin
        track_q[next_slot] <= '{
            theta_prev: '0,
            phase_filter: '0,
            frequency_filter: FilterWidth'(FrequencyFilterStart),
            mu: '0,
            mu_valid: 1'b0,
            cn0: '0,
            locks: '0
        };
      end else begin
        track_q[next_slot] <= track_read;
      end
    end
  end

  // Shared arithmetic
  product_t multiply_product;
  logic signed [FilterWidth-1:0] scale_a;
  logic signed [15:0] scale_b;
  logic signed [FilterWidth+15:0] scale_product;

  logic operation_valid;
  logic result_valid;
  tag_t result_tag;
  angle_t result_angle;
  normal_t result_magnitude;
  ratio_t result_ratio;

  // Select the operands of the C/N0 and dot-product scaling
  always_comb begin
    scale_a = '0;
    scale_b = '0;
    for (int s = 0; s < 2; s++) begin
      if (at_cycle[s][AtScaleCn0]) begin
        scale_a = FilterWidth'($signed({1'b0, log_a_q}) - $signed({1'b0, log_b_q}));
        scale_b = 16'(Cn0Scale);
      end
      if (at_cycle[s][AtScaleDot]) begin
        scale_a = FilterWidth'(dot_ratio_q[s]);
        scale_b = 16'(DotScale);
      end
    end
  end

  assign multiply_product = multiply_result;

  chp_idu_multiply #(
      .AWidth(FilterWidth),
      .BWidth(16)
  ) scale_multiply (
      .clk(clk),
      .a(scale_a),
      .b(scale_b),
      .product(scale_product)
  );

  // Issue the job steps to the shared multiplier and CORDIC
  logic signed [PowerOperandWidth-1:0] block_sum_re[2];
  logic signed [PowerOperandWidth-1:0] block_sum_im[2];
  logic [PowerWidth-WbpShift-1:0] block_power[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      block_sum_re[s] = PowerOperandWidth'(job_q[s].block_sum.re >>> NbpShift);
      block_sum_im[s] = PowerOperandWidth'(job_q[s].block_sum.im >>> NbpShift);
      block_power[s]  = (PowerWidth - WbpShift)'(job_q[s].block_power >> WbpShift);
    end
  end

  chp_idu_issue issue (
      .clk(clk),
      .rst(rst),
      .nbp_re_turn({at_cycle[1][AtNbpRe], at_cycle[0][AtNbpRe]}),
      .nbp_im_turn({at_cycle[1][AtNbpIm], at_cycle[0][AtNbpIm]}),
      .prompt_turn({at_cycle[1][AtIssuePrompt], at_cycle[0][AtIssuePrompt]}),
      .early_turn({at_cycle[1][AtIssueEarly], at_cycle[0][AtIssueEarly]}),
      .late_turn({at_cycle[1][AtIssueLate], at_cycle[0][AtIssueLate]}),
      .np_turn({at_cycle[1][AtIssueNp], at_cycle[0][AtIssueNp]}),
      .phase_turn({at_cycle[1][AtIssuePhase], at_cycle[0][AtIssuePhase]}),
      .dot_turn({at_cycle[1][AtIssueDot], at_cycle[0][AtIssueDot]}),
      .dll_turn({at_cycle[1][AtIssueDll], at_cycle[0][AtIssueDll]}),
      .interval_end({job_q[1].interval_end, job_q[0].interval_end}),
      .block_end({job_q[1].block_end, job_q[0].block_end}),
      .pll_dot({job_q[1].pll_dot, job_q[0].pll_dot}),
      .block_sum_re(block_sum_re),
      .block_sum_im(block_sum_im),
      .block_power(block_power),
      .early_q(early_q),
      .prompt_q(prompt_q),
      .late_q(late_q),
      .nbp_q(nbp_q),
      .iq_q(iq_q),
      .power_sum_q(power_sum_q),
      .power_difference_q(power_difference_q),
      .envelope_sum_q(envelope_sum_q),
      .envelope_difference_q(envelope_difference_q),
      .multiply_busy(multiply_busy),
      .multiply_a(multiply_a),
      .multiply_b(multiply_b),
      .operation_valid(operation_valid),
      .result_valid(result_valid),
      .result_tag(result_tag),
      .result_angle(result_angle),
      .result_magnitude(result_magnitude),
      .result_ratio(result_ratio)
  );

  // Slot at each step of the schedule. Jobs start at least 32 cycles apart, so no step holds two
  // jobs, and every step below has one datapath that serves whichever slot is there.
  logic [JobCycles-1:0] at_step;
  logic [JobCycles-1:0] step_slot;

  always_comb begin
    for (int unsigned t = 0; t < JobCycles; t++) begin
      at_step[t]   = at_cycle[0][t] || at_cycle[1][t];
      step_slot[t] = at_cycle[1][t];
    end
  end

  // Keep the results of each job
  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      // Clear results at the start of a job
      if (start && next_slot == 1'(s)) begin
        theta_q[s] <= '0;
        magnitude_early_q[s] <= '0;
        magnitude_late_q[s] <= '0;
        np_q[s] <= '0;
        phase_ratio_q[s] <= '0;
        dot_ratio_q[s] <= '0;
        dll_ratio_q[s] <= '0;
        np_issued_q[s] <= 1'b0;
        dll_issued_q[s] <= 1'b0;
      end

      if (at_cycle[s][AtIssueNp]) np_issued_q[s] <= operation_valid;
      if (at_cycle[s][AtIssueDll]) dll_issued_q[s] <= operation_valid;

      // Collect CORDIC results
      if (result_valid && result_tag.slot == 1'(s)) begin
        case (result_tag.operation)
          OpPrompt: theta_q[s] <= result_angle;
          OpEarly: magnitude_early_q[s] <= result_magnitude;
          OpLate: magnitude_late_q[s] <= result_magnitude;
          OpNp: np_q[s] <= result_ratio;
          OpPhase: phase_ratio_q[s] <= result_ratio;
          OpDot: dot_ratio_q[s] <= result_ratio;
          OpDll: dll_ratio_q[s] <= result_ratio;
          default: ;
        endcase
      end
    end
  end

  // Run the shared steps of the schedule
  always_ff @(posedge clk) begin
    // Normalize the three sums with one shift. The bit length of the largest magnitude is that of
    // the OR of all magnitudes, which avoids a comparator tree.
    if (at_step[0]) begin
      logic s;
      s = step_slot[0];
      largest_q <= magnitude(
          job_q[s].early.re
      ) | magnitude(
          job_q[s].early.im
      ) | magnitude(
          job_q[s].prompt.re
      ) | magnitude(
          job_q[s].prompt.im
      ) | magnitude(
          job_q[s].late.re
      ) | magnitude(
          job_q[s].late.im
      );
    end
    if (at_step[AtNormalizeShift]) begin
      logic [ShiftWidth-1:0] length;
      length = '0;
      for (int unsigned i = 0; i <= CombinedWidth; i++) begin
        if (largest_q[i]) length = ShiftWidth'(i + 1);
      end
      shift_right_q <= length > ShiftWidth'(NormalBits);
      shift_q <= (length > ShiftWidth'(NormalBits)) ? length - ShiftWidth'(NormalBits)
                                                       : ShiftWidth'(NormalBits) - length;
    end
    if (at_step[AtNormalizeApply]) begin
      logic s;
      s = step_slot[AtNormalizeApply];
      early_q.re  <= scale(job_q[s].early.re, shift_right_q, shift_q);
      early_q.im  <= scale(job_q[s].early.im, shift_right_q, shift_q);
      prompt_q.re <= scale(job_q[s].prompt.re, shift_right_q, shift_q);
      prompt_q.im <= scale(job_q[s].prompt.im, shift_right_q, shift_q);
      late_q.re   <= scale(job_q[s].late.re, shift_right_q, shift_q);
      late_q.im   <= scale(job_q[s].late.im, shift_right_q, shift_q);
    end

    // Collect and add the products
    if (at_step[AtNbpRe+MultiplyLatency]) nbp_re_q <= multiply_product;
    if (at_step[AtNbpIm+MultiplyLatency]) nbp_im_q <= multiply_product;
    if (at_step[AtIssuePrompt+MultiplyLatency]) ii_q <= multiply_product;
    if (at_step[AtIssueEarly+MultiplyLatency]) qq_q <= multiply_product;
    if (at_step[AtIssueLate+MultiplyLatency]) iq_q <= multiply_product;
    if (at_step[AtNbpSum]) begin
      nbp_q <= OperandWidth'(nbp_re_q) + OperandWidth'(nbp_im_q);
    end
    if (at_step[AtPowerOperands]) begin
      power_sum_q <= OperandWidth'(ii_q) + OperandWidth'(qq_q);
      power_difference_q <= OperandWidth'(ii_q) - OperandWidth'(qq_q);
    end
    if (at_step[AtDllOperands]) begin
      logic s;
      s = step_slot[AtDllOperands];
      envelope_sum_q <= OperandWidth'(magnitude_early_q[s]) + OperandWidth'(magnitude_late_q[s]);
      envelope_difference_q <= OperandWidth'(magnitude_early_q[s])
          - OperandWidth'(magnitude_late_q[s]);
    end

    // Frequency error from consecutive prompt angles
    if (at_step[AtFrequency]) begin
      logic   s;
      angle_t difference;
      s = step_slot[AtFrequency];
      difference = theta_q[s] - track_q[s].theta_prev;
      if (job_q[s].fll_two_quadrant && difference >= 16'sd16384) begin
        difference = difference - 16'sd32767 - 16'sd1;
      end else if (job_q[s].fll_two_quadrant && difference < -16'sd16384) begin
        difference = difference + 16'sd32767 + 16'sd1;
      end
      fll_q <= job_q[s].fll_valid ? difference : '0;
    end
    if (at_step[AtFrequencyFilter]) begin
      logic s;
      filter_t size;
      s = step_slot[AtFrequencyFilter];
      size = fll_q[AngleWidth-1] ? -FilterWidth'(fll_q) : FilterWidth'(fll_q);
      frequency_filter_q <= (job_q[s].interval_end && job_q[s].fll_valid) ? smooth(
          track_q[s].frequency_filter, size, job_q[s].frequency_lock_shift
      ) : track_q[s].frequency_filter;
    end

    // Phase lock filter
    if (at_step[AtPhaseFilter]) begin
      logic s;
      s = step_slot[AtPhaseFilter];
      phase_filter_q <= job_q[s].interval_end ? smooth(
          track_q[s].phase_filter, FilterWidth'(phase_ratio_q[s]), job_q[s].phase_lock_shift
      ) : track_q[s].phase_filter;
    end

    // C/N0 from the smoothed power ratio
    if (at_step[AtMu]) begin
      logic s;
      s = step_slot[AtMu];
      if (!np_issued_q[s]) begin
        mu_q <= track_q[s].mu;
      end else if (!track_q[s].mu_valid) begin
        mu_q <= FilterWidth'(np_q[s]);
      end else begin
        mu_q <= smooth(track_q[s].mu, FilterWidth'(np_q[s]), job_q[s].cn0_shift);
      end
    end
    if (at_step[AtCn0Operands]) begin
      cn0_a_q <= (FilterWidth + 2)'(mu_q) - (FilterWidth + 2)'(MuOne);
      cn0_b_q <= (FilterWidth + 2)'(MuBlock) - (FilterWidth + 2)'(mu_q);
    end
    if (at_step[AtLogarithm]) begin
      log_a_q <= log2_fixed(FilterWidth'(cn0_a_q));
      log_b_q <= log2_fixed(FilterWidth'(cn0_b_q));
    end
    if (at_step[AtCn0]) begin
      logic s;
      logic signed [FilterWidth+15:0] level;
      s = step_slot[AtCn0];
      // Keep the offset signed, or the whole sum and its shift become unsigned
      level = (scale_product >>> Cn0ScaleShift) + $signed((FilterWidth + 16)'(Cn0Offset));
      if (!np_issued_q[s]) begin
        cn0_q <= track_q[s].cn0;
      end else if (cn0_a_q <= 0) begin
        cn0_q <= '0;
      end else if (cn0_b_q <= 0) begin
        cn0_q <= '1;
      end else if (level < 0) begin
        cn0_q <= '0;
      end else if (level > (FilterWidth + 16)'(65535)) begin
        cn0_q <= '1;
      end else begin
        cn0_q <= Cn0Width'(level);
      end
    end
    if (at_step[AtDot]) begin
      pll_dot_q <= saturate16(LongWidth'(scale_product >>> DotScaleShift));
    end
  end

  // Assemble the packet, the lock flags and the new tracking state
  always_ff @(posedge clk) begin
    if (rst) begin
      packet_valid <= 1'b0;
      event_valid  <= 1'b0;
      status_valid <= 1'b0;
    end else begin
      packet_valid <= 1'b0;
      event_valid  <= 1'b0;
      status_valid <= 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (at_cycle[s][AtFinish] && !dropped[s]) begin
          packet_valid <= job_q[s].interval_end && !job_q[s].slave;
          event_valid  <= job_q[s].interval_end && !job_q[s].slave && locks_new != track_q[s].locks;
          status_valid <= 1'b1;
        end
      end
    end
  end


  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (at_cycle[s][AtFinish]) begin
        packet.channel <= job_q[s].channel;
        packet.generation <= job_q[s].generation;
        packet.task_num <= job_q[s].task_num;
        packet.epoch <= job_q[s].epoch;
        packet.sample_time <= job_q[s].sample_time;
        packet.length_ms <= job_q[s].length_ms;
        packet.disc_valid <= '{pll: 1'b1, fll: job_q[s].fll_valid, dll: dll_issued_q[s]};
        packet.pll_error <= job_q[s].pll_dot ? pll_dot_q : theta_q[s];
        packet.fll_error <= fll_q;
        packet.dll_error <= saturate16(LongWidth'(dll_ratio_q[s]));
        packet.early <= job_q[s].early;
        packet.prompt <= job_q[s].prompt;
        packet.late <= job_q[s].late;
        packet.locks <= locks_new;
        packet.cn0 <= cn0_q;

        lock_event.kind <= EventLockChange;
        lock_event.channel <= job_q[s].channel;
        lock_event.generation <= job_q[s].generation;
        lock_event.data <= 32'(locks_new);

        status_channel <= job_q[s].channel;
        status_locks <= locks_new;
        status_cn0 <= cn0_q;

        track_write.theta_prev <= job_q[s].interval_end ? theta_q[s] : track_q[s].theta_prev;
        track_write.phase_filter <= phase_filter_q;
        track_write.frequency_filter <= frequency_filter_q;
        track_write.mu <= mu_q;
        track_write.mu_valid <= track_q[s].mu_valid || np_issued_q[s];
        track_write.cn0 <= cn0_q;
        track_write.locks <= locks_new;
      end
    end
  end

  // Inter-antenna phase difference of a pair
  if (NumAntennas > 1) begin : g_pairs
    // Select the job at the pair steps
    logic pair_update;
    logic pair_check;
    logic pair_drop;
    logic pair_slot;

    always_comb begin
      pair_update = 1'b0;
      pair_check  = 1'b0;
      pair_drop   = 1'b0;
      pair_slot   = 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (at_cycle[s][AtFrequency] || at_cycle[s][AtPair]) pair_slot = 1'(s);
        if (at_cycle[s][AtFrequency]) pair_update = 1'b1;
        if (at_cycle[s][AtPair] && job_q[s].interval_end) pair_check = 1'b1;
        if (at_cycle[s][AtPair] && dropped[s]) pair_drop = 1'b1;
      end
    end

    chp_idu_pair #(
        .NumChannels(NumChannels)
    ) pair (
        .clk(clk),
        .rst(rst),
        .update(pair_update),
        .check(pair_check),
        .drop(pair_drop),
        .channel(job_q[pair_slot].channel),
        .generation(job_q[pair_slot].generation),
        .task_num(job_q[pair_slot].task_num),
        .epoch(job_q[pair_slot].epoch),
        .sample_time(job_q[pair_slot].sample_time),
        .slave(job_q[pair_slot].slave),
        .fresh(job_q[pair_slot].fresh),
        .interval_end(job_q[pair_slot].interval_end),
        .theta(theta_q[pair_slot]),
        .pair_valid(pair_valid),
        .pair_lost(pair_lost),
        .pair_record(pair_record)
    );
  end else begin : g_single
    assign pair_valid  = 1'b0;
    assign pair_lost   = 1'b0;
    assign pair_record = '0;
  end

endmodule
