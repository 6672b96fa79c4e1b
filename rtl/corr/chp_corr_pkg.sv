// Correlator slice types and tables

package chp_corr_pkg;
  import chp_pkg::*;

  localparam int unsigned Taps = 7;
  localparam int unsigned Terms = 14;
  localparam int unsigned TermWidth = 16;
  localparam int unsigned MixedWidth = 9;
  localparam int unsigned WeightWidth = 7;
  localparam int unsigned CarrierIndexWidth = 4;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned TapPositions = 3;
  localparam int unsigned OverlapWidth = 6;
  localparam logic signed [AccWidth:0] AccMax = (AccWidth + 1)'((1 << (AccWidth - 1)) - 1);
  localparam logic signed [AccWidth:0] AccMin = -(AccWidth + 1)'(1 << (AccWidth - 1));

  typedef logic signed [MixedWidth-1:0] mixed_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [TermWidth-1:0] term_t;

  // Slot settings used on every sample
  typedef struct packed {
    logic [LfsrWidth-1:0] xa_taps;
    logic [LfsrWidth-1:0] xa_init;
    logic [LfsrWidth-1:0] xbi_taps;
    logic [LfsrWidth-1:0] xbi_init;
    logic [LfsrWidth-1:0] xbq_taps;
    logic [LfsrWidth-1:0] xbq_init;
    logic [ChipIndexWidth-1:0] code_length;
    logic [LfsrWidth-1:0] xa_short;
    logic [SpacingWidth-1:0] spacing;
    logic antenna;
    logic pair;
    logic [NoiseDelayWidth-1:0] noise_delay;
  } run_cfg_t;

  // Slot settings used when a task starts
  typedef struct packed {
    rx_time_t start;
    logic [PhaseWidth-1:0] carrier_phase;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [PhaseWidth-1:0] code_fraction;
    logic [PhaseWidth-1:0] code_rate;
    epoch_t epoch_init;
  } start_cfg_t;

  // One configuration slot, one word of the slot RAM
  typedef struct packed {
    run_cfg_t   run;
    start_cfg_t start;
  } slot_cfg_t;

  // Carrier and code NCOs of one channel. The cycle count lags by carrier_step, the carry out of the
  // previous fraction add less the sign of the frequency, which keeps the 64-bit carry chain out of
  // the processing cycle.
  typedef struct packed {
    logic [PhaseWidth-1:0] carrier_cycles;
    logic signed [1:0] carrier_step;
    logic [PhaseWidth-1:0] carrier_fraction;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [PhaseWidth-1:0] code_fraction;
    logic [PhaseWidth-1:0] code_rate;
    logic [ChipIndexWidth-1:0] chip_index;
  } nco_t;

  typedef struct packed {
    generation_t generation;
    task_num_t task_num;
    epoch_t epoch;
    rx_time_t sample_time;
    logic last;
    logic slave;
  } meta_t;

  typedef struct packed {
    logic [1:0] slot;
    logic first;
    logic dump;
    meta_t meta;
    sample_t i;
    sample_t q;
    logic [CarrierIndexWidth-1:0] carrier_index;
    logic [PositionWidth-1:0] position;
    logic [SpacingWidth-1:0] spacing;
    logic [2:0] chips_i;
    logic [2:0] chips_q;
    logic [2:0] chips_noise;
    logic pair;
    logic antenna;
  } stage1_t;

  typedef struct packed {
    logic [1:0] slot;
    logic first;
    logic dump;
    meta_t meta;
    mixed_t mixed_re;
    mixed_t mixed_im;
    logic [CarrierIndexWidth-1:0] carrier_index;
    logic [TapPositions-1:0][OverlapWidth-1:0] overlap;
    logic [Taps-1:0] center;
    logic [Taps-1:0] outer_differs;
    logic [Taps-1:0] outer_negative;
  } stage2_t;

  typedef struct packed {
    logic [1:0] slot;
    logic first;
    logic dump;
    meta_t meta;
    logic [Terms-1:0][TermWidth-1:0] terms;
  } stage3_t;

  // Carrier table, 15 cos and 15 sin at the centre of each sixteenth of a cycle
  localparam logic signed [4:0] CosTable[16] = '{
      5'sd15,
      5'sd12,
      5'sd8,
      5'sd3,
      -5'sd3,
      -5'sd8,
      -5'sd12,
      -5'sd15,
      -5'sd15,
      -5'sd12,
      -5'sd8,
      -5'sd3,
      5'sd3,
      5'sd8,
      5'sd12,
      5'sd15
  };
  localparam logic signed [4:0] SinTable[16] = '{
      5'sd3,
      5'sd8,
      5'sd12,
      5'sd15,
      5'sd15,
      5'sd12,
      5'sd8,
      5'sd3,
      -5'sd3,
      -5'sd8,
      -5'sd12,
      -5'sd15,
      -5'sd15,
      -5'sd12,
      -5'sd8,
      -5'sd3
  };

endpackage
