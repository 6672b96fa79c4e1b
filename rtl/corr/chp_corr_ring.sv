// Channel ring and NCOs of a slice

module chp_corr_ring
  import chp_pkg::*;
  import chp_corr_pkg::*;
#(
    parameter int unsigned HistoryWidth = 16
) (
    input logic clk,
    input logic proc_valid,

    // Start or advance of the slot under processing, with its settings
    input logic       do_start,
    input logic       processing,
    input start_cfg_t start_cfg,
    input run_cfg_t   use_cfg,

    // Initial states of the pending slot, loaded at the code epoch of a switch or stop
    input logic                 reload_pending,
    input logic [LfsrWidth-1:0] pending_xa_init,
    input logic [LfsrWidth-1:0] pending_xbi_init,
    input logic [LfsrWidth-1:0] pending_xbq_init,

    // Rates that take over at the code epoch
    input logic signed [PhaseWidth-1:0] next_freq,
    input logic        [PhaseWidth-1:0] next_rate,

    output logic chip_carry,
    output logic wrap,
    output logic boundary,

    // Replica inputs of the sample
    output logic [CarrierIndexWidth-1:0] carrier_index,
    output logic [    PositionWidth-1:0] position,
    output logic [                  2:0] chips_i,
    output logic [                  2:0] chips_q,
    output logic [                  2:0] chips_noise,

    // NCO state after the sample
    output nco_t nco_after
);

  localparam int unsigned NoiseDelayMin = 2;

  typedef struct packed {
    nco_t nco;
    logic [LfsrWidth-1:0] xa;
    logic [LfsrWidth-1:0] xbi;
    logic [LfsrWidth-1:0] xbq;
    logic [HistoryWidth-1:0] history_i;
    logic history_q;
  } nco_state_t;

  nco_state_t ring[SlotsPerSlice];
  nco_state_t state;
  nco_state_t next_state;
  logic carrier_carry;
  logic [PhaseWidth-1:0] carrier_fraction_next;
  logic [PhaseWidth-1:0] carrier_cycles_next;
  logic signed [1:0] carrier_step_next;
  logic [PhaseWidth-1:0] fraction_next;
  logic [LfsrWidth-1:0] reload_xa;
  logic [LfsrWidth-1:0] reload_xbi;
  logic [LfsrWidth-1:0] reload_xbq;
  logic [NoiseDelayWidth-1:0] noise_delay;

  logic [LfsrWidth-1:0] code_xa;
  logic [LfsrWidth-1:0] code_xbi;
  logic [LfsrWidth-1:0] code_xbq;
  logic [ChipIndexWidth-1:0] code_index;
  logic [HistoryWidth-1:0] code_history_i;
  logic code_history_q;
  logic code_epoch;
  logic chip_i_prev;
  logic chip_i;
  logic chip_i_next;
  logic chip_q_prev;
  logic chip_q;
  logic chip_q_next;

  // Load a start or take the head of the ring
  always_comb begin
    if (do_start) begin
      state.nco.carrier_cycles = '0;
      state.nco.carrier_step = '0;
      state.nco.carrier_fraction = start_cfg.carrier_phase;
      state.nco.carrier_freq = start_cfg.carrier_freq;
      state.nco.code_fraction = start_cfg.code_fraction;
      state.nco.code_rate = start_cfg.code_rate;
      state.nco.chip_index = '0;
      state.xa = use_cfg.xa_init;
      state.xbi = use_cfg.xbi_init;
      state.xbq = use_cfg.xbq_init;
      state.history_i = '0;
      state.history_q = 1'b0;
    end else begin
      state = ring[0];
    end
  end

  // Advance the NCOs
  assign {carrier_carry, carrier_fraction_next} = {1'b0, state.nco.carrier_fraction}
      + {1'b0, state.nco.carrier_freq};
  assign carrier_cycles_next = state.nco.carrier_cycles
      + {{(PhaseWidth - 2){state.nco.carrier_step[1]}}, state.nco.carrier_step};
  assign carrier_step_next = 2'(carrier_carry) - 2'(state.nco.carrier_freq[PhaseWidth-1]);
  assign {chip_carry, fraction_next} = {1'b0, state.nco.code_fraction}
      + {1'b0, state.nco.code_rate};
  assign wrap = state.nco.chip_index + 1'b1 == use_cfg.code_length;
  assign boundary = processing && chip_carry && wrap;

  // Select the initial states for the code epoch
  assign reload_xa = reload_pending ? pending_xa_init : use_cfg.xa_init;
  assign reload_xbi = reload_pending ? pending_xbi_init : use_cfg.xbi_init;
  assign reload_xbq = reload_pending ? pending_xbq_init : use_cfg.xbq_init;

  chp_corr_code #(
      .HistoryWidth(HistoryWidth)
  ) code (
      .xa(state.xa),
      .xbi(state.xbi),
      .xbq(state.xbq),
      .chip_index(state.nco.chip_index),
      .history_i(state.history_i),
      .history_q(state.history_q),
      .xa_taps(use_cfg.xa_taps),
      .xbi_taps(use_cfg.xbi_taps),
      .xbq_taps(use_cfg.xbq_taps),
      .xa_init(use_cfg.xa_init),
      .xbi_init(use_cfg.xbi_init),
      .xbq_init(use_cfg.xbq_init),
      .code_length(use_cfg.code_length),
      .xa_short(use_cfg.xa_short),
      .reload_xa(reload_xa),
      .reload_xbi(reload_xbi),
      .reload_xbq(reload_xbq),
      .advance(chip_carry),
      .next_xa(code_xa),
      .next_xbi(code_xbi),
      .next_xbq(code_xbq),
      .next_chip_index(code_index),
      .next_history_i(code_history_i),
      .next_history_q(code_history_q),
      .epoch(code_epoch),
      .chip_i_prev(chip_i_prev),
      .chip_i(chip_i),
      .chip_i_next(chip_i_next),
      .chip_q_prev(chip_q_prev),
      .chip_q(chip_q),
      .chip_q_next(chip_q_next)
  );

  // Form the next ring entry
  always_comb begin
    next_state = ring[0];
    if (processing) begin
      next_state.nco.carrier_cycles = carrier_cycles_next;
      next_state.nco.carrier_step = carrier_step_next;
      next_state.nco.carrier_fraction = carrier_fraction_next;
      next_state.nco.carrier_freq = boundary ? next_freq : state.nco.carrier_freq;
      next_state.nco.code_fraction = fraction_next;
      next_state.nco.code_rate = boundary ? next_rate : state.nco.code_rate;
      next_state.nco.chip_index = code_index;
      next_state.xa = code_xa;
      next_state.xbi = code_xbi;
      next_state.xbq = code_xbq;
      next_state.history_i = code_history_i;
      next_state.history_q = code_history_q;
    end
  end

  // Rotate the ring
  always_ff @(posedge clk) begin
    if (proc_valid) begin
      for (int entry = 0; entry < SlotsPerSlice - 1; entry++) ring[entry] <= ring[entry+1];
      ring[SlotsPerSlice-1] <= next_state;
    end
  end

  // Read the replica inputs
  assign noise_delay = use_cfg.noise_delay < NoiseDelayWidth'(NoiseDelayMin)
      ? NoiseDelayWidth'(NoiseDelayMin) : use_cfg.noise_delay;
  assign carrier_index = state.nco.carrier_fraction[PhaseWidth-1-:CarrierIndexWidth];
  assign position = state.nco.code_fraction[PhaseWidth-1-:PositionWidth];
  assign chips_i = {chip_i_prev, chip_i, chip_i_next};
  assign chips_q = {chip_q_prev, chip_q, chip_q_next};
  assign chips_noise = {
    state.history_i[noise_delay],
    state.history_i[noise_delay-4'd1],
    state.history_i[noise_delay-4'd2]
  };
  assign nco_after = next_state.nco;

  // The epoch flag of the generator is the same as wrap with a chip advance, and the slot's run
  // settings for the datapath are read elsewhere
  logic unused;
  assign unused = ^{code_epoch, use_cfg.spacing, use_cfg.antenna, use_cfg.pair, start_cfg.start,
      start_cfg.epoch_init};

endmodule
