// Snapshot ownership

module chp_snapshot_owner_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] owner,
    input logic       capture_for_acq,
    input logic       soft_reset,
    input logic       acquire,
    input logic       granted,
    input logic       write_word,
    input logic       acq_read,
    input logic       export_read,
    input logic       export_start_valid,
    input logic       export_start_ready,
    input logic       export_valid,
    input logic       export_started,
    input logic       export_done,
    input logic       export_error
);

  localparam logic [1:0] OwnerFree = 2'(chp_regs_pkg::SnapOwnerFree);
  localparam logic [1:0] OwnerCapture = 2'(chp_regs_pkg::SnapOwnerCapture);
  localparam logic [1:0] OwnerSearch = 2'(chp_regs_pkg::SnapOwnerSearch);
  localparam logic [1:0] OwnerExport = 2'(chp_regs_pkg::SnapOwnerExport);

  // Stay quiet until the first reset, because every register starts random
  bit   reset_seen;
  logic checking;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  assign checking = reset_seen && !rst;

  // Keep the previous cycle's owner and release conditions
  logic previous_valid;
  logic [1:0] previous_owner;
  logic previous_for_acq;
  logic search_release;
  logic capture_release;
  logic export_release;

  always_ff @(posedge clk) begin
    if (rst) begin
      previous_valid   <= 1'b0;
      previous_owner   <= OwnerFree;
      previous_for_acq <= 1'b0;
      search_release   <= 1'b0;
      capture_release  <= 1'b0;
      export_release   <= 1'b0;
    end else begin
      previous_valid <= 1'b1;
      previous_owner <= owner;
      previous_for_acq <= capture_for_acq;
      search_release <= (owner == OwnerSearch || (owner == OwnerCapture && capture_for_acq))
          && !acquire;
      capture_release <= owner == OwnerCapture && !capture_for_acq && soft_reset;
      export_release <= owner == OwnerExport && (export_started ? export_done || export_error
          : soft_reset && !export_start_ready);
    end
  end

  // Let each user touch the memory only as its owner, and hand the memory over only through Free,
  // except that an engine capture passes to its own search
  logic engine_owns;
  logic export_active;
  logic owner_ok;
  logic release_ok;

  always_comb begin
    engine_owns = owner == OwnerSearch || (owner == OwnerCapture && capture_for_acq);
    export_active = export_read || export_start_valid || export_valid;
    owner_ok = !(write_word && acq_read) && !(write_word && export_read) && !(acq_read && export_read);
    if (granted && !engine_owns) owner_ok = 1'b0;
    if (export_active && owner != OwnerExport) owner_ok = 1'b0;
    if (write_word && !(previous_valid && previous_owner == OwnerCapture)) owner_ok = 1'b0;
    if (previous_valid && previous_owner != OwnerFree && owner != previous_owner
        && owner != OwnerFree
        && !(previous_owner == OwnerCapture && previous_for_acq && owner == OwnerSearch)) begin
      owner_ok = 1'b0;
    end
    release_ok = !((search_release || capture_release || export_release) && owner != OwnerFree);
  end

  // One owner at a time among capture, search and export
  snapshot_one_owner :
  assert property (@(posedge clk) disable iff (!checking) owner_ok);

  // The owner's soft reset, or the end of its work, frees the memory in the next cycle
  snapshot_released :
  assert property (@(posedge clk) disable iff (!checking) release_ok);

endmodule

bind chp_snapshot chp_snapshot_owner_checker owner_checker (
    .clk(clk),
    .rst(rst),
    .owner(owner),
    .capture_for_acq(capture_for_acq),
    // The soft reset as the unit's input register holds it
    .soft_reset(soft_reset),
    .acquire(acq.acquire),
    .granted(granted),
    .write_word(write_word),
    .acq_read(granted && acq.request),
    .export_read(export_read),
    .export_start_valid(export_port.start_valid),
    .export_start_ready(export_port.start_ready),
    .export_valid(export_port.valid),
    .export_started(export_started),
    .export_done(export_port.done),
    .export_error(export_port.error)
);
