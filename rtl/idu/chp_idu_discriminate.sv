// Discriminator jobs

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

  localparam int unsigned JobCycles = AtFinish + 1;
  localparam int unsigned TimerWidth = $clog2(JobCycles + 1);

  typedef enum logic [2:0] {
    OpPrompt,
    OpEarly,
    OpLate,
    OpNp,
    OpPhase,
    OpDot,
    OpDll
  } operation_e;

  typedef struct packed {
    logic slot;
    operation_e operation;
  } tag_t;

  localparam int unsigned TagWidth = $bits(tag_t);

  // Per-job context, two jobs in flight at most
  job_t job_q[2];
  track_t track_q[2];
  logic [TimerWidth-1:0] timer[2];
  angle_t theta_q[2];
  normal_t magnitude_early_q[2];
  ratio_t np_q[2];
  ratio_t phase_ratio_q[2];
  ratio_t dot_ratio_q[2];
  ratio_t dll_ratio_q[2];
  logic np_issued_q[2];
  logic dll_issued_q[2];

  // Step results. Each lives for fewer than 32 cycles, so one copy serves both jobs.
  normal_sum_t early_q;
  normal_sum_t prompt_q;
  normal_sum_t late_q;
  operand_t nbp_q;
  logic signed [2*PowerOperandWidth-1:0] iq_q;
  operand_t power_sum_q;
  operand_t power_difference_q;
  operand_t envelope_sum_q;
  operand_t envelope_difference_q;
  angle_t fll_q;
  filter_t phase_filter_q;
  filter_t frequency_filter_q;
  filter_t mu_q;
  logic [Cn0Width-1:0] cn0_q;
  disc_t pll_dot_q;
  lock_flags_t locks_new;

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

  // Decode the schedule position of each job
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      at_cycle[s] = '0;
      for (int unsigned t = 0; t < JobCycles; t++) begin
        at_cycle[s][t] = busy[s] && 32'(timer[s]) == t;
      end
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

  // Shared normalizer and CORDIC
  logic operation_valid;
  logic operation_linear;
  logic operation_bypass;
  operand_t operation_x;
  operand_t operation_y;
  tag_t operation_tag;

  logic normal_valid;
  logic normal_linear;
  normal_t normal_x;
  normal_t normal_y;
  logic [TagWidth-1:0] normal_tag;

  logic cordic_ready;
  logic result_valid;
  tag_t result_tag;
  logic [TagWidth-1:0] result_tag_bits;
  angle_t result_angle;
  normal_t result_magnitude;
  ratio_t result_ratio;

  assign result_tag = tag_t'(result_tag_bits);

  // Select the operands of the job whose turn it is
  always_comb begin
    multiply_busy = 1'b0;
    multiply_a = '0;
    multiply_b = '0;
    operation_valid = 1'b0;
    operation_linear = 1'b0;
    operation_bypass = 1'b0;
    operation_x = '0;
    operation_y = '0;
    operation_tag = '{slot: 1'b0, operation: OpPrompt};
    for (int s = 0; s < 2; s++) begin
      if (at_cycle[s][AtNbpRe]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(job_q[s].block_sum.re >>> NbpShift);
        multiply_b = PowerOperandWidth'(job_q[s].block_sum.re >>> NbpShift);
      end
      if (at_cycle[s][AtNbpIm]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(job_q[s].block_sum.im >>> NbpShift);
        multiply_b = PowerOperandWidth'(job_q[s].block_sum.im >>> NbpShift);
      end
      if (at_cycle[s][AtIssuePrompt]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.re);
        multiply_b = PowerOperandWidth'(prompt_q.re);
        operation_valid = job_q[s].interval_end;
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(prompt_q.re);
        operation_y = OperandWidth'(prompt_q.im);
        operation_tag = '{slot: 1'(s), operation: OpPrompt};
      end
      if (at_cycle[s][AtIssueEarly]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.im);
        multiply_b = PowerOperandWidth'(prompt_q.im);
        operation_valid = job_q[s].interval_end;
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(early_q.re);
        operation_y = OperandWidth'(early_q.im);
        operation_tag = '{slot: 1'(s), operation: OpEarly};
      end
      if (at_cycle[s][AtIssueLate]) begin
        multiply_busy = 1'b1;
        multiply_a = PowerOperandWidth'(prompt_q.re);
        multiply_b = PowerOperandWidth'(prompt_q.im);
        operation_valid = job_q[s].interval_end;
        operation_bypass = 1'b1;
        operation_x = OperandWidth'(late_q.re);
        operation_y = OperandWidth'(late_q.im);
        operation_tag = '{slot: 1'(s), operation: OpLate};
      end
      if (at_cycle[s][AtIssueNp]) begin
        operation_valid = job_q[s].block_end && (job_q[s].block_power >> WbpShift) != '0;
        operation_linear = 1'b1;
        operation_x = OperandWidth'((job_q[s].block_power >> WbpShift) << NpDivisorShift);
        operation_y = nbp_q;
        operation_tag = '{slot: 1'(s), operation: OpNp};
      end
      if (at_cycle[s][AtIssuePhase]) begin
        operation_valid = job_q[s].interval_end && power_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = power_sum_q;
        operation_y = power_difference_q;
        operation_tag = '{slot: 1'(s), operation: OpPhase};
      end
      if (at_cycle[s][AtIssueDot]) begin
        operation_valid = job_q[s].interval_end && job_q[s].pll_dot && power_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = power_sum_q;
        operation_y = OperandWidth'(iq_q);
        operation_tag = '{slot: 1'(s), operation: OpDot};
      end
      if (at_cycle[s][AtIssueDll]) begin
        operation_valid = job_q[s].interval_end && envelope_sum_q != '0;
        operation_linear = 1'b1;
        operation_x = envelope_sum_q;
        operation_y = envelope_difference_q;
        operation_tag = '{slot: 1'(s), operation: OpDll};
      end
    end
  end

  chp_idu_normalize #(
      .TagWidth(TagWidth)
  ) normalize (
      .clk(clk),
      .rst(rst),
      .in_valid(operation_valid),
      .in_linear(operation_linear),
      .in_bypass(operation_bypass),
      .in_x(operation_x),
      .in_y(operation_y),
      .in_tag(operation_tag),
      .out_valid(normal_valid),
      .out_linear(normal_linear),
      .out_x(normal_x),
      .out_y(normal_y),
      .out_tag(normal_tag)
  );

  chp_idu_cordic #(
      .InputWidth(NormalWidth),
      .TagWidth  (TagWidth)
  ) cordic (
      .clk(clk),
      .rst(rst),
      .in_valid(normal_valid),
      .in_ready(cordic_ready),
      .in_linear(normal_linear),
      .in_x(normal_x),
      .in_y(normal_y),
      .in_tag(normal_tag),
      .out_valid(result_valid),
      .out_tag(result_tag_bits),
      .out_angle(result_angle),
      .out_magnitude(result_magnitude),
      .out_ratio(result_ratio)
  );

  // Slot at each step of the schedule. Jobs start at least 32 cycles apart, so no step holds two
  // jobs, and each step has one datapath that serves whichever slot is there.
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
          OpNp: np_q[s] <= result_ratio;
          OpPhase: phase_ratio_q[s] <= result_ratio;
          OpDot: dot_ratio_q[s] <= result_ratio;
          OpDll: dll_ratio_q[s] <= result_ratio;
          default: ;
        endcase
      end
    end
  end

  // Normalize the sums and add the power products
  chp_idu_operands operands (
      .clk(clk),
      .at_step(at_step[AtPowerOperands:0]),
      .step_slot(step_slot[AtPowerOperands:0]),
      .envelope_step(at_step[AtDllOperands]),
      .envelope_slot(step_slot[AtDllOperands]),
      .job(job_q),
      .magnitude_early(magnitude_early_q),
      .magnitude_late(result_magnitude),
      .multiply_product(multiply_result),
      .early_q(early_q),
      .prompt_q(prompt_q),
      .late_q(late_q),
      .nbp_q(nbp_q),
      .iq_q(iq_q),
      .power_sum_q(power_sum_q),
      .power_difference_q(power_difference_q),
      .envelope_sum_q(envelope_sum_q),
      .envelope_difference_q(envelope_difference_q)
  );

  // Frequency error, lock detectors and C/N0
  chp_idu_lock lock (
      .clk(clk),
      .at_step(at_step[AtDot:AtFrequency]),
      .step_slot(step_slot[AtDot:AtFrequency]),
      .finish_slot(at_cycle[1][AtFinish]),
      .job(job_q),
      .track(track_q),
      .theta(theta_q),
      .np(np_q),
      .phase_ratio(phase_ratio_q),
      .dot_ratio(dot_ratio_q),
      .np_issued(np_issued_q),
      .fll_q(fll_q),
      .phase_filter_q(phase_filter_q),
      .frequency_filter_q(frequency_filter_q),
      .mu_q(mu_q),
      .cn0_q(cn0_q),
      .pll_dot_q(pll_dot_q),
      .locks_new(locks_new)
  );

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
