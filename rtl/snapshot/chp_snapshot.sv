// Snapshot memory

module chp_snapshot
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter int unsigned NumAntennas = 1,
    parameter int unsigned Samples = SnapFullSamples
) (
    input logic clk,
    input logic rst,

    chp_sample_if.sink    samples,
    chp_time_if.sink      time_bus,
    chp_snapshot_if.store acq,
    chp_export_if.source  export_port,
    chp_csr_if.unit       csr
);

  localparam int unsigned Words = (Samples + SnapSamplesPerWord - 1) / SnapSamplesPerWord;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned AddressWidth = $clog2(Words);
  localparam int unsigned LengthWidth = 17;
  localparam int unsigned ExportDepth = 4;
  localparam int unsigned WordShift = 2;
  localparam int unsigned SampleShift = $clog2(SnapSamplesPerWord);
  localparam logic [3:0] FullWord = 4'hF;

  typedef enum logic [1:0] {
    OwnerFree    = 2'(SnapOwnerFree),
    OwnerCapture = 2'(SnapOwnerCapture),
    OwnerSearch  = 2'(SnapOwnerSearch),
    OwnerExport  = 2'(SnapOwnerExport)
  } owner_e;

  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [AddressWidth-1:0] address_t;

  owner_e owner;
  logic capture_for_acq;
  logic acquire_answered;
  logic granted;

  // Settings
  logic [SnapErrorBits-1:0] error;
  logic [SnapEventBits-1:0] events;
  logic [SnapErrorBits-1:0] irq_enable;
  logic antenna;
  length_t capture_length;
  logic [MasterAddrWidth-1:0] export_address;
  logic [13:0] export_first;
  logic [14:0] export_words;

  // Contents of the last completed capture
  logic valid;
  length_t length;
  length_t blanked;
  rx_time_t start_time;

  // Capture in progress
  length_t target;
  length_t stored;
  length_t blanked_count;
  rx_time_t first_time;
  rx_time_t tick_time;
  logic [2:0] byte_index;
  logic [WordWidth-1:0] word_buffer;
  address_t write_address;
  logic write_word;
  logic [WordWidth-1:0] write_data;

  // Export in progress
  logic export_started;
  logic export_zero;
  address_t read_address;
  logic [14:0] reads_left;
  logic [1:0] in_flight;
  logic export_read;
  logic [1:0] export_read_pipe;
  logic [$clog2(ExportDepth+1)-1:0] fifo_count;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic [WordWidth-1:0] fifo_pop_data;

  // Memory port
  logic ram_enable;
  logic ram_write;
  address_t ram_address;
  logic [WordWidth-1:0] ram_read_data;
  logic [WordWidth-1:0] read_word;
  logic [1:0] acq_read_pipe;

  // Register access
  logic [9:0] offset;
  logic write;
  logic command_capture;
  logic command_export;
  logic capture_ok;
  logic export_ok;
  logic [SnapErrorBits-1:0] error_set;
  logic [SnapEventBits-1:0] event_set;
  logic read_valid;
  logic writable;
  logic [31:0] read_value;
  logic capture_sample;
  sample_t sample_i;
  sample_t sample_q;
  logic sample_blank;
  logic capture_last;
  logic acq_asking;

  // Window access and soft reset as registered at the input
  logic window_request;
  logic window_write;
  logic [7:0] window_address;
  logic [31:0] window_data;
  logic [3:0] window_strobe;
  logic soft_reset;

  // Register the window access and the soft reset, whose decode fans out to most of the unit's flops.
  // The window therefore answers two cycles after a request.
  always_ff @(posedge clk) begin
    if (rst) begin
      window_request <= 1'b0;
      soft_reset <= 1'b0;
    end else begin
      window_request <= csr.request;
      soft_reset <= csr.soft_reset;
    end
  end

  always_ff @(posedge clk) begin
    window_write <= csr.write;
    window_address <= csr.address;
    window_data <= csr.write_data;
    window_strobe <= csr.write_strobe;
  end

  assign offset = {window_address, WordShift'(0)};
  assign write = window_request && window_write && window_strobe == FullWord && !soft_reset;
  assign command_capture = write && offset == SnapCommand && window_data[SnapCommandCapture]
                           && !window_data[SnapCommandExport];
  assign command_export = write && offset == SnapCommand && window_data[SnapCommandExport]
                          && !window_data[SnapCommandCapture];
  assign capture_ok = owner == OwnerFree && capture_length != '0
                      && capture_length <= length_t'(Samples);
  assign export_ok = owner == OwnerFree && valid && export_words != '0
                     && 16'(export_first) + 16'(export_words)
                        <= 16'((32'(length) + SnapSamplesPerWord - 1) >> SampleShift);

  // Refuse commands that meet an owner or a bad range
  always_comb begin
    error_set = '0;
    if (write && offset == SnapCommand && window_data[SnapCommandCapture]
        && window_data[SnapCommandExport]) begin
      error_set[SnapErrorBusy] = 1'b1;
    end
    if (command_capture && !capture_ok) begin
      error_set[SnapErrorBusy]  = owner != OwnerFree;
      error_set[SnapErrorRange] = owner == OwnerFree;
    end
    if (command_export && !export_ok) begin
      error_set[SnapErrorBusy]  = owner != OwnerFree;
      error_set[SnapErrorRange] = owner == OwnerFree;
    end
    if (owner == OwnerExport && export_started && export_port.error) begin
      error_set[SnapErrorExport] = 1'b1;
    end
  end

  // Pick the captured antenna's decimated sample
  always_comb begin
    sample_i = samples.decimated_i[0];
    sample_q = samples.decimated_q[0];
    sample_blank = samples.decimated_blank[0];
    for (int unsigned a = 1; a < NumAntennas; a++) begin
      if (antenna == 1'(a)) begin
        sample_i = samples.decimated_i[a];
        sample_q = samples.decimated_q[a];
        sample_blank = samples.decimated_blank[a];
      end
    end
  end

  assign capture_sample = owner == OwnerCapture && samples.decimated_valid;
  assign capture_last = capture_sample && stored + 1'b1 == target;
  assign acq_asking = acq.acquire && !acquire_answered && !command_capture && !command_export;

  // Keep the receiver time of the last tick, which the decimated sample of the next cycle belongs to
  always_ff @(posedge clk) begin
    if (samples.tick) begin
      tick_time <= time_bus.sample_index;
    end
  end

  // Own the memory
  always_ff @(posedge clk) begin
    if (rst) begin
      owner <= OwnerFree;
      capture_for_acq <= 1'b0;
      acquire_answered <= 1'b0;
      granted <= 1'b0;
      acq.refused <= 1'b0;
      valid <= 1'b0;
      length <= '0;
      blanked <= '0;
      start_time <= '0;
      target <= '0;
      stored <= '0;
      blanked_count <= '0;
      first_time <= '0;
      byte_index <= '0;
      word_buffer <= '0;
      write_word <= 1'b0;
      write_address <= '0;
      write_data <= '0;
      export_started <= 1'b0;
      export_zero <= 1'b0;
      event_set <= '0;
    end else begin
      acq.refused <= 1'b0;
      write_word  <= 1'b0;
      event_set   <= '0;
      if (!acq.acquire) begin
        acquire_answered <= 1'b0;
      end

      // Take a window command or an engine request
      if (command_capture && capture_ok) begin
        owner <= OwnerCapture;
        capture_for_acq <= 1'b0;
        target <= capture_length;
      end else if (command_export && export_ok) begin
        owner <= OwnerExport;
        export_started <= 1'b0;
        export_zero <= 1'b0;
      end else if (acq_asking) begin
        acquire_answered <= 1'b1;
        if (owner != OwnerFree) begin
          acq.refused <= 1'b1;
        end else if (acq.capture) begin
          owner <= OwnerCapture;
          capture_for_acq <= 1'b1;
          granted <= 1'b1;
          target <= capture_ok ? capture_length : length_t'(Samples);
        end else begin
          owner   <= OwnerSearch;
          granted <= 1'b1;
        end
      end
      if ((command_capture && capture_ok) || (acq_asking && owner == OwnerFree && acq.capture))
      begin
        valid <= 1'b0;
        stored <= '0;
        blanked_count <= '0;
        byte_index <= '0;
        word_buffer <= '0;
      end

      // Store samples, a word at a time
      if (capture_sample) begin
        stored <= stored + 1'b1;
        blanked_count <= blanked_count + length_t'(sample_blank);
        if (stored == '0) begin
          first_time <= tick_time;
        end
        byte_index <= byte_index + 1'b1;
        word_buffer[8*byte_index+:8] <= sample_blank ? 8'h00 : {sample_q, sample_i};
        if (byte_index == 3'd7 || capture_last) begin
          write_word <= 1'b1;
          write_address <= address_t'(stored >> 3);
          write_data <= word_buffer;
          write_data[8*byte_index+:8] <= sample_blank ? 8'h00 : {sample_q, sample_i};
          word_buffer <= '0;
        end
      end
      if (capture_last) begin
        valid <= 1'b1;
        length <= target;
        blanked <= blanked_count + length_t'(sample_blank);
        start_time <= stored == '0 ? tick_time : first_time;
        event_set[SnapEventCaptureDone] <= 1'b1;
        owner <= capture_for_acq ? OwnerSearch : OwnerFree;
      end

      // Release on the owner's soft reset or when the engine lets go
      if (owner == OwnerCapture && !capture_for_acq && soft_reset) begin
        owner <= OwnerFree;
      end
      if ((owner == OwnerSearch || (owner == OwnerCapture && capture_for_acq)) && !acq.acquire)
      begin
        owner   <= OwnerFree;
        granted <= 1'b0;
      end

      // Export: hand over the command, then stream until the DMA answers
      if (owner == OwnerExport) begin
        if (!export_started) begin
          if (export_port.start_ready) begin
            export_started <= 1'b1;
          end else if (soft_reset) begin
            owner <= OwnerFree;
          end
        end else begin
          if (soft_reset) begin
            export_zero <= 1'b1;
          end
          if (export_port.done || export_port.error) begin
            owner <= OwnerFree;
            event_set[SnapEventExportDone] <= export_port.done && !export_port.error;
          end
        end
      end
    end
  end

  assign acq.granted = granted;
  assign acq.capturing = granted && owner == OwnerCapture;
  assign acq.length = valid ? length : '0;
  assign acq.start_time = start_time;

  // Export command and read-ahead
  assign export_port.start_valid = owner == OwnerExport && !export_started;
  assign export_port.address = export_address;
  assign export_port.beats = 24'(export_words);
  assign export_read = owner == OwnerExport && export_started && reads_left != '0
                       && 32'(fifo_count) + 32'(in_flight) < ExportDepth;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_address <= '0;
      reads_left <= '0;
      in_flight <= '0;
      export_read_pipe <= '0;
    end else begin
      export_read_pipe <= {export_read_pipe[0], export_read};
      in_flight <= in_flight + 2'(export_read) - 2'(export_read_pipe[1]);
      if (command_export && export_ok) begin
        read_address <= address_t'(export_first);
        reads_left   <= export_words;
      end else if (owner != OwnerExport) begin
        reads_left <= '0;
      end else if (export_read) begin
        read_address <= read_address + 1'b1;
        reads_left   <= reads_left - 1'b1;
      end
    end
  end

  chp_fifo #(
      .Width(WordWidth),
      .Depth(ExportDepth)
  ) export_queue (
      .clk(clk),
      .rst(rst || owner != OwnerExport),
      .push_valid(export_read_pipe[1]),
      .push_ready(fifo_push_ready),
      .push_data(read_word),
      .pop_valid(fifo_pop_valid),
      .pop_ready(export_port.ready),
      .pop_data(fifo_pop_data),
      .count(fifo_count)
  );

  // The read-ahead never overfills the queue, so its ready is not needed
  assign export_port.valid = fifo_pop_valid && export_started;
  assign export_port.data = export_zero ? '0 : fifo_pop_data;

  // Share the single port between the current owner's accesses
  assign ram_enable = write_word || export_read || (granted && acq.request);
  assign ram_write = write_word;
  assign ram_address = write_word ? write_address
                     : export_read ? read_address : address_t'(acq.address);

  chp_ram_1p #(
      .Words(Words),
      .Width(WordWidth)
  ) samples_store (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .address(ram_address),
      .write_data(write_data),
      .read_data(ram_read_data)
  );

  // Register the read word, because the deep macros deliver it late in the cycle
  always_ff @(posedge clk) begin
    read_word <= ram_read_data;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      acq_read_pipe <= '0;
    end else begin
      acq_read_pipe <= {acq_read_pipe[0], granted && acq.request && !write_word};
    end
  end

  assign acq.response = acq_read_pipe[1];
  assign acq.data = read_word;

  // Decode reads
  always_comb begin
    read_valid = 1'b1;
    writable   = 1'b1;
    read_value = '0;
    case (offset)
      SnapCommand: ;
      SnapStatus: begin
        read_value[SnapStatusOwnerLsb+:2] = owner;
        read_value[SnapStatusValidBit] = valid;
        writable = 1'b0;
      end
      SnapError: read_value = 32'(error);
      SnapIrqEnable: read_value = 32'(irq_enable);
      SnapEvents: read_value = 32'(events);
      SnapCaptureControl: read_value = 32'(antenna);
      SnapCaptureLength: read_value = 32'(capture_length);
      SnapLength: begin
        read_value = 32'(length);
        writable   = 1'b0;
      end
      SnapBlanked: begin
        read_value = 32'(blanked);
        writable   = 1'b0;
      end
      SnapTimeLo: begin
        read_value = start_time[31:0];
        writable   = 1'b0;
      end
      SnapTimeHi: begin
        read_value = start_time[63:32];
        writable   = 1'b0;
      end
      SnapExportAddrLo: read_value = export_address[31:0];
      SnapExportAddrHi: read_value = 32'(export_address[MasterAddrWidth-1:32]);
      SnapExportFirst: read_value = 32'(export_first);
      SnapExportWords: read_value = 32'(export_words);
      default: begin
        read_valid = 1'b0;
        writable   = 1'b0;
      end
    endcase
  end

  // Settings, sticky bits and the interrupt cause
  always_ff @(posedge clk) begin
    if (rst || soft_reset) begin
      error <= '0;
      events <= '0;
      irq_enable <= '0;
      antenna <= 1'b0;
      capture_length <= length_t'(Samples);
      export_address <= '0;
      export_first <= '0;
      export_words <= '0;
      csr.interrupt <= 1'b0;
    end else begin
      if (write && offset == SnapError) begin
        error <= (error & ~window_data[SnapErrorBits-1:0]) | error_set;
      end else begin
        error <= error | error_set;
      end
      if (write && offset == SnapEvents) begin
        events <= (events & ~window_data[SnapEventBits-1:0]) | event_set;
      end else begin
        events <= events | event_set;
      end
      if (write) begin
        case (offset)
          SnapIrqEnable: irq_enable <= window_data[SnapErrorBits-1:0];
          SnapCaptureControl: antenna <= NumAntennas > 1 ? window_data[0] : 1'b0;
          SnapCaptureLength: capture_length <= window_data[LengthWidth-1:0];
          SnapExportAddrLo: export_address[31:0] <= window_data;
          SnapExportAddrHi:
          export_address[MasterAddrWidth-1:32] <= window_data[MasterAddrWidth-33:0];
          SnapExportFirst: export_first <= window_data[13:0];
          SnapExportWords: export_words <= window_data[14:0];
          default: ;
        endcase
      end
      csr.interrupt <= ((event_set & ~events & irq_enable[SnapEventBits-1:0]) != '0)
                       || (irq_enable[SnapIrqErrorBit] && (error_set & ~error) != '0);
    end
  end

  // Answer every request in the cycle after its register, with an error while in soft reset
  always_ff @(posedge clk) begin
    if (rst) begin
      csr.response <= 1'b0;
    end else begin
      csr.response <= window_request;
    end
  end

  always_ff @(posedge clk) begin
    csr.read_data <= read_value;
    csr.error <= soft_reset
                 || (window_write ? window_strobe != FullWord || !writable : !read_valid);
  end

endmodule
