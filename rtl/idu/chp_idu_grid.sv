// NH position and interval grid

module chp_idu_grid
  import chp_pkg::*;
  import chp_idu_pkg::*;
(
    input logic clk,

    // Window cycles of the dump in the integration stage
    input logic load,
    input logic locate,
    input logic decide,

    input dump_t                         dump,
    input logic                          known,
    input slot_t                         slot,
    input accum_t                        state,
    input logic   [Nh20PeriodsWidth-1:0] search_length,

    // Position and mode of the dump
    output logic [4:0] epoch_mod20_q,
    output logic [IntervalMsWidth-1:0] length_q,
    output logic [4:0] k_q,
    output logic [4:0] j_q,
    output logic [1:0] combine,
    output logic coarse,
    output logic has_data,
    output logic has_pilot,
    output logic [GridWidth-1:0] grid,

    // Interval, segment, block and symbol decisions
    output logic fresh_q,
    output logic discard_q,
    output logic interval_start_q,
    output logic in_interval_q,
    output logic interval_end_q,
    output logic segment_start_q,
    output logic segment_end_q,
    output logic block_start_q,
    output logic in_block_q,
    output logic block_end_q,
    output logic fll_valid_q,
    output logic [PeriodWidth-1:0] periods_next_q,
    output logic decide_q,
    output logic symbol_start_q,
    output logic symbol_in_q,
    output logic symbol_end_q,
    output logic symbol_erase_q,
    output logic symbol_first_q,

    // NH20 search decisions
    output logic search_in_q,
    output logic search_first_q,
    output logic search_last_q,
    output logic search_final_q,
    output logic [Nh20PeriodsWidth-1:0] search_periods_q
);

  logic [4:0] phase_q;
  logic [PeriodWidth-1:0] target_periods_q;

  // Apply the stage overrides and find the coarse mode
  logic [DataMsWidth-1:0] data_ms;
  logic [PilotMsWidth-1:0] pilot_ms;
  logic searching;
  logic pilot_only;

  assign data_ms = slot.data_ms_override != '0 ? slot.data_ms_override : slot.data_ms;
  assign pilot_ms = slot.pilot_ms_override != '0 ? slot.pilot_ms_override : slot.pilot_ms;
  assign combine = slot.combine_override != '0 ? slot.combine_override
                 : slot.combine == 2'd3 ? 2'(CombineBoth) : slot.combine;
  assign searching = !slot.nh_known && (slot.stage == StageWidth'(StagePullIn)
      || slot.stage == StageWidth'(StageNh20Search) || slot.stage == StageWidth'(StageLoss));
  assign coarse = searching && length_q == 7'd1;
  assign pilot_only = !coarse && combine == 2'(CombinePilot);
  assign has_data = !pilot_only;
  assign has_pilot = coarse || combine != 2'(CombineData);
  assign grid = {length_q, combine == 2'd3 ? 2'(CombineBoth) : combine, phase_q, coarse};

  // Decode the slot in the first cycle it is valid, two cycles after the lookup
  always_ff @(posedge clk) begin
    if (load) begin
      epoch_mod20_q <= epoch_mod20(dump.epoch);
    end
    if (locate) begin
      logic [4:0] phase;
      logic [5:0] position;

      phase = (slot.nh_phase >= 5'd20) ? slot.nh_phase - 5'd20 : slot.nh_phase;
      phase_q  <= phase;
      length_q <= combine == 2'(CombinePilot) ? pilot_interval_ms(pilot_ms)
                                              : data_interval_ms(data_ms);
      case (pilot_interval_ms(
          pilot_ms
      ))
        7'd40:   target_periods_q <= 3'd2;
        7'd60:   target_periods_q <= 3'd3;
        7'd80:   target_periods_q <= 3'd4;
        7'd100:  target_periods_q <= 3'd5;
        default: target_periods_q <= 3'd1;
      endcase

      position = 6'(epoch_mod20_q) + 6'(phase);
      if (position >= 6'(NhPeriod)) position = position - 6'(NhPeriod);
      k_q <= 5'(position);
      j_q <= (position >= 6'(SymbolMs)) ? 5'(position - 6'(SymbolMs)) : 5'(position);
    end
  end

  // Grid, restart and segment decisions
  always_ff @(posedge clk) begin
    if (decide) begin
      logic fresh;
      logic restart;
      logic running;
      logic after_end;
      logic block_running;
      logic symbol_running;
      logic symbol_start;
      logic grid_start;
      logic grid_end;
      logic interval_start;
      logic in_interval;
      logic [4:0] k_mod5;
      logic [PeriodWidth-1:0] periods;

      fresh = !known || dump.task_num != state.task_num;
      restart = !fresh && dump.generation != state.generation
          && (slot.restart || grid != state.grid);
      running = !fresh && !restart && state.running;
      after_end = !fresh && !restart && state.after_end;
      block_running = !fresh && !restart && state.block_running;
      symbol_running = !fresh && !restart && state.symbol_running;
      symbol_start = !dump.slave && !searching && j_q == 5'd0;

      if (k_q >= 5'd15) k_mod5 = k_q - 5'd15;
      else if (k_q >= 5'd10) k_mod5 = k_q - 5'd10;
      else if (k_q >= 5'd5) k_mod5 = k_q - 5'd5;
      else k_mod5 = k_q;

      periods = running ? state.periods : '0;
      case (length_q)
        7'd1: begin
          grid_start = 1'b1;
          grid_end   = 1'b1;
        end
        7'd2: begin
          grid_start = !k_q[0];
          grid_end   = k_q[0];
        end
        7'd4: begin
          grid_start = k_q[1:0] == 2'd0;
          grid_end   = k_q[1:0] == 2'd3;
        end
        7'd5: begin
          grid_start = k_mod5 == 5'd0;
          grid_end   = k_mod5 == 5'd4;
        end
        7'd10: begin
          grid_start = j_q == 5'd0;
          grid_end   = j_q == 5'(SymbolMs - 1);
        end
        7'd20: begin
          grid_start = k_q == 5'd0;
          grid_end   = k_q == 5'(NhPeriod - 1);
        end
        default: begin
          grid_start = k_q == 5'd0;
          grid_end   = k_q == 5'(NhPeriod - 1) && periods == target_periods_q - 1'b1;
        end
      endcase

      interval_start = !running && grid_start;
      in_interval = running || grid_start;

      fresh_q <= fresh;
      discard_q <= restart && state.running;
      interval_start_q <= interval_start;
      in_interval_q <= in_interval;
      interval_end_q <= in_interval && grid_end;
      segment_start_q <= interval_start || j_q == 5'd0;
      segment_end_q <= in_interval && (j_q == 5'(SymbolMs - 1) || grid_end);
      block_start_q <= j_q == 5'd0;
      in_block_q <= block_running || j_q == 5'd0;
      block_end_q <= (block_running || j_q == 5'd0) && j_q == 5'(SymbolMs - 1);
      fll_valid_q <= interval_start ? after_end : state.fll_ready;
      periods_next_q <= (k_q == 5'(NhPeriod - 1)) ? periods + 1'b1 : periods;
      decide_q <= !coarse && (combine[1] || (combine == 2'(CombineData) && length_q == 7'(LongLengthMs)));
      symbol_start_q <= symbol_start;
      symbol_in_q <= symbol_running || symbol_start;
      symbol_end_q <= (symbol_running || symbol_start) && j_q == 5'(SymbolMs - 1);
      symbol_erase_q <= restart && state.symbol_running;
      symbol_first_q <= symbol_start ? k_q == 5'd0 : state.symbol_first;

      // Run the NH20 search over whole periods of the epoch
      begin
        logic enable;
        logic search_running;
        logic search_start;
        logic [Nh20PeriodsWidth-1:0] done_periods;
        enable = !dump.slave && !slot.nh_known && slot.stage == StageWidth'(StageNh20Search);
        search_running = enable && !fresh && !restart && state.search_running;
        search_start = enable && !search_running && epoch_mod20_q == 5'd0;
        done_periods = search_start ? '0 : state.search_periods;
        search_in_q <= search_running || search_start;
        search_first_q <= search_start;
        search_last_q <= epoch_mod20_q == 5'(NhPeriod - 1);
        search_final_q <= (search_running || search_start) && epoch_mod20_q == 5'(NhPeriod - 1)
            && done_periods + 1'b1 >= (search_length == '0 ? Nh20PeriodsWidth'(1) : search_length);
        search_periods_q <= epoch_mod20_q == 5'(NhPeriod - 1) ? done_periods + 1'b1 : done_periods;
      end
    end
  end

endmodule
