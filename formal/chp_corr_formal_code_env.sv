// Correlator formal code and start bounds

module chp_corr_formal_code_env
  import chp_pkg::*;
#(
  parameter int unsigned MinCodeLength = 48,
  localparam int unsigned CountWidth = $clog2(MinCodeLength + 1)
) (
  input logic       clk,
  input logic       rst,
  input logic [1:0] proc_slot,
  input logic       processing,
  input logic       do_start,
  input logic       wrap,
  input logic       boundary,
  input logic       start_hit,
  input logic [1:0] next_slot,
  input logic [SlotsPerSlice-1:0] start_pending
);

  logic [CountWidth-1:0] since_epoch[SlotsPerSlice];
  logic wrap_ok;

  // Count the samples of each slot since its last code epoch or start
  always_ff @(posedge clk) begin
    if (rst) begin
      for (int slot = 0; slot < SlotsPerSlice; slot++) since_epoch[slot] <= '0;
    end else if (processing) begin
      if (do_start || boundary) since_epoch[proc_slot] <= CountWidth'(1);
      else if (since_epoch[proc_slot] != CountWidth'(MinCodeLength)) begin
        since_epoch[proc_slot] <= since_epoch[proc_slot] + 1'b1;
      end
    end
  end

  // A chip advances at most once a sample, so a code period of at least MinCodeLength chips spans at
  // least as many samples. The task that cuts the code phase relies on this bound instead.
  assign wrap_ok = !processing || !wrap
      || (!do_start && since_epoch[proc_slot] >= CountWidth'(MinCodeLength - 1));

  code_period_bound: assume property (@(posedge clk) rst || wrap_ok);

  // A start sample matches only if the slot had a start pending in the cycle of the compare, one
  // cycle ahead of its processing cycle
  logic pending_at_compare;

  always_ff @(posedge clk) pending_at_compare <= start_pending[next_slot];

  start_hit_pending: assume property (@(posedge clk) rst || !start_hit || pending_at_compare);

endmodule

bind chp_corr_slice chp_corr_formal_code_env code_env (
  .clk(clk),
  .rst(rst),
  .proc_slot(proc_slot),
  .processing(processing),
  .do_start(do_start),
  .wrap(wrap),
  .boundary(boundary),
  .start_hit(start_hit),
  .next_slot(next_slot),
  .start_pending(start_pending)
);
