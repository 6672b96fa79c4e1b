// Result and records of the acquisition engine

module chp_acq_report
  import chp_pkg::*;
  import chp_acq_pkg::*;
(
    input logic clk,
    input logic rst,

    // Job state
    input logic            report,
    input logic            range_failed,
    input logic            refining,
    input logic            active_record,
    input logic            active_named,
    input logic            active_request,
    input channel_t        active_channel,
    input logic     [31:0] cycles,
    input logic     [15:0] jobs,
    input rx_time_t        snapshot_time,

    // Peaks, floor and status of the job
    input peak_t       [     Peaks-1:0] peaks,
    input logic        [     Peaks-1:0] peak_valid,
    input logic        [FloorWidth-1:0] floor_sum,
    input logic        [PowerWidth-1:0] floor_mean,
    input logic        [RatioWidth-1:0] ratio,
    input logic        [PowerWidth-1:0] below,
    input logic        [PowerWidth-1:0] above,
    input logic signed [PhaseWidth-1:0] peak_frequency,
    input logic                         fft_seen,
    input logic                         product_seen,
    input logic                         sum_seen,

    output result_t     result,
    output acq_result_t answer,

    chp_record_if.source records
);

  localparam int unsigned RecordGap = 64;
  localparam int unsigned RecordGapWidth = $clog2(RecordGap + 1);

  logic [RecordGapWidth-1:0] record_gap;
  record_t second_record;
  logic [11:0] flags;
  record_t first_record;
  record_t second_record_next;
  logic record_first;
  logic record_capture;

  // Gather the result
  always_comb begin
    result = '0;
    if (!range_failed) begin
      result.peaks = peaks;
      result.peak_valid = peak_valid;
      result.floor_sum = floor_sum;
      result.floor_mean = floor_mean;
      result.ratio = ratio;
      result.below = refining ? below : '0;
      result.above = refining ? above : '0;
      result.peak_frequency = peak_frequency;
      result.fft_overflow = fft_seen;
      result.product_saturation = product_seen;
      result.sum_saturation = sum_seen;
      result.refined = refining;
    end
    result.cycles = cycles;
    result.snapshot_time = snapshot_time;
    result.named = active_named;
    result.channel = active_channel;
  end

  // Answer the sequencer
  always_ff @(posedge clk) begin
    if (report) begin
      answer <= '{
          from_request: active_request,
          named_channel: active_named,
          channel: active_channel,
          snapshot_time: snapshot_time,
          lag: result.peaks[0].lag,
          carrier_freq: result.peak_frequency,
          peak_power: result.peaks[0].power,
          early_power: result.peaks[0].early,
          late_power: result.peaks[0].late,
          below_power: result.below,
          above_power: result.above,
          floor_power: result.floor_mean
      };
    end
  end

  assign flags = {
    result.peak_valid,
    3'd0,
    result.named,
    result.refined,
    result.sum_saturation,
    result.product_saturation,
    result.fft_overflow
  };

  // Write two records per finished job. The second waits RecordGap cycles, because the DMA takes one
  // record per source into its landing register and needs up to 56 cycles to free it.
  assign record_first = report && active_record && !range_failed;

  always_comb begin
    first_record = '0;
    first_record.header.record_type = RecordAcquisition;
    first_record.header.channel = active_named ? 8'(active_channel) : 8'hFF;
    first_record.header.sequence_num = jobs + 1'b1;
    first_record.header.flags = {12'd0, active_request, refining, active_named, 1'b0};
    first_record.time_stamp = snapshot_time;
    first_record.payload[0] = {result.peaks[1].power, result.peaks[0].power};
    first_record.payload[1] = {result.peaks[3].power, result.peaks[2].power};
    for (int unsigned p = 0; p < Peaks; p++) begin
      first_record.payload[2][16*p+:16] = 16'(result.peaks[p].lag);
      first_record.payload[3][8*p+:8]   = 8'(result.peaks[p].bin);
    end
    first_record.payload[3][47:32] = result.ratio;
    first_record.payload[3][63:48] = 16'(flags);
    first_record.payload[4] = {result.peak_frequency, result.floor_mean};
    first_record.payload[5] = {result.above, result.below};

    second_record_next = first_record;
    second_record_next.header.sequence_num = jobs;
    second_record_next.header.flags[0] = 1'b1;
    for (int unsigned p = 0; p < Peaks; p++) begin
      second_record_next.payload[p] = {result.peaks[p].late, result.peaks[p].early};
    end
    second_record_next.payload[4] = 64'(floor_sum);
    second_record_next.payload[5] = 64'(result.cycles);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      records.valid <= 1'b0;
      records.record <= '0;
      second_record <= '0;
      record_capture <= 1'b0;
      record_gap <= '0;
    end else begin
      records.valid <= 1'b0;
      if (record_gap != '0) begin
        record_gap <= record_gap - 1'b1;
      end

      // Take the second record's words a cycle after the first, when the cycle count is final
      record_capture <= record_first;
      if (record_capture) begin
        second_record <= second_record_next;
      end
      if (record_first) begin
        records.valid <= 1'b1;
        records.record <= first_record;
        record_gap <= RecordGapWidth'(RecordGap);
      end else if (record_gap == RecordGapWidth'(1)) begin
        records.valid  <= 1'b1;
        records.record <= second_record;
      end
    end
  end

endmodule
