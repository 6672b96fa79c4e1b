// Record DMA registers and interrupt

module chp_dma_csr
  import chp_pkg::*;
  import chp_regs_pkg::*;
#(
    parameter  int unsigned NumSources      = DmaSources,
    parameter  int unsigned NumRings        = DmaRings,
    localparam int unsigned SourceWidth     = $clog2(NumSources),
    localparam int unsigned RingWidth       = $clog2(NumRings),
    localparam int unsigned IndexWidth      = DmaRingIndexWidth,
    localparam int unsigned RecordBytesLog2 = 6,
    localparam int unsigned CounterWidth    = 16
) (
    input logic clk,
    input logic rst,
    input logic local_rst,
    input logic accepting,

    chp_csr_if.unit csr,

    // Register writes to the rings
    output logic [NumRings-1:0] ring_selected,
    output logic [         2:0] register_field,
    output logic [        31:0] write_merged,
    output logic                write_refused,

    // Ring state
    input logic [NumRings-1:0]                     ring_enable,
    input logic [NumRings-1:0]                     ring_error,
    input logic [NumRings-1:0]                     ring_busy,
    input logic [NumRings-1:0][31:RecordBytesLog2] ring_base_low,
    input logic [NumRings-1:0][               7:0] ring_base_high,
    input logic [NumRings-1:0][    IndexWidth-1:0] ring_size,
    input logic [NumRings-1:0][    IndexWidth-1:0] ring_write,
    input logic [NumRings-1:0][    IndexWidth-1:0] ring_read,
    input logic [NumRings-1:0][    IndexWidth-1:0] ring_threshold,
    input logic [NumRings-1:0][  CounterWidth-1:0] ring_drops,
    input logic [NumRings-1:0]                     irq_fill,
    input logic [NumRings-1:0]                     irq_error,

    // Ring of each source
    output logic [NumSources-1:0][RingWidth-1:0] ring_map,

    // Drop counts and unit status
    input  logic [  NumSources-1:0] full_drop,
    input  logic [CounterWidth-1:0] abort_drops,
    output logic                    abort_drops_write,
    input  logic                    records_empty,
    input  logic                    drained,
    input  logic                    export_busy,
    input  logic                    export_failed
);

  localparam int unsigned RegWordWidth = 8;

  typedef logic [CounterWidth-1:0] counter_t;

  logic csr_read;
  logic csr_write;
  logic [31:0] csr_mask;
  logic [31:0] register_value;
  logic register_found;
  logic register_writable;
  logic [2*NumRings-1:0] irq_status;
  logic [2*NumRings-1:0] irq_enable;
  logic [2*NumRings-1:0] irq_announced;
  logic [2*NumRings-1:0] irq_set;
  logic [2*NumRings-1:0] irq_clear;
  logic register_is_ring;
  logic [RingWidth-1:0] register_ring;
  logic [SourceWidth-1:0] register_source;
  logic source_drops_write;
  counter_t [NumSources-1:0] source_drops;

  // Decode the register access
  assign csr_read = csr.request && !csr.write && accepting;
  assign csr_write = csr.request && csr.write && accepting;
  assign register_is_ring = csr.address[RegWordWidth-1:RingWidth+3] == DmaRingBlock[9:RingWidth+5];
  assign register_ring = csr.address[RingWidth+2:3];
  assign register_field = csr.address[2:0];
  assign register_source = csr.address[SourceWidth-1:0];
  assign abort_drops_write = csr_write && csr.address == RegWordWidth'(DmaAbortDrops >> 2);
  assign source_drops_write = csr_write
                              && csr.address[RegWordWidth-1:SourceWidth] == DmaSourceDrops[9:SourceWidth+2];

  for (genvar r = 0; r < NumRings; r++) begin : g_ring_select
    assign ring_selected[r] = csr_write && register_is_ring && register_ring == RingWidth'(r);
  end

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign csr_mask[8*b+:8] = {8{csr.write_strobe[b]}};
  end

  // Merge a register write under its byte strobes
  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Look up the register read value and the write rules
  always_comb begin
    register_value = '0;
    register_found = 1'b1;
    register_writable = 1'b1;
    write_refused = 1'b0;
    if (register_is_ring) begin
      unique case (register_field)
        3'(DmaRingBaseLo >> 2): begin
          register_value = {ring_base_low[register_ring], RecordBytesLog2'(0)};
          write_refused  = ring_enable[register_ring] || ring_busy[register_ring];
        end
        3'(DmaRingBaseHi >> 2): begin
          register_value = 32'(ring_base_high[register_ring]);
          write_refused  = ring_enable[register_ring] || ring_busy[register_ring];
        end
        3'(DmaRingSize >> 2): begin
          register_value = 32'(ring_size[register_ring]);
          write_refused  = ring_enable[register_ring] || ring_busy[register_ring];
        end
        3'(DmaRingControl >> 2): begin
          register_value = 32'(ring_enable[register_ring]) << DmaRingEnableBit;
          write_refused = csr.write_strobe[0] && csr.write_data[DmaRingEnableBit]
                          && !ring_enable[register_ring] && ring_busy[register_ring];
        end
        3'(DmaRingWriteIndex >> 2): begin
          register_value = 32'(ring_write[register_ring]);
          register_writable = 1'b0;
        end
        3'(DmaRingReadIndex >> 2): begin
          register_value = 32'(ring_read[register_ring]);
        end
        3'(DmaRingThreshold >> 2): begin
          register_value = 32'(ring_threshold[register_ring]);
        end
        default: begin
          register_value = 32'(ring_drops[register_ring]);
        end
      endcase
    end else if (csr.address == RegWordWidth'(DmaStatus >> 2)) begin
      register_value = 32'({
        export_failed, export_busy, records_empty && drained && !export_busy, ring_busy, ring_error
      });
      register_writable = 1'b0;
    end else if (csr.address == RegWordWidth'(DmaIrqStatus >> 2)) begin
      register_value = 32'(irq_status);
    end else if (csr.address == RegWordWidth'(DmaIrqEnable >> 2)) begin
      register_value = 32'(irq_enable);
    end else if (csr.address == RegWordWidth'(DmaRingMap >> 2)) begin
      register_value = 32'(ring_map);
    end else if (csr.address == RegWordWidth'(DmaAbortDrops >> 2)) begin
      register_value = 32'(abort_drops);
    end else if (csr.address[RegWordWidth-1:SourceWidth] == DmaSourceDrops[9:SourceWidth+2]
                 && 32'(register_source) < NumSources) begin
      register_value = 32'(source_drops[register_source]);
    end else begin
      register_found = 1'b0;
    end
  end

  assign write_merged = merge(register_value, csr.write_data, csr_mask);

  // Answer the register access
  always_ff @(posedge clk) begin
    if (rst) begin
      csr.response <= 1'b0;
      csr.error <= 1'b0;
      csr.read_data <= '0;
    end else begin
      csr.response <= csr.request;
      csr.error <= !accepting || !register_found
                   || (csr.write && (!register_writable || write_refused));
      csr.read_data <= csr_read && register_found ? register_value : '0;
    end
  end

  // Hold the global registers
  always_ff @(posedge clk) begin
    if (local_rst) begin
      ring_map   <= DmaRingMapReset;
      irq_enable <= '0;
    end else if (csr_write && !register_is_ring) begin
      if (csr.address == RegWordWidth'(DmaRingMap >> 2)) begin
        ring_map <= $bits(ring_map)'(merge(32'(ring_map), csr.write_data, csr_mask));
      end
      if (csr.address == RegWordWidth'(DmaIrqEnable >> 2)) begin
        irq_enable <= $bits(irq_enable)'(merge(32'(irq_enable), csr.write_data, csr_mask));
      end
    end
  end

  for (genvar s = 0; s < NumSources; s++) begin : g_source
    // Count records lost at a full FIFO
    always_ff @(posedge clk) begin
      if (local_rst) begin
        source_drops[s] <= '0;
      end else if (source_drops_write && register_source == SourceWidth'(s)) begin
        source_drops[s] <= '0;
      end else if (full_drop[s] && source_drops[s] != '1) begin
        source_drops[s] <= source_drops[s] + 1'b1;
      end
    end
  end

  // Raise the interrupt for every enabled cause not yet announced
  for (genvar r = 0; r < NumRings; r++) begin : g_irq
    assign irq_set[DmaIrqFillLsb+r]  = irq_fill[r];
    assign irq_set[DmaIrqErrorLsb+r] = irq_error[r];
  end

  assign irq_clear = csr_write && csr.address == RegWordWidth'(DmaIrqStatus >> 2) ? $bits(
      irq_clear
  )'(csr.write_data & csr_mask) : '0;

  // A cleared bit whose cause is still present stays set, and is announced again, so that
  // clearing it never loses the interrupt.
  always_ff @(posedge clk) begin
    if (local_rst) begin
      irq_status <= '0;
      irq_announced <= '0;
      csr.interrupt <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq_announced <= irq_status & irq_enable & ~irq_clear;
      csr.interrupt <= |(irq_status & irq_enable & ~irq_announced);
    end
  end

endmodule
