// Acquisition engine

module chp_acq
  import chp_pkg::*;
  import chp_acq_pkg::*;
#(
    parameter int unsigned FftLog2 = 15,
    parameter int unsigned CodeLength = chp_pkg::CodeLength,
    parameter int unsigned WriteDepth = 128
) (
    input logic clk,
    input logic rst,

    chp_snapshot_if.reader snapshot,
    chp_stream_if.sink     acq_requests,
    chp_stream_if.sink     acq_cancels,
    chp_stream_if.source   acq_results,
    chp_record_if.source   records,
    chp_csr_if.unit        csr
);

  localparam int unsigned SpectrumWidth = 32;

  typedef logic [FftLog2-1:0] index_t;

  logic engine_rst;
  logic flush;
  logic datapath_rst;
  logic offer_cancelled;
  logic cancel_offer;

  settings_t host;
  settings_t active;
  logic command_code;
  logic command_search;
  logic busy;
  logic code_ready;
  logic request_running;
  logic [3:0] state_code;
  logic [chp_regs_pkg::AcqErrorBits:0] error_set;
  logic result_write;
  result_t result;
  logic [31:0] jobs;

  logic pass_valid;
  pass_t pass;
  logic pass_take;
  logic source_busy;
  logic fetch_start;
  logic [BinWidth-1:0] fetch_bins;
  logic fetch_primed;
  logic clear;
  logic [LagWidth-1:0] refine_lag;
  peak_t [Peaks-1:0] peaks;
  logic [Peaks-1:0] peak_valid;
  logic [FloorWidth-1:0] floor_sum;
  logic [31:0] floor_count;
  logic [PowerWidth-1:0] below;
  logic [PowerWidth-1:0] above;
  logic fft_overflowed;
  logic sum_saturated;
  logic product_saturated;
  logic sink_pending;

  // Spectrum stores
  logic spectrum_read;
  logic spectrum_read_buffer;
  index_t spectrum_read_address;
  logic [SpectrumWidth-1:0] spectrum_data[2];
  logic code_read;
  index_t code_read_address;
  logic [SpectrumWidth-1:0] code_data;
  logic spectrum_write;
  logic spectrum_write_buffer;
  logic code_write;
  index_t write_address;
  logic [SpectrumWidth-1:0] write_data;

  logic write_pending;
  logic write_overflow;
  logic write_room;
  logic issue;

  // FFT
  logic fft_in_valid;
  logic fft_inverse;
  index_t fft_scale;
  logic signed [15:0] fft_in_re;
  logic signed [15:0] fft_in_im;
  logic fft_out_valid;
  logic signed [15:0] fft_out_re;
  logic signed [15:0] fft_out_im;
  index_t fft_out_index;
  logic fft_out_last;
  logic fft_out_overflow;
  logic fft_out_step;

  // The soft reset ends everything at once, the FFT included
  assign engine_rst = rst || csr.soft_reset;

  // Clear the datapath of a cancelled request as the soft reset would
  assign datapath_rst = engine_rst || flush;

  // Take a cancel in every cycle. A cancel of the offered request is kept through the soft reset,
  // which takes no request, so that the request is dropped once the reset ends.
  assign acq_cancels.ready = !rst;
  assign cancel_offer = acq_requests.valid && (offer_cancelled
      || acq_cancels.valid && acq_cancels.payload == acq_requests.payload.channel);

  always_ff @(posedge clk) begin
    if (rst || acq_requests.valid && acq_requests.ready) begin
      offer_cancelled <= 1'b0;
    end else if (cancel_offer) begin
      offer_cancelled <= 1'b1;
    end
  end

  chp_acq_csr #(
      .Log2Points(FftLog2),
      .CodeLength(CodeLength)
  ) registers (
      .clk(clk),
      .rst(rst),
      .csr(csr),
      .host(host),
      .command_code(command_code),
      .command_search(command_search),
      .busy(busy),
      .code_ready(code_ready),
      .owned(snapshot.granted),
      .request_running(request_running),
      .state_code(state_code),
      .error_set(error_set),
      .result_write(result_write),
      .result(result),
      .jobs(jobs)
  );

  chp_acq_control #(
      .CodeLength(CodeLength),
      .FillerPass(FftLog2 < 15)
  ) control (
      .clk(clk),
      .rst(engine_rst),
      .host(host),
      .command_code(command_code),
      .command_search(command_search),
      .active(active),
      .acq_requests(acq_requests),
      .acq_results(acq_results),
      .cancel_valid(acq_cancels.valid),
      .cancel_channel(acq_cancels.payload),
      .cancel_offer(cancel_offer),
      .flush(flush),
      .acquire(snapshot.acquire),
      .acquire_capture(snapshot.capture),
      .granted(snapshot.granted),
      .refused(snapshot.refused),
      .capturing(snapshot.capturing),
      .snapshot_length(snapshot.length),
      .snapshot_time(snapshot.start_time),
      .pass_valid(pass_valid),
      .pass(pass),
      .pass_take(pass_take),
      .source_busy(source_busy),
      .fetch_start(fetch_start),
      .fetch_bins(fetch_bins),
      .fetch_primed(fetch_primed),
      .clear(clear),
      .refine_lag(refine_lag),
      .peaks(peaks),
      .peak_valid(peak_valid),
      .floor_sum(floor_sum),
      .floor_count(floor_count),
      .below(below),
      .above(above),
      .fft_overflowed(fft_overflowed),
      .sum_saturated(sum_saturated),
      .product_saturated(product_saturated),
      .sink_pending(sink_pending || write_pending),
      .busy(busy),
      .code_ready(code_ready),
      .request_running(request_running),
      .state_code(state_code),
      .error_set(error_set),
      .result_write(result_write),
      .result(result),
      .jobs(jobs),
      .records(records)
  );

  chp_acq_source #(
      .Log2Points(FftLog2),
      .CodeLength(CodeLength)
  ) source (
      .clk(clk),
      .rst(datapath_rst),
      .settings(active),
      .pass_valid(pass_valid),
      .pass(pass),
      .pass_take(pass_take),
      .busy(source_busy),
      .write_room(write_room),
      .issue(issue),
      .fetch_start(fetch_start),
      .fetch_bins(fetch_bins),
      .fetch_primed(fetch_primed),
      .snapshot_request(snapshot.request),
      .snapshot_address(snapshot.address),
      .snapshot_response(snapshot.response),
      .snapshot_data(snapshot.data),
      .spectrum_read(spectrum_read),
      .spectrum_buffer(spectrum_read_buffer),
      .spectrum_address(spectrum_read_address),
      .spectrum_data(spectrum_data),
      .code_read(code_read),
      .code_address(code_read_address),
      .code_data(code_data),
      .fft_valid(fft_in_valid),
      .fft_inverse(fft_inverse),
      .fft_scale(fft_scale),
      .fft_re(fft_in_re),
      .fft_im(fft_in_im),
      .product_saturated(product_saturated)
  );

  chp_acq_fft #(
      .Log2Points(FftLog2)
  ) fft (
      .clk(clk),
      .rst(datapath_rst),
      .inverse(fft_inverse),
      .scale(fft_scale),
      .in_valid(fft_in_valid),
      .in_re(fft_in_re),
      .in_im(fft_in_im),
      .out_valid(fft_out_valid),
      .out_re(fft_out_re),
      .out_im(fft_out_im),
      .out_index(fft_out_index),
      .out_last(fft_out_last),
      .out_overflow(fft_out_overflow),
      .out_step(fft_out_step)
  );

  chp_acq_sink #(
      .Log2Points(FftLog2),
      .CodeLength(CodeLength)
  ) sink (
      .clk(clk),
      .rst(datapath_rst),
      .settings(active),
      .clear(clear),
      .refine_lag(refine_lag),
      .pass_push(pass_valid && pass_take),
      .pass(pass),
      .fft_valid(fft_out_valid),
      .fft_re(fft_out_re),
      .fft_im(fft_out_im),
      .fft_index(fft_out_index),
      .fft_last(fft_out_last),
      .fft_overflow(fft_out_overflow),
      .spectrum_write(spectrum_write),
      .spectrum_buffer(spectrum_write_buffer),
      .code_write(code_write),
      .write_address(write_address),
      .write_data(write_data),
      .peaks(peaks),
      .peak_valid(peak_valid),
      .floor_sum(floor_sum),
      .floor_count(floor_count),
      .below(below),
      .above(above),
      .fft_overflowed(fft_overflowed),
      .sum_saturated(sum_saturated),
      .pending(sink_pending)
  );

  chp_acq_spectrum #(
      .Log2Points(FftLog2),
      .WriteDepth(WriteDepth)
  ) spectra (
      .clk(clk),
      .rst(datapath_rst),
      .spectrum_write(spectrum_write),
      .spectrum_write_buffer(spectrum_write_buffer),
      .code_write(code_write),
      .write_address(write_address),
      .write_data(write_data),
      .spectrum_read(spectrum_read),
      .spectrum_read_buffer(spectrum_read_buffer),
      .spectrum_read_address(spectrum_read_address),
      .spectrum_data(spectrum_data),
      .code_read(code_read),
      .code_read_address(code_read_address),
      .code_data(code_data),
      .issue(issue),
      .retire(fft_out_step),
      .write_room(write_room),
      .write_pending(write_pending),
      .write_overflow(write_overflow)
  );

endmodule
