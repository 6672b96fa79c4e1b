// Loop engine microsequencer

module chp_loop_sequencer
  import chp_pkg::*;
  import chp_loop_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic                    clk,
    input logic                    rst,
    input logic [ArrivalWidth-1:0] now,

    input  logic job_valid,
    output logic job_ready,
    input  job_t job,

    output logic                               cfg_read_enable,
    output channel_t                           cfg_read_channel,
    output logic                               cfg_read_slot,
    output slot_word_t                         cfg_read_word,
    input  logic       [            31:0]      cfg_read_data,
    input  logic       [ NumChannels-1:0][1:0] filled,
    input  logic       [ NumChannels-1:0]      switch_slot,
    input  float_t     [ GlobalCount-1:0]      globals,
    input  gain_set_t  [GainSetCount-1:0]      gain_sets,
    output logic                               cfg_lock_valid,
    output channel_t                           cfg_lock_channel,
    output logic                               cfg_lock_slot,
    output channel_t                           cfg_take_channel,
    output logic                               cfg_take_slot,
    input  logic                               cfg_lock_copying,

    input logic     abort_valid,
    input channel_t abort_channel,

    input  logic   handoff_valid,
    output logic   handoff_start,
    input  float_t handoff_early,
    input  float_t handoff_late,
    input  float_t handoff_peak,
    input  float_t handoff_below,
    input  float_t handoff_above,
    input  float_t handoff_carrier,
    input  float_t handoff_elapsed,
    input  float_t handoff_half,
    input  float_t handoff_left,
    output logic   handoff_capture,
    output float_t handoff_value_a,
    output float_t handoff_value_b,
    output logic   handoff_finish,
    output logic   handoff_fault,

    output logic        rate_valid,
    output rate_write_t rate_write,

    output logic    record_valid,
    output record_t record,

    output logic   event_valid,
    input  logic   event_ready,
    output event_t event_out,

    output logic        finish_valid,
    output channel_t    finish_channel,
    output generation_t finish_generation,

    output logic                    busy,
    output logic                    long_job,
    output logic                    job_done,
    output logic                    fault_seen,
    output logic                    stale_seen,
    output logic                    unsupported_seen,
    output logic                    latency_valid,
    output logic [ArrivalWidth-1:0] latency
);

  localparam int unsigned StateAddressWidth = $clog2(NumChannels * StateWords);
  localparam int unsigned RecordSequenceWidth = 16;

  job_state_e state;
  job_t current;
  logic current_handoff;
  logic current_slot;
  logic next_read_now;
  logic killed;
  logic killed_now;
  logic [31:0] loop_ctrl;
  logic control_read;
  program_address_t fetch_address;
  logic fetch_pending;
  instruction_t fetched;
  instruction_t instruction;
  logic fault;
  logic stale;
  logic unsupported;
  logic rates_written;
  logic record_enable;
  logic decode_record;
  logic record_offer;
  logic record_early;
  logic [RecordGapWidth-1:0] record_gap;
  logic [RecordSequenceWidth-1:0] record_sequence;

  logic [NumChannels-1:0] owner_valid;
  task_num_t owner_task[NumChannels];

  logic [NumChannels-1:0] kalman_active;
  logic job_kalman;
  program_address_t dispatch_program;

  logic commit_class;
  logic pipeline_empty;
  logic hazard;
  logic issue;
  logic skip_commit;
  logic result_fault;
  float_t value_a;
  float_t value_b;
  float_t special_a;
  float_t special_b;
  float_t frequency_next;
  float_t rate_next;
  float_t bias_next;
  float_t carrier;
  float_t code_doppler;
  logic state_enable;
  logic state_write;
  logic [StateAddressWidth-1:0] state_address;
  float_t state_write_data;
  float_t state_read_data;

  logic decode_stale;
  program_address_t decode_program;
  program_address_t decode_dispatch;
  logic decode_supported;
  logic decode_kalman;
  loop_type_e decode_type;
  logic [StageOverrideWidth-1:0] current_override;
  logic [StageGainSetWidth-1:0] current_gain_set;
  logic gain_pick;
  float_t gain_value;
  float_t job_cfg_data;

  // Fetch one instruction ahead from a registered address. A jump (program start or dispatch) only
  // loads the address and fetches in the next cycle, so that neither the decode nor the issue
  // decision sits in front of the program table.
  chp_loop_program program_table (
      .address(fetch_address),
      .instruction(fetched)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      fetch_pending <= 1'b0;
    end else if (state == SeqDecode) begin
      fetch_pending <= 1'b1;
    end else if (issue && instruction.opcode == OpDispatch) begin
      fetch_pending <= 1'b1;
    end else if (state == SeqRun) begin
      fetch_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SeqDecode) begin
      fetch_address <= decode_program;
    end else if (issue && instruction.opcode == OpDispatch) begin
      fetch_address <= dispatch_program;
    end else if (issue || (state == SeqRun && fetch_pending)) begin
      fetch_address <= fetch_address + 1'b1;
      instruction   <= fetched;
    end
  end

  // Packet values, next interval and constants among the operands
  chp_loop_operands operands (
      .clk(clk),
      .state(state),
      .next_read_now(next_read_now),
      .packet(current.packet),
      .control_read(control_read),
      .dll_enable(loop_ctrl[DllEnableBit]),
      .cfg_read_data(cfg_read_data),
      .globals(globals),
      .handoff_early(handoff_early),
      .handoff_late(handoff_late),
      .handoff_peak(handoff_peak),
      .handoff_below(handoff_below),
      .handoff_above(handoff_above),
      .handoff_carrier(handoff_carrier),
      .handoff_elapsed(handoff_elapsed),
      .handoff_half(handoff_half),
      .handoff_left(handoff_left),
      .source_a(instruction.source_a),
      .source_b(instruction.source_b),
      .special_a(special_a),
      .special_b(special_b)
  );

  chp_loop_datapath datapath (
      .clk(clk),
      .rst(rst),
      .instruction(instruction),
      .issue(issue),
      .hazard(hazard),
      .commit_class(commit_class),
      .pipeline_empty(pipeline_empty),
      .special_a(special_a),
      .special_b(special_b),
      .state_read_data(state_read_data),
      .cfg_read_data(job_cfg_data),
      .value_a(value_a),
      .value_b(value_b),
      .result_fault(result_fault),
      .frequency_next(frequency_next),
      .rate_next(rate_next),
      .bias_next(bias_next),
      .carrier(carrier),
      .code_doppler(code_doppler)
  );

  assign issue = !rst && state == SeqRun && !fetch_pending && !hazard && !(commit_class && fault);
  assign skip_commit = state == SeqRun && !fetch_pending && commit_class && pipeline_empty && fault;

  // Loads and stores of the job's slot and loop state
  assign cfg_read_enable = (!rst && (state == SeqSpacing || state == SeqStage || state == SeqControl)
                           && control_read) || (issue && instruction.opcode == OpLoadCfg)
                           || (!rst && (state == SeqNextPhase || state == SeqNextStage || state == SeqNextInteg));
  assign cfg_read_channel = current.packet.channel;
  assign cfg_read_slot = current_slot ^ (state == SeqNextPhase || state == SeqNextStage || state == SeqNextInteg);
  always_comb begin
    case (state)
      SeqNextPhase: cfg_read_word = SlotNhPhase;
      SeqNextStage: cfg_read_word = SlotSeqStage;
      SeqNextInteg: cfg_read_word = SlotIntegCtrl;
      SeqSpacing: cfg_read_word = SlotCorrCtrl;
      SeqStage: cfg_read_word = SlotSeqStage;
      SeqControl: cfg_read_word = SlotLoopCtrl;
      default: cfg_read_word = slot_word_t'(instruction.source_a);
    endcase
  end

  // Word of a global gain set, set 1 first
  function automatic float_t set_word(logic [StageGainSetWidth-1:0] set, slot_word_t word);
    float_t value;
    value = FloatZero;
    for (int unsigned index = 0; index < GainSetCount; index++) begin
      for (int unsigned k = 0; k < GainSetWords; k++) begin
        if (set == StageGainSetWidth'(index + 1) && word == SlotFllGain1 + slot_word_t'(k)) begin
          value = gain_sets[index][k];
        end
      end
    end
    return value;
  endfunction

  // Take the ten gain words from a global set when the slot's stage word names one. The set's word
  // is registered at the issue of its load, so it meets the slot RAM's data in the next cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      gain_pick <= 1'b0;
    end else begin
      gain_pick <= issue && instruction.opcode == OpLoadCfg && current_gain_set != '0
                   && slot_word_t'(instruction.source_a) >= SlotFllGain1
                   && slot_word_t'(instruction.source_a) <= SlotDllGain2;
    end
  end

  always_ff @(posedge clk) begin
    gain_value <= set_word(current_gain_set, slot_word_t'(instruction.source_a));
  end

  assign job_cfg_data = gain_pick ? gain_value : cfg_read_data;

  assign state_enable = issue && (instruction.opcode == OpLoadState || instruction.opcode == OpStore);
  assign state_write = instruction.opcode == OpStore;
  assign state_address = StateAddressWidth'({
    current.packet.channel,
    state_word_t'(
                                             instruction.opcode == OpStore ? operand_t'(instruction.destination)
                                                                           : instruction.source_a)
  });
  assign state_write_data = value_a;

  chp_ram_1p #(
      .Words(NumChannels * StateWords),
      .Width(FloatWidth)
  ) state_store (
      .clk(clk),
      .enable(state_enable),
      .write(state_write),
      .address(state_address),
      .write_data(state_write_data),
      .read_data(state_read_data)
  );

  // Choose the program, or end a job of an older task at once. A change between the Kalman
  // filter and a constant-bandwidth loop runs a switch program first.
  always_comb begin
    decode_stale = !current_handoff && !current.seed && (!owner_valid[current.packet.channel]
                                     || owner_task[current.packet.channel] != current.packet.task_num);
    decode_type = loop_type_e'(loop_ctrl[LoopTypeLsb+:LoopTypeWidth]);
    if (current_override[StageOverrideWidth-1]) begin
      decode_type = loop_type_e'(current_override[LoopTypeWidth-1:0]);
    end
    decode_supported = 1'b1;
    decode_kalman = 1'b0;
    decode_dispatch = ProgramSeed;
    case (decode_type)
      LoopFll:  decode_dispatch = ProgramFll;
      LoopPll2: decode_dispatch = ProgramPll2;
      LoopPll3: decode_dispatch = ProgramPll3;
      LoopKalman: begin
        decode_dispatch = ProgramKalman;
        decode_kalman   = 1'b1;
      end
      default:  decode_supported = 1'b0;
    endcase
    decode_program = decode_dispatch;
    if (current_handoff) begin
      decode_supported = 1'b1;
      decode_program   = ProgramHandoff;
    end else if (current.seed) begin
      decode_supported = 1'b1;
      decode_program   = ProgramSeed;
    end else if (decode_kalman && !kalman_active[current.packet.channel]) begin
      decode_program = ProgramKalmanEnter;
    end else if (!decode_kalman && kalman_active[current.packet.channel]) begin
      decode_program = ProgramKalmanLeave;
    end
  end

  always_comb begin
    loop_ctrl = control_read ? cfg_read_data : '0;
  end

  // Hold a job that has a record to offer at its end until the previous record is RecordSpacing
  // cycles old, because the DMA may drop a loop record that comes sooner. A job that ends early
  // waits the longest, and one that runs its whole program waits a few cycles at most.
  assign decode_record = !current_handoff && !current.seed && loop_ctrl[LoopRecordBit];
  assign record_offer  = state == SeqFinish && record_enable && !killed_now;
  assign record_early  = record_gap != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      record_gap <= '0;
    end else if (record_offer) begin
      record_gap <= RecordGapWidth'(RecordSpacing - 2);
    end else if (record_early) begin
      record_gap <= record_gap - 1'b1;
    end
  end

  // A job of an aborted channel finishes without a rate write, record or fault event
  assign killed_now = !current_handoff
                      && (killed || (abort_valid && abort_channel == current.packet.channel));

  // A handoff takes the datapath only when no packet or seed job waits
  assign handoff_start = state == SeqIdle && !rst && !job_valid && handoff_valid;
  assign handoff_capture = issue && instruction.opcode == OpRates && current_handoff;
  assign handoff_value_a = value_a;
  assign handoff_value_b = value_b;
  assign handoff_finish = state == SeqFinish && current_handoff;
  assign handoff_fault = fault;

  // Lock the job's slot from the cycle after the job is taken until it ends. The lock comes from
  // registers only, because the queue's SRAM output is too late for the configuration bus's ready,
  // and a write that lands in the take cycle comes before every read of the job.
  assign cfg_lock_valid = state != SeqIdle && state != SeqEvent && !current_handoff && !killed_now;
  assign cfg_lock_channel = current.packet.channel;
  assign cfg_lock_slot = current_slot;

  // Keep the job at the queue's head off a slot that a copy is writing or starts to write
  assign cfg_take_channel = job.packet.channel;
  assign cfg_take_slot = job.packet.generation[0];

  // Read the next interval's length when the channel has switched past the packet's generation
  assign next_read_now = job_valid && !job.seed && filled[job.packet.channel][!job.packet.generation[0]]
                         && switch_slot[job.packet.channel] != job.packet.generation[0];

  // Job control
  assign job_ready = state == SeqIdle && !rst && !cfg_lock_copying;
  assign busy = state != SeqIdle;
  assign long_job = job_kalman;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= SeqIdle;
      owner_valid <= '0;
      kalman_active <= '0;
      fault <= 1'b0;
      rates_written <= 1'b0;
      killed <= 1'b0;
      record_sequence <= '0;
    end else begin
      if (result_fault) begin
        fault <= 1'b1;
      end
      if (issue && instruction.opcode == OpRates) begin
        rates_written <= 1'b1;
      end
      if (abort_valid && abort_channel == current.packet.channel && state != SeqIdle) begin
        killed <= 1'b1;
      end
      if (abort_valid) begin
        owner_valid[abort_channel] <= 1'b0;
      end
      case (state)
        SeqIdle: begin
          fault <= 1'b0;
          rates_written <= 1'b0;
          killed <= abort_valid && abort_channel == job.packet.channel;
          if (job_valid && !cfg_lock_copying) begin
            state <= next_read_now ? SeqNextPhase : SeqSpacing;
          end else if (handoff_valid) begin
            state <= SeqControl;
          end
        end
        SeqNextPhase: state <= SeqNextStage;
        SeqNextStage: state <= SeqNextInteg;
        SeqNextInteg: state <= SeqSpacing;
        SeqSpacing: state <= SeqStage;
        SeqStage: state <= SeqControl;
        SeqControl: state <= SeqDecode;
        SeqDecode: begin
          if (decode_stale || !decode_supported) begin
            state <= decode_record && record_early ? SeqRecordWait : SeqFinish;
          end else begin
            state <= SeqRun;
          end
        end
        SeqRun: begin
          if ((issue && instruction.opcode == OpEnd) || skip_commit) begin
            state <= record_enable && record_early ? SeqRecordWait : SeqFinish;
          end
        end
        SeqRecordWait: begin
          if (!record_early || killed_now) begin
            state <= SeqFinish;
          end
        end
        SeqFinish: begin
          if (record_offer) begin
            record_sequence <= record_sequence + 1'b1;
          end
          if (current.seed && !current_handoff && !fault && !killed_now) begin
            owner_valid[current.packet.channel] <= 1'b1;
          end
          if (!current_handoff && !fault && (current.seed || rates_written)) begin
            kalman_active[current.packet.channel] <= !current.seed
                                                     && dispatch_program == ProgramKalman;
          end
          state <= fault && !killed_now && !current_handoff ? SeqEvent : SeqIdle;
        end
        SeqEvent: begin
          if (event_ready) begin
            state <= SeqIdle;
          end
        end
        default: state <= SeqIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      SeqIdle: begin
        current <= job;
        current_handoff <= !job_valid;
        current_slot <= job.packet.generation[0];
        control_read <= job_valid
                        && (job.seed || filled[job.packet.channel][job.packet.generation[0]]);
      end
      SeqControl: begin
        current_override <= control_read ? {
          cfg_read_data[StageLoopOverrideBit], cfg_read_data[StageLoopTypeLsb+:LoopTypeWidth]
        } : '0;
        current_gain_set <= control_read ? cfg_read_data[StageGainSetLsb+:StageGainSetWidth] : '0;
      end
      SeqDecode: begin
        stale <= decode_stale;
        unsupported <= !decode_stale && !decode_supported;
        record_enable <= decode_record;
        dispatch_program <= decode_dispatch;
        job_kalman <= !current_handoff && !current.seed && (decode_kalman || kalman_active[current.packet.channel]);
      end
      default: ;
    endcase
    if (state == SeqFinish && current.seed && !current_handoff && !fault && !killed_now) begin
      owner_task[current.packet.channel] <= current.packet.task_num;
    end
  end

  // Rate write, one cycle after its instruction issues
  always_ff @(posedge clk) begin
    if (rst) begin
      rate_valid <= 1'b0;
      latency_valid <= 1'b0;
    end else begin
      rate_valid <= issue && instruction.opcode == OpRates && !killed_now && !current_handoff;
      latency_valid <= issue && instruction.opcode == OpRates && !killed_now && !current_handoff;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && instruction.opcode == OpRates && !current_handoff) begin
      rate_write.channel <= current.packet.channel;
      rate_write.generation <= current.packet.generation;
      rate_write.task_num <= current.packet.task_num;
      rate_write.epoch <= current.packet.epoch;
      rate_write.carrier_freq <= value_a;
      rate_write.code_rate <= value_b;
      latency <= now - current.arrival;
    end
  end

  // Loop record and fault event at the end of a job
  assign finish_valid = state == SeqFinish && !current_handoff;
  assign finish_channel = current.packet.channel;
  assign finish_generation = current.packet.generation;
  assign job_done = state == SeqFinish && !current.seed && !current_handoff;
  assign fault_seen = state == SeqFinish && fault && !current_handoff;
  assign stale_seen = state == SeqFinish && stale;
  assign unsupported_seen = state == SeqFinish && unsupported;

  always_ff @(posedge clk) begin
    if (rst) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= record_offer;
    end
  end

  always_ff @(posedge clk) begin
    if (state == SeqFinish) begin
      record.header.record_type <= RecordLoop;
      record.header.channel <= 8'(current.packet.channel);
      record.header.generation <= current.packet.generation;
      record.header.task_num <= current.packet.task_num;
      record.header.sequence_num <= record_sequence;
      record.header.flags <= 16'({unsupported, stale, fault});
      record.time_stamp <= current.packet.sample_time;
      record.payload <= '0;
      record.payload[1] <= {
        current.packet.epoch, current.packet.pll_error, current.packet.fll_error
      };
      record.payload[2] <= {
        current.packet.dll_error,
        current.packet.cn0,
        current.packet.length_ms,
        current.packet.disc_valid,
        current.packet.locks,
        19'd0
      };
      if (rates_written) begin
        record.payload[0] <= {rate_write.carrier_freq, rate_write.code_rate};
        record.payload[3] <= {frequency_next, rate_next};
        record.payload[4] <= {bias_next, code_doppler};
        record.payload[5] <= {carrier, 32'd0};
      end
    end
  end

  assign event_valid = state == SeqEvent;
  assign event_out = '{
          kind: EventLoopFault,
          channel: current.packet.channel,
          generation: current.packet.generation,
          data: 32'd1
      };

endmodule
