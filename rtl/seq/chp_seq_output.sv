// Channel sequencer requests, commits and event records

module chp_seq_output
  import chp_pkg::*;
  import chp_seq_pkg::*;
(
    input logic clk,
    input logic rst,

    input seq_settings_t settings,
    input rx_time_t      sample_index,

    // Decisions of the engine's compute cycle
    input channel_t       task_channel,
    input channel_state_t current,
    input channel_state_t next,
    input logic           send_commit,
    input logic           send_handoff_result,
    input logic           send_handoff_anchor,
    input logic           send_search,

    // Sources of the request contents
    input acq_result_t                      result_held,
    input rx_time_t                         anchor_time,
    input logic signed [    PhaseWidth-1:0] anchor_freq,
    input logic                             anchor_valid_here,
    input logic                             generator_load,
    input logic        [               2:0] generator_load_word,
    input logic        [GeneratorWidth-1:0] generator_data,
    input logic                             generator_valid_here,

           chp_stream_if.source commits,
           chp_stream_if.source handoff_requests,
           chp_stream_if.source acq_requests,
    output logic                commit_busy,
    output channel_t            commit_channel,
    output logic                handoff_busy,
    output logic                search_busy
);

  assign commit_busy = commits.valid;
  assign commit_channel = commits.payload.channel;
  assign handoff_busy = handoff_requests.valid;
  assign search_busy = acq_requests.valid;

  // Stage word of a commit
  function automatic logic [31:0] stage_word(stage_e stage, logic [StepWidth-1:0] step,
                                             logic nh_known, logic start);
    logic [23:0] overrides;
    case (stage)
      StagePullIn: overrides = settings.pull_in_word;
      StageNh20Search: overrides = settings.nh20_word;
      StageTrack: overrides = settings.track_word[step];
      StageLoss: overrides = settings.loss_word;
      default: overrides = '0;
    endcase
    return {overrides, 2'b00, nh_known, 1'b0, start, stage};
  endfunction

  // Output registers
  seq_commit_t commit_next;
  channel_t handoff_channel;
  task_num_t handoff_task;
  rx_time_t handoff_start;
  logic handoff_from_anchor;
  logic signed [PhaseWidth-1:0] handoff_anchor_freq;

  always_comb begin
    commit_next.channel = task_channel;
    commit_next.groups = '0;
    commit_next.groups[GroupInteg] = current.start_due || !lengths_kept(
        current.committed_lengths, stage_lengths(settings, current.stage, current.step));
    commit_next.groups[GroupLoop] = 1'b1;
    commit_next.groups[GroupCorr] = current.start_due;
    commit_next.words = '0;
    commit_next.words[0] =
        stage_word(current.stage, current.step, current.nh_known, current.start_due);
    commit_next.words[1] = 32'(current.nh_phase);
    if (current.start_due) begin
      commit_next.words[2] = current.start.sample[31:0];
      commit_next.words[3] = current.start.sample[63:32];
      commit_next.words[4] = current.start.carrier_freq;
      commit_next.words[5] = 32'(current.start.code_chip);
      commit_next.words[6] = current.start.code_fraction;
      commit_next.words[7] = current.start.code_rate;
    end

  end

  // Build a handoff request from its registers and from the held result and anchor time, which the
  // engine keeps unchanged while the request waits. The anchor poses as a search of a snapshot
  // taken at its sample, whose best match to chip 0 lies 0.25 sample past snapshot sample 1, so the
  // handoff lands on chip 0 at the anchor sample.
  always_comb begin
    handoff_requests.payload.channel = handoff_channel;
    handoff_requests.payload.task_num = handoff_task;
    handoff_requests.payload.start_time = handoff_start;
    if (handoff_from_anchor) begin
      handoff_requests.payload.result = '0;
      handoff_requests.payload.result.named_channel = 1'b1;
      handoff_requests.payload.result.channel = handoff_channel;
      handoff_requests.payload.result.snapshot_time = anchor_time;
      handoff_requests.payload.result.lag = LagWidth'(1);
      handoff_requests.payload.result.carrier_freq = handoff_anchor_freq;
      handoff_requests.payload.result.peak_power = 32'd6;
      handoff_requests.payload.result.early_power = 32'd0;
      handoff_requests.payload.result.late_power = 32'd2;
      handoff_requests.payload.result.below_power = 32'd1;
      handoff_requests.payload.result.above_power = 32'd1;
    end else begin
      handoff_requests.payload.result = result_held;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      commits.valid <= 1'b0;
      handoff_requests.valid <= 1'b0;
      acq_requests.valid <= 1'b0;
    end else begin
      if (commits.valid && commits.ready) commits.valid <= 1'b0;
      if (handoff_requests.valid && handoff_requests.ready) handoff_requests.valid <= 1'b0;
      if (acq_requests.valid && acq_requests.ready) acq_requests.valid <= 1'b0;
      if (send_commit) commits.valid <= 1'b1;
      if (send_handoff_result || send_handoff_anchor) handoff_requests.valid <= 1'b1;
      if (send_search) acq_requests.valid <= 1'b1;
    end
  end

  // Load the payloads, which leave reset unknown because only valid is control state
  always_ff @(posedge clk) begin
    if (send_commit) commits.payload <= commit_next;
    if (send_handoff_result || send_handoff_anchor) begin
      handoff_channel <= task_channel;
      handoff_task <= next.tag;
      handoff_start <= sample_index + rx_time_t'(settings.start_lead);
      handoff_from_anchor <= send_handoff_anchor;
      handoff_anchor_freq <= anchor_freq;
    end
  end

  // Load the generator words of a search as they are read, and the rest when it is sent
  always_ff @(posedge clk) begin
    if (generator_load) begin
      case (generator_load_word)
        3'd0: acq_requests.payload.xa_taps <= generator_data[LfsrWidth-1:0];
        3'd1: acq_requests.payload.xa_init <= generator_data[LfsrWidth-1:0];
        3'd2: acq_requests.payload.xbi_taps <= generator_data[LfsrWidth-1:0];
        3'd3: acq_requests.payload.xbi_init <= generator_data[LfsrWidth-1:0];
        3'd4: acq_requests.payload.xbq_taps <= generator_data[LfsrWidth-1:0];
        3'd5: acq_requests.payload.xbq_init <= generator_data[LfsrWidth-1:0];
        default: begin
          acq_requests.payload.code_length <= generator_data[ChipIndexWidth-1:0];
          acq_requests.payload.xa_short_cycle <=
              ChipIndexWidth'(generator_data[ChipIndexWidth+:LfsrWidth]);
        end
      endcase
    end
    if (send_search) begin
      acq_requests.payload.channel <= task_channel;
      acq_requests.payload.carrier_freq <= anchor_valid_here ? anchor_freq
          : current.start.carrier_freq;
      acq_requests.payload.bin_count <= settings.search_bins;
      if (!generator_valid_here) begin
        acq_requests.payload.xa_taps <= XaTapsL5;
        acq_requests.payload.xa_init <= LfsrAllOnes;
        acq_requests.payload.xbi_taps <= XbTapsL5;
        acq_requests.payload.xbi_init <= LfsrAllOnes;
        acq_requests.payload.xbq_taps <= XbTapsL5;
        acq_requests.payload.xbq_init <= LfsrAllOnes;
        acq_requests.payload.code_length <= ChipIndexWidth'(CodeLength);
        acq_requests.payload.xa_short_cycle <= ChipIndexWidth'(XaShortCycle);
      end
    end
  end

endmodule
