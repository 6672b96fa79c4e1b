// Working copies of the slot RAM in a slice

module chp_corr_slot_copies
  import chp_pkg::*;
  import chp_corr_pkg::*;
#(
    parameter int unsigned NumAntennas = 1
) (
    input logic clk,

    // Slot writes from the slot store, and the pending slot read by an arm of a start
    input logic             write_valid,
    input logic       [1:0] write_slot,
    input logic             write_parity,
    input slot_cfg_t        write_record,
    input logic             arm_valid,
    input logic       [1:0] arm_slot,
    input logic             arm_parity,
    input start_cfg_t       arm_start,

    // Slot under processing
    input  logic       [          1:0] slot,
    input  logic                       use_parity,
    input  logic                       pending_parity,
    output run_cfg_t                   use_cfg,
    output logic       [LfsrWidth-1:0] pending_xa_init,
    output logic       [LfsrWidth-1:0] pending_xbi_init,
    output logic       [LfsrWidth-1:0] pending_xbq_init,
    output start_cfg_t                 start_cfg,

    // Slot processed next
    input  logic     [1:0] next_slot,
    output rx_time_t       next_start,
    output epoch_t         next_epoch_init,

    // PAIR bit of the active slot of every even slot, and the slot the start settings belong to
    input  logic [  SlotsPerSlice-1:0] active_parity,
    output logic [SlotsPerSlice/2-1:0] master_pair,
    output logic [  SlotsPerSlice-1:0] start_parity
);

  run_cfg_t run_slot[SlotsPerSlice][2];
  start_cfg_t start_slot[SlotsPerSlice];
  run_cfg_t pending_cfg;

  // Read the slots
  always_comb begin
    use_cfg = run_slot[slot][use_parity];
    pending_cfg = run_slot[slot][pending_parity];
    pending_xa_init = pending_cfg.xa_init;
    pending_xbi_init = pending_cfg.xbi_init;
    pending_xbq_init = pending_cfg.xbq_init;
    start_cfg = start_slot[slot];
    next_start = start_slot[next_slot].start;
    next_epoch_init = start_slot[next_slot].epoch_init;
    master_pair = '0;
    if (NumAntennas > 1) begin
      for (int index = 0; index < SlotsPerSlice / 2; index++) begin
        master_pair[index] = run_slot[2*index][active_parity[2*index]].pair;
      end
    end
  end

  // Follow the slot RAM. An arm of a start loads the start settings of its pending slot, and later
  // writes to that slot reach them too, because they can arrive before the start sample.
  always_ff @(posedge clk) begin
    if (write_valid) begin
      run_slot[write_slot][write_parity] <= write_record.run;
      if (write_parity == start_parity[write_slot]) start_slot[write_slot] <= write_record.start;
    end
    if (arm_valid) begin
      start_slot[arm_slot]   <= arm_start;
      start_parity[arm_slot] <= arm_parity;
    end
  end

  // Only the initial states of the pending slot are read, and only the parities of even slots
  logic unused;
  assign unused = ^{active_parity, pending_cfg.xa_taps, pending_cfg.xbi_taps, pending_cfg.xbq_taps,
      pending_cfg.code_length, pending_cfg.xa_short, pending_cfg.spacing, pending_cfg.antenna,
      pending_cfg.pair, pending_cfg.noise_delay};

endmodule
