// Command sequencing of the acquisition engine

module chp_acq_control
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_acq_pkg::*;
#(
    parameter int unsigned CodeLength = chp_pkg::CodeLength,
    parameter bit FillerPass = 1'b0
) (
    input logic clk,
    input logic rst,

    // Commands and settings from the registers
    input  settings_t host,
    input  logic      command_code,
    input  logic      command_search,
    output settings_t active,

    // Sequencer requests and results
    chp_stream_if.sink   acq_requests,
    chp_stream_if.source acq_results,

    // Cancels of sequencer requests, and the datapath reset that ends one
    input  logic     cancel_valid,
    input  channel_t cancel_channel,
    input  logic     cancel_offer,
    output logic     flush,

    // Snapshot ownership
    output logic            acquire,
    output logic            acquire_capture,
    input  logic            granted,
    input  logic            refused,
    input  logic            capturing,
    input  logic     [16:0] snapshot_length,
    input  rx_time_t        snapshot_time,

    // Pass schedule
    output logic                 pass_valid,
    output pass_t                pass,
    input  logic                 pass_take,
    input  logic                 source_busy,
    output logic                 fetch_start,
    output logic  [BinWidth-1:0] fetch_bins,
    input  logic                 fetch_primed,

    // Sink
    output logic                   clear,
    output logic  [  LagWidth-1:0] refine_lag,
    input  peak_t [     Peaks-1:0] peaks,
    input  logic  [     Peaks-1:0] peak_valid,
    input  logic  [FloorWidth-1:0] floor_sum,
    input  logic  [          31:0] floor_count,
    input  logic  [PowerWidth-1:0] below,
    input  logic  [PowerWidth-1:0] above,
    input  logic                   fft_overflowed,
    input  logic                   sum_saturated,
    input  logic                   product_saturated,
    input  logic                   sink_pending,

    // Status and results
    output logic                     busy,
    output logic                     code_ready,
    output logic                     request_running,
    output logic    [           3:0] state_code,
    output logic    [AcqErrorBits:0] error_set,
    output logic                     result_write,
    output result_t                  result,
    output logic    [          31:0] jobs,

    chp_record_if.source records
);

  localparam int unsigned BlockSamples = 2 * CodeLength;
  localparam int unsigned SumWidth = 24;
  localparam logic [1:0] FlushCycles = 2'd3;

  typedef enum logic [3:0] {
    StateIdle         = 4'd0,
    StateCode         = 4'd1,
    StateClaim        = 4'd2,
    StateRetry        = 4'd3,
    StateCapture      = 4'd4,
    StateCheck        = 4'd5,
    StatePrime        = 4'd6,
    StateRun          = 4'd7,
    StatePeak         = 4'd8,
    StateRatio        = 4'd9,
    StateFloor        = 4'd10,
    StateReport       = 4'd11,
    StateAnswer       = 4'd12,
    StateRequestSetup = 4'd13,
    StateCancel       = 4'd14
  } state_e;

  state_e state;
  logic request;
  logic refining;
  logic code_pending;
  logic range_failed;
  logic [31:0] cycles;
  logic [BlockWidth:0] count;
  logic [SumWidth-1:0] span;
  logic [StrideWidth-1:0] stride_mod;
  logic signed [PhaseWidth-1:0] bin_first;
  logic [BinWidth-1:0] bin_count;
  logic signed [PhaseWidth-1:0] peak_frequency;
  logic [BinWidth-1:0] frequency_count;
  logic fft_seen;
  logic product_seen;
  logic sum_seen;
  logic settings_ok;
  logic start_code;
  logic start_search;
  logic start_request;
  logic check_failed;
  logic cancel_running;
  logic answering;
  logic [1:0] flush_count;
  logic active_valid;
  acq_request_t request_payload;

  logic schedule_done;
  acq_result_t answer;

  // Divider
  logic divide_start;
  logic [63:0] dividend;
  logic [31:0] divisor;
  logic divide_busy;
  logic divide_done;
  logic [63:0] quotient;
  logic [RatioWidth-1:0] ratio;
  logic [PowerWidth-1:0] floor_mean;

  assign settings_ok = host.blocks != '0 && 32'(host.blocks) <= MaxBlocks && host.bin_total != '0
                       && host.stride != '0;
  assign start_code = state == StateIdle && command_code;
  assign start_search = state == StateIdle && command_search && !command_code && settings_ok
                        && code_ready;
  assign start_request = state == StateIdle && !command_code && !command_search
                         && acq_requests.valid && !cancel_offer;
  assign acq_requests.ready = (start_request || cancel_offer) && !rst;

  // End a cancelled request before its answer is offered. An answer already being reported crosses
  // the cancel and goes out.
  assign answering = state == StateReport || state == StateAnswer;
  assign cancel_running = cancel_valid && request && cancel_channel == active.channel && !answering;
  assign flush = state == StateCancel;
  assign request_payload = acq_requests.payload;
  assign clear = start_code || start_search || start_request;
  assign active_valid = active.blocks != '0 && 32'(active.blocks) <= MaxBlocks
                        && active.bin_total != '0 && active.stride != '0;
  assign check_failed = state == StateCheck && count == '0 && 32'(stride_mod) < CodeLength
                        && (span > SumWidth'(snapshot_length) || !active_valid);

  // Refuse what cannot start
  always_comb begin
    error_set = '0;
    if (command_search && (state != StateIdle || command_code)) begin
      error_set[AcqErrorBusy] = 1'b1;
    end else if (command_search && !settings_ok) begin
      error_set[AcqErrorSettings] = 1'b1;
    end else if (command_search && !code_ready) begin
      error_set[AcqErrorNoCode] = 1'b1;
    end
    if (command_code && state != StateIdle) begin
      error_set[AcqErrorBusy] = 1'b1;
    end
    if (state == StateClaim && refused && !request) begin
      error_set[AcqErrorSnapshotBusy] = 1'b1;
    end
    if (check_failed && !request) begin
      error_set[AcqErrorRange] = 1'b1;
    end
    error_set[AcqErrorFftOverflow] = busy && fft_overflowed && !fft_seen;
    error_set[AcqErrorProductSaturation] = busy && product_saturated && !product_seen;
    error_set[AcqErrorSumSaturation] = busy && sum_saturated && !sum_seen;
    error_set[AcqErrorRecordDrop] = records.dropped;
    error_set[AcqIrqDoneBit] = result_write;
  end

  // Schedule the passes of the job
  chp_acq_schedule #(
      .CodeLength(CodeLength),
      .FillerPass(FillerPass)
  ) schedule (
      .clk(clk),
      .rst(rst),
      .restart(state == StateIdle || state == StateCancel || state == StatePrime
               || state == StateCheck),
      .restart_code(state == StateIdle || state == StateCancel),
      .code_running(state == StateCode),
      .search_running(state == StateRun),
      .refining(refining),
      .bin_first(bin_first),
      .bin_count(bin_count),
      .blocks(active.blocks),
      .freq_step(active.freq_step),
      .stride(active.stride),
      .stride_mod(stride_mod),
      .pass_valid(pass_valid),
      .pass(pass),
      .pass_take(pass_take),
      .done(schedule_done)
  );

  assign fetch_bins = bin_count;
  assign refine_lag = peaks[0].lag;

  // Run commands and requests
  always_ff @(posedge clk) begin
    if (rst) begin
      state <= StateIdle;
      active <= '0;
      request <= 1'b0;
      refining <= 1'b0;
      code_ready <= 1'b0;
      code_pending <= 1'b0;
      range_failed <= 1'b0;
      acquire <= 1'b0;
      acquire_capture <= 1'b0;
      cycles <= '0;
      count <= '0;
      span <= '0;
      stride_mod <= '0;
      bin_first <= '0;
      bin_count <= '0;
      peak_frequency <= '0;
      frequency_count <= '0;
      fetch_start <= 1'b0;
      fft_seen <= 1'b0;
      product_seen <= 1'b0;
      sum_seen <= 1'b0;
      divide_start <= 1'b0;
      dividend <= '0;
      divisor <= '0;
      ratio <= '0;
      floor_mean <= '0;
      flush_count <= '0;
      result_write <= 1'b0;
      acq_results.valid <= 1'b0;
      jobs <= '0;
    end else begin
      fetch_start <= 1'b0;
      divide_start <= 1'b0;
      result_write <= 1'b0;
      cycles <= cycles + 1'b1;
      if (product_saturated) begin
        product_seen <= 1'b1;
      end
      if (fft_overflowed) begin
        fft_seen <= 1'b1;
      end
      if (sum_saturated) begin
        sum_seen <= 1'b1;
      end

      case (state)
        StateIdle: begin
          cycles <= 32'd1;
          refining <= 1'b0;
          range_failed <= 1'b0;
          fft_seen <= 1'b0;
          product_seen <= 1'b0;
          sum_seen <= 1'b0;
          if (start_code) begin
            active <= host;
            code_ready <= 1'b0;
            state <= StateCode;
          end else if (start_search) begin
            active <= host;
            request <= 1'b0;
            bin_first <= host.freq_first;
            bin_count <= host.bin_total;
            acquire <= 1'b1;
            acquire_capture <= 1'b0;
            state <= StateClaim;
          end else if (start_request) begin
            active <= host;
            active.xa_taps <= request_payload.xa_taps;
            active.xa_init <= request_payload.xa_init;
            active.xbi_taps <= request_payload.xbi_taps;
            active.xbi_init <= request_payload.xbi_init;
            active.xbq_taps <= request_payload.xbq_taps;
            active.xbq_init <= request_payload.xbq_init;
            active.code_length <= request_payload.code_length;
            active.xa_short <= request_payload.xa_short_cycle;
            active.named <= 1'b1;
            active.channel <= request_payload.channel;
            active.refine <= 1'b1;
            request <= 1'b1;
            code_ready <= 1'b0;
            bin_first <= request_payload.carrier_freq;
            bin_count <= request_payload.bin_count[5:0] == '0
                         ? BinWidth'(1) : BinWidth'(request_payload.bin_count);
            frequency_count <= request_payload.bin_count[5:0] == '0
                               ? '0 : BinWidth'((request_payload.bin_count - 1'b1) >> 1);
            state <= StateRequestSetup;
          end
        end

        // Centre the bins of a request on its carrier frequency
        StateRequestSetup: begin
          if (frequency_count != '0) begin
            bin_first <= bin_first - active.freq_step;
            frequency_count <= frequency_count - 1'b1;
          end else begin
            active.freq_first <= bin_first;
            active.bin_total <= bin_count;
            acquire <= 1'b1;
            acquire_capture <= 1'b1;
            state <= StateClaim;
          end
        end

        // Code spectrum: one code pass and one zero pass to push it out
        StateCode: begin
          if (schedule_done && !source_busy && !sink_pending) begin
            code_ready <= 1'b1;
            state <= code_pending ? StateCapture : StateIdle;
            code_pending <= 1'b0;
          end
        end

        // Ask for the memory, and for a request wait for it
        StateClaim: begin
          if (granted) begin
            if (request) begin
              code_pending <= 1'b1;
              state <= StateCode;
            end else begin
              state <= StateCheck;
              count <= active.blocks - 1'b1;
              span <= SumWidth'(BlockSamples);
              stride_mod <= active.stride;
            end
          end else if (refused) begin
            acquire <= 1'b0;
            state   <= request ? StateRetry : StateIdle;
          end
        end

        StateRetry: begin
          acquire <= 1'b1;
          state   <= StateClaim;
        end

        StateCapture: begin
          if (!capturing) begin
            state <= StateCheck;
            count <= active.blocks - 1'b1;
            span <= SumWidth'(BlockSamples);
            stride_mod <= active.stride;
          end
        end

        // Find the span of the blocks and the stride modulo the code length
        StateCheck: begin
          if (count != '0) begin
            span  <= span + SumWidth'(active.stride);
            count <= count - 1'b1;
          end else if (32'(stride_mod) >= CodeLength) begin
            stride_mod <= stride_mod - StrideWidth'(CodeLength);
          end else if (check_failed) begin
            range_failed <= 1'b1;
            acquire <= 1'b0;
            if (request) begin
              state <= StateReport;
            end else begin
              state <= StateIdle;
            end
          end else begin
            fetch_start <= 1'b1;
            state <= StatePrime;
          end
        end

        StatePrime: begin
          if (!fetch_start && fetch_primed) begin
            state <= StateRun;
          end
        end

        StateRun: begin
          if (schedule_done && !source_busy && !sink_pending) begin
            if (refining) begin
              state <= StateRatio;
            end else begin
              state <= StatePeak;
              peak_frequency <= active.freq_first;
              frequency_count <= peaks[0].bin;
            end
          end
        end

        // Frequency of peak 0, then the refine bins around it
        StatePeak: begin
          if (frequency_count != '0) begin
            peak_frequency  <= peak_frequency + active.freq_step;
            frequency_count <= frequency_count - 1'b1;
          end else if (active.refine && peak_valid[0]) begin
            refining <= 1'b1;
            bin_first <= peak_frequency - (active.freq_step >>> 1);
            bin_count <= BinWidth'(2);
            fetch_start <= 1'b1;
            state <= StatePrime;
          end else begin
            state <= StateRatio;
          end
        end

        // Secondary-peak ratio, then the floor mean
        StateRatio: begin
          if (!divide_busy && !divide_done && !divide_start) begin
            divide_start <= 1'b1;
            dividend <= {24'd0, peaks[0].power, 8'd0};
            divisor <= peak_valid[1] ? peaks[1].power : '0;
          end else if (divide_done) begin
            ratio <= quotient[63:RatioWidth] != '0 ? '1 : quotient[RatioWidth-1:0];
            state <= StateFloor;
          end
        end

        StateFloor: begin
          if (!divide_busy && !divide_done && !divide_start) begin
            divide_start <= 1'b1;
            dividend <= 64'(floor_sum);
            divisor <= floor_count;
          end else if (divide_done) begin
            floor_mean <= quotient[63:PowerWidth] != '0 ? '1 : quotient[PowerWidth-1:0];
            state <= StateReport;
          end
        end

        StateReport: begin
          result_write <= !range_failed;
          jobs <= range_failed ? jobs : jobs + 1'b1;
          acquire <= 1'b0;
          acq_results.valid <= 1'b1;
          state <= StateAnswer;
        end

        StateAnswer: begin
          if (acq_results.ready) begin
            acq_results.valid <= 1'b0;
            request <= 1'b0;
            state <= StateIdle;
          end
        end

        // Hold the datapath in reset while the last snapshot reads of the request land
        StateCancel: begin
          flush_count <= flush_count - 1'b1;
          if (flush_count == 2'd1) begin
            state <= StateIdle;
          end
        end

        default: state <= StateIdle;
      endcase

      // Drop a cancelled request and its snapshot
      if (cancel_running) begin
        state <= StateCancel;
        flush_count <= FlushCycles;
        request <= 1'b0;
        code_pending <= 1'b0;
        acquire <= 1'b0;
        acquire_capture <= 1'b0;
        fetch_start <= 1'b0;
        divide_start <= 1'b0;
      end
    end
  end

  chp_acq_divide #(
      .DividendWidth(64),
      .DivisorWidth (32)
  ) divider (
      .clk(clk),
      .rst(rst || flush),
      .start(divide_start),
      .dividend(dividend),
      .divisor(divisor),
      .busy(divide_busy),
      .done(divide_done),
      .quotient(quotient)
  );

  // Report the finished job
  chp_acq_report reporter (
      .clk(clk),
      .rst(rst),
      .report(state == StateReport),
      .range_failed(range_failed),
      .refining(refining),
      .active_record(active.record),
      .active_named(active.named),
      .active_request(request),
      .active_channel(active.channel),
      .cycles(cycles),
      .jobs(jobs[15:0]),
      .snapshot_time(snapshot_time),
      .peaks(peaks),
      .peak_valid(peak_valid),
      .floor_sum(floor_sum),
      .floor_mean(floor_mean),
      .ratio(ratio),
      .below(below),
      .above(above),
      .peak_frequency(peak_frequency),
      .fft_seen(fft_seen),
      .product_seen(product_seen),
      .sum_seen(sum_seen),
      .result(result),
      .answer(answer),
      .records(records)
  );

  assign acq_results.payload = answer;

  assign busy = state != StateIdle;
  assign request_running = request;
  assign state_code = state;

endmodule
