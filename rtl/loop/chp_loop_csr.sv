// Loop engine registers

module chp_loop_csr
  import chp_pkg::*;
  import chp_regs_pkg::*;
  import chp_loop_pkg::*;
(
    input logic           clk,
    input logic           rst,
          chp_csr_if.unit csr,

    input logic     [             6:0] waiting,
    input logic                        busy,
    input logic                        job_done,
    input logic                        fault_seen,
    input channel_t                    fault_channel,
    input logic                        stale_seen,
    input logic                        stale_dropped,
    input logic                        superseded,
    input logic                        unsupported_seen,
    input logic                        record_dropped,
    input logic                        latency_valid,
    input logic     [ArrivalWidth-1:0] latency,

    output float_t    [ GlobalCount-1:0] globals,
    output gain_set_t [GainSetCount-1:0] gain_sets
);

  localparam int unsigned WordShift = 2;
  localparam int unsigned SetShift = WordShift + $clog2(GainSetStrideWords);
  localparam logic [9:0] GainSetsBytes = 10'(GainSetCount * GainSetStrideWords * 4);
  localparam logic [3:0] FullWord = 4'hF;

  logic [LoopErrorBits-1:0] error;
  logic [LoopErrorBits-1:0] irq_enable;
  logic [LoopErrorBits-1:0] error_set;
  logic [31:0] jobs;
  logic [31:0] faults;
  logic [31:0] stale;
  logic [31:0] superseded_count;
  logic [31:0] record_drops;
  channel_t last_fault_channel;
  logic [ArrivalWidth-1:0] max_latency;

  // Reset values: a TCXO's h0 and h-2, the correlation fit of the full-band front end, and an
  // initial covariance for a channel that is already locked
  localparam float_t [GlobalCount-1:0] GlobalReset = '{
      32'h3F80_0000,
      32'h3F80_0000,
      32'h3C23_D70A,
      32'h3C23_D70A,
      32'hBFB8_AAE6,
      32'hBE4B_1AB5,
      32'h3F81_1CC6,
      32'h1EBC_E508,
      32'h206C_1E4A
  };

  logic [9:0] offset;
  logic global_hit;
  logic [3:0] global_index;
  logic [9:0] gain_offset;
  logic gain_hit;
  logic [$clog2(GainSetCount)-1:0] gain_set_index;
  logic [$clog2(GainSetStrideWords)-1:0] gain_word_index;
  logic write;
  logic read_valid;
  logic [31:0] read_value;

  assign offset = {csr.address, WordShift'(0)};
  assign write = csr.request && csr.write && csr.write_strobe == FullWord;

  // Global Kalman parameters sit on consecutive words from LoopClockH0
  assign global_index = 4'((offset - LoopClockH0) >> WordShift);
  assign global_hit = offset >= LoopClockH0 && offset <= LoopInitRate;

  // Gain sets sit on a stride of 16 words from LoopGainSet1, with the words past the tenth unmapped
  assign gain_offset = offset - LoopGainSet1;
  assign gain_set_index = gain_offset[SetShift+:$clog2(GainSetCount)];
  assign gain_word_index = gain_offset[WordShift+:$clog2(GainSetStrideWords)];
  assign gain_hit = offset >= LoopGainSet1 && gain_offset < GainSetsBytes
                    && 32'(gain_word_index) < GainSetWords;

  // Count with a ripple carry, which is short enough for a counter and far smaller than the
  // parallel-prefix adder that the flow maps a + to
  function automatic logic [31:0] count_up(logic [31:0] value, logic [1:0] amount);
    logic [31:0] sum;
    logic carry;
    carry = 1'b0;
    for (int unsigned index = 0; index < 32; index++) begin
      logic addend;
      addend = index < 2 ? amount[index] : 1'b0;
      sum[index] = value[index] ^ addend ^ carry;
      carry = (value[index] & addend) | (carry & (value[index] ^ addend));
    end
    return sum;
  endfunction

  function automatic logic above(logic [ArrivalWidth-1:0] value, logic [ArrivalWidth-1:0] limit);
    logic greater;
    greater = 1'b0;
    for (int unsigned index = 0; index < ArrivalWidth; index++) begin
      greater = (value[index] & !limit[index]) | (!(value[index] ^ limit[index]) & greater);
    end
    return greater;
  endfunction

  always_comb begin
    error_set = '0;
    error_set[LoopErrorFault] = fault_seen;
    error_set[LoopErrorStale] = stale_seen || stale_dropped;
    error_set[LoopErrorSuperseded] = superseded;
    error_set[LoopErrorUnsupported] = unsupported_seen;
    error_set[LoopErrorRecordDrop] = record_dropped;
  end

  // Decode reads
  always_comb begin
    read_valid = 1'b1;
    read_value = '0;
    case (offset)
      LoopStatus: begin
        read_value[6:0] = waiting;
        read_value[LoopStatusBusyBit] = busy;
      end
      LoopError: read_value = 32'(error);
      LoopIrqEnable: read_value = 32'(irq_enable);
      LoopJobs: read_value = jobs;
      LoopFaults: read_value = faults;
      LoopStale: read_value = stale;
      LoopSuperseded: read_value = superseded_count;
      LoopFaultChannel: read_value = 32'(last_fault_channel);
      LoopMaxLatency: read_value = 32'(max_latency);
      LoopRecordDrops: read_value = record_drops;
      default: begin
        if (global_hit) begin
          read_value = globals[global_index];
        end else if (gain_hit) begin
          read_value = gain_sets[gain_set_index][gain_word_index];
        end else begin
          read_valid = 1'b0;
        end
      end
    endcase
  end

  // Counters and sticky bits
  always_ff @(posedge clk) begin
    if (rst) begin
      error <= '0;
      irq_enable <= '0;
      jobs <= '0;
      faults <= '0;
      stale <= '0;
      superseded_count <= '0;
      record_drops <= '0;
      last_fault_channel <= '0;
      max_latency <= '0;
      globals <= GlobalReset;
      for (int unsigned set = 0; set < GainSetCount; set++) begin
        for (int unsigned word = 0; word < GainSetWords; word++) begin
          gain_sets[set][word] <= page_reset_value(PageFllGain1 + page_word_t'(word));
        end
      end
      csr.interrupt <= 1'b0;
    end else begin
      jobs <= count_up(jobs, {1'b0, job_done});
      faults <= count_up(faults, {1'b0, fault_seen});
      stale <= count_up(stale, {stale_seen && stale_dropped, stale_seen != stale_dropped});
      superseded_count <= count_up(superseded_count, {1'b0, superseded});
      record_drops <= count_up(record_drops, {1'b0, record_dropped});
      if (fault_seen) begin
        last_fault_channel <= fault_channel;
      end
      if (write && offset == LoopError) begin
        error <= (error & ~csr.write_data[LoopErrorBits-1:0]) | error_set;
      end else begin
        error <= error | error_set;
      end
      if (write && global_hit) begin
        globals[global_index] <= csr.write_data;
      end
      if (write && gain_hit) begin
        gain_sets[gain_set_index][gain_word_index] <= csr.write_data;
      end
      if (write && offset == LoopIrqEnable) begin
        irq_enable <= csr.write_data[LoopErrorBits-1:0];
      end
      if (write && offset == LoopMaxLatency) begin
        max_latency <= '0;
      end else if (latency_valid && above(latency, max_latency)) begin
        max_latency <= latency;
      end
      csr.interrupt <= (error_set & ~error & irq_enable) != '0;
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
    csr.error <= !read_valid || (csr.write && csr.write_strobe != FullWord)
                 || (csr.write && !(offset == LoopError || offset == LoopIrqEnable
                                    || offset == LoopMaxLatency || global_hit || gain_hit));
  end

endmodule
