// Channel sequencer registers

module chp_seq_csr
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_seq_pkg::*;
(
    input logic           clk,
    input logic           rst,
          chp_csr_if.unit csr,

    output seq_settings_t settings,

    // Host command to the engine
    output logic           command_valid,
    output channel_t       command_channel,
    output logic     [1:0] command_op,
    input  logic           command_take,

    // Status from the engine and the record port
    input logic record_built,
    input logic record_overflow,
    input logic record_dropped,
    input logic result_dropped,
    input logic command_refused,

    // Low bits of SeqTransitions, the number of the next record
    output logic [15:0] next_sequence
);

  localparam int unsigned WordShift = 2;
  localparam logic [3:0] FullWord = 4'hF;

  // Stage register bits 31:8 that are kept: loop override, gain set, combining and lengths
  localparam logic [23:0] StageFieldMask = 24'hFF_7F1F;

  logic [9:0] offset;
  logic write;
  logic known;
  logic writable;
  logic [31:0] read_value;

  logic auto_handoff;
  logic [SeqStatusBits-1:0] status;
  logic [SeqStatusBits-1:0] irq_enable;
  logic [SeqStatusBits-1:0] status_set;
  logic [TimerWidth-1:0] handoff_timeout;
  logic [TimerWidth-1:0] pull_in_timeout;
  logic [TimerWidth-1:0] nh20_timeout;
  logic [TimerWidth-1:0] loss_time;
  logic [TimerWidth-1:0] search_timeout;
  logic [31:0] limits;
  logic [31:0] start_lead;
  logic [5:0] search_bins;
  logic [23:0] pull_in_word;
  logic [23:0] nh20_word;
  logic [23:0] loss_word;
  logic [SeqTrackSteps-1:0][24:0] track_word;
  logic [SeqTrackSteps-1:0][TimerWidth-1:0] track_dwell;
  logic [31:0] record_drops;
  logic [31:0] transitions;
  logic [1:0] records_lost;
  logic command_write;
  logic command_busy_refused;

  assign offset = {csr.address, WordShift'(0)};
  assign write  = csr.request && csr.write && csr.write_strobe == FullWord && writable;

  // Decode reads
  always_comb begin
    known = 1'b1;
    writable = 1'b1;
    read_value = '0;
    case (offset)
      SeqControl: read_value[SeqAutoHandoffBit] = auto_handoff;
      SeqStatus: read_value = 32'(status);
      SeqIrqEnable: read_value = 32'(irq_enable);
      SeqCommand: read_value = '0;
      SeqHandoffTimeout: read_value = 32'(handoff_timeout);
      SeqPullInTimeout: read_value = 32'(pull_in_timeout);
      SeqNh20Timeout: read_value = 32'(nh20_timeout);
      SeqLossTime: read_value = 32'(loss_time);
      SeqSearchTimeout: read_value = 32'(search_timeout);
      SeqLimits: read_value = limits;
      SeqStartLead: read_value = start_lead;
      SeqSearchBins: read_value = 32'(search_bins);
      SeqPullInWord: read_value = {pull_in_word, 8'h00};
      SeqNh20Word: read_value = {nh20_word, 8'h00};
      SeqLossWord: read_value = {loss_word, 8'h00};
      SeqTransitions: begin
        read_value = transitions;
        writable   = 1'b0;
      end
      SeqRecordDrops: begin
        read_value = record_drops;
        writable   = 1'b0;
      end
      default: begin
        known = 1'b0;
        writable = 1'b0;
        for (int unsigned k = 0; k < SeqTrackSteps; k++) begin
          if (offset == SeqTrackWord0 + 10'(4 * k)) begin
            known = 1'b1;
            writable = 1'b1;
            read_value = {track_word[k][24:1], 7'd0, track_word[k][0]};
          end
          if (offset == SeqTrackDwell0 + 10'(4 * k)) begin
            known = 1'b1;
            writable = 1'b1;
            read_value = 32'(track_dwell[k]);
          end
        end
      end
    endcase
  end

  // Take a host command; a second one before the engine took the first is refused
  assign command_write = write && offset == SeqCommand;
  assign command_busy_refused = command_write && command_valid && !command_take;

  assign records_lost = 2'(record_overflow) + 2'(record_dropped);
  assign next_sequence = transitions[15:0];

  always_comb begin
    status_set = '0;
    status_set[SeqStatusRecordDropped] = record_overflow || record_dropped;
    status_set[SeqStatusResultDropped] = result_dropped;
    status_set[SeqStatusCommandRefused] = command_refused || command_busy_refused;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      auto_handoff <= 1'b0;
      status <= '0;
      irq_enable <= '0;
      handoff_timeout <= 16'd10;
      pull_in_timeout <= 16'd1000;
      nh20_timeout <= 16'd200;
      loss_time <= 16'd200;
      search_timeout <= 16'd2000;
      limits <= 32'h0703_0203;
      start_lead <= 32'd1_329_900;
      search_bins <= 6'd5;
      pull_in_word <= 24'h83_0101;
      nh20_word <= 24'h81_0101;
      loss_word <= 24'h83_0101;
      track_word <= {25'd0, 25'd0, {24'h91_1414, 1'b1}, {24'h91_0101, 1'b1}};
      track_dwell <= {16'd0, 16'd0, 16'd0, 16'd200};
      transitions <= '0;
      record_drops <= '0;
      command_valid <= 1'b0;
      command_channel <= '0;
      command_op <= '0;
      csr.interrupt <= 1'b0;
    end else begin
      transitions  <= transitions + 32'(record_built);
      record_drops <= record_drops + 32'(records_lost);

      if (write && offset == SeqStatus) begin
        status <= (status & ~csr.write_data[SeqStatusBits-1:0]) | status_set;
      end else begin
        status <= status | status_set;
      end
      csr.interrupt <= (status_set & ~status & irq_enable) != '0;

      if (command_take) command_valid <= 1'b0;
      if (command_write && (!command_valid || command_take)) begin
        command_valid <= 1'b1;
        command_channel <= csr.write_data[SeqCommandChannelLsb+:ChannelWidth];
        command_op <= csr.write_data[SeqCommandOpLsb+:2];
      end

      if (write) begin
        case (offset)
          SeqControl: auto_handoff <= csr.write_data[SeqAutoHandoffBit];
          SeqIrqEnable: irq_enable <= csr.write_data[SeqStatusBits-1:0];
          SeqHandoffTimeout: handoff_timeout <= csr.write_data[TimerWidth-1:0];
          SeqPullInTimeout: pull_in_timeout <= csr.write_data[TimerWidth-1:0];
          SeqNh20Timeout: nh20_timeout <= csr.write_data[TimerWidth-1:0];
          SeqLossTime: loss_time <= csr.write_data[TimerWidth-1:0];
          SeqSearchTimeout: search_timeout <= csr.write_data[TimerWidth-1:0];
          SeqLimits: limits <= csr.write_data & 32'h071F_0F0F;
          SeqStartLead: start_lead <= csr.write_data;
          SeqSearchBins: search_bins <= csr.write_data[5:0];
          SeqPullInWord: pull_in_word <= csr.write_data[31:8] & StageFieldMask;
          SeqNh20Word: nh20_word <= csr.write_data[31:8] & StageFieldMask;
          SeqLossWord: loss_word <= csr.write_data[31:8] & StageFieldMask;
          default: begin
            for (int unsigned k = 0; k < SeqTrackSteps; k++) begin
              if (offset == SeqTrackWord0 + 10'(4 * k)) begin
                track_word[k] <= {
                  csr.write_data[31:8] & StageFieldMask, csr.write_data[SeqTrackEnableBit]
                };
              end
              if (offset == SeqTrackDwell0 + 10'(4 * k)) begin
                track_dwell[k] <= csr.write_data[TimerWidth-1:0];
              end
            end
          end
        endcase
      end
    end
  end

  // Answer every request on the next cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      csr.response <= 1'b0;
    end else begin
      csr.response <= csr.request;
    end
  end

  always_ff @(posedge clk) begin
    csr.read_data <= read_value;
    csr.error <= !known || (csr.write && (csr.write_strobe != FullWord || !writable));
  end

  // Publish the settings
  always_comb begin
    settings.auto_handoff = auto_handoff;
    settings.handoff_timeout = handoff_timeout;
    settings.pull_in_timeout = pull_in_timeout;
    settings.nh20_timeout = nh20_timeout;
    settings.loss_time = loss_time;
    settings.search_timeout = search_timeout;
    settings.nh20_retries = limits[SeqNh20RetriesLsb+:CountWidth];
    settings.reacquisitions = limits[SeqReacquisitionsLsb+:CountWidth];
    settings.search_shift = limits[SeqSearchShiftLsb+:5];
    settings.loss_mask = lock_flags_t'(limits[SeqLossMaskLsb+:3]);
    settings.start_lead = start_lead;
    settings.search_bins = search_bins;
    settings.pull_in_word = pull_in_word;
    settings.nh20_word = nh20_word;
    settings.loss_word = loss_word;
    for (int unsigned k = 0; k < SeqTrackSteps; k++) begin
      settings.track_word[k]   = track_word[k][24:1];
      settings.track_enable[k] = track_word[k][0];
      settings.track_dwell[k]  = track_dwell[k];
    end
  end

endmodule
