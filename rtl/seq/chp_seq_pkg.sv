// Channel sequencer definitions

package chp_seq_pkg;
  import chp_pkg::*;

  localparam int unsigned TimerWidth = 16;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned StepWidth = 2;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned CauseWidth = 5;
  localparam int unsigned GeneratorWidth = 27;
  localparam int unsigned RecordQueueDepth = 64;

  // Words of each channel in the anchor RAM
  localparam logic [1:0] AnchorTime = 2'd0;
  localparam logic [1:0] AnchorFreq = 2'd1;
  localparam logic [1:0] AnchorSwitch = 2'd2;

  // Transition causes, carried in the event record
  typedef enum logic [CauseWidth-1:0] {
    CauseNone = 5'd0,
    CauseHostHandoff = 5'd1,
    CauseNamedResult = 5'd2,
    CauseHandoffDone = 5'd3,
    CauseHandoffFault = 5'd4,
    CauseFrequencyLock = 5'd5,
    CauseNh20Found = 5'd6,
    CauseNh20Retry = 5'd7,
    CauseNh20Failed = 5'd8,
    CauseTrackStep = 5'd9,
    CauseLockLost = 5'd10,
    CauseTimeout = 5'd11,
    CauseLoopFault = 5'd12,
    CauseReacquire = 5'd13,
    CauseNarrowSearch = 5'd14,
    CauseSearchResult = 5'd15,
    CauseSearchFailed = 5'd16,
    CauseGivenUp = 5'd17,
    CauseAbort = 5'd18,
    CauseHostRetask = 5'd19,
    CauseRelease = 5'd20
  } cause_e;

  // Engine tasks
  typedef enum logic [3:0] {
    TaskAbort,
    TaskRetask,
    TaskHandoffResult,
    TaskAcqResult,
    TaskCommand,
    TaskEvent,
    TaskSendCommit,
    TaskSendHandoff,
    TaskSendSearch,
    TaskSweep
  } task_e;

  // Coherent length overrides of a stage word
  typedef struct packed {
    logic [DataMsWidth-1:0]  data_ms;
    logic [PilotMsWidth-1:0] pilot_ms;
  } stage_lengths_t;

  // Start state of the channel's next start commit, from its handoff result
  typedef struct packed {
    rx_time_t sample;
    logic signed [PhaseWidth-1:0] carrier_freq;
    logic [ChipIndexWidth-1:0] code_chip;
    logic [PhaseWidth-1:0] code_fraction;
    logic [PhaseWidth-1:0] code_rate;
  } start_state_t;

  // Channel state word kept in SRAM
  typedef struct packed {
    stage_e stage;
    logic search_pending;
    logic narrow_used;
    logic start_due;
    logic [1:0] manual_wait;
    lock_flags_t locks;
    logic [StepWidth-1:0] step;
    logic [CountWidth-1:0] retries;
    logic [CountWidth-1:0] reacquisitions;
    logic [NhPhaseWidth-1:0] nh_phase;
    logic nh_known;
    stage_lengths_t committed_lengths;
    logic [TagWidth-1:0] tag;
    logic [TimerWidth-1:0] timer;
    logic [TimerWidth-1:0] loss_count;
    start_state_t start;
  } channel_state_t;

  localparam int unsigned StateWidth = $bits(channel_state_t);
  localparam int unsigned StartWidth = $bits(start_state_t);

  // Decisions of a task's compute cycle, which take effect in its write-back cycle
  typedef struct packed {
    logic   write_back;
    logic   record_now;
    cause_e cause;
    logic   mark_commit;
    logic   mark_handoff;
    logic   mark_search;
    logic   clear_requests;
    logic   clear_commit;
    logic   drop_result;
    logic   refuse;
    logic   send_commit;
    logic   send_handoff_result;
    logic   send_handoff_anchor;
    logic   send_search;
    logic   acknowledge;
    logic   load_start;
  } task_decision_t;

  // Fields of an event record that vary, kept in the record queue
  typedef struct packed {
    logic after_abort;
    logic [15:0] sequence_num;
    generation_t generation;
    task_num_t task_num;
    channel_t channel;
    rx_time_t time_stamp;
    logic [CountWidth-1:0] reacquisitions;
    logic [CountWidth-1:0] retries;
    logic [StepWidth-1:0] step;
    logic [CauseWidth-1:0] cause;
    logic search_pending;
    stage_e old_stage;
    stage_e new_stage;
    logic [NhPhaseWidth-1:0] nh_phase;
  } stage_record_t;

  // Settings from the register window
  typedef struct packed {
    logic auto_handoff;
    logic [TimerWidth-1:0] handoff_timeout;
    logic [TimerWidth-1:0] pull_in_timeout;
    logic [TimerWidth-1:0] nh20_timeout;
    logic [TimerWidth-1:0] loss_time;
    logic [TimerWidth-1:0] search_timeout;
    logic [CountWidth-1:0] nh20_retries;
    logic [CountWidth-1:0] reacquisitions;
    logic [4:0] search_shift;
    lock_flags_t loss_mask;
    logic [31:0] start_lead;
    logic [5:0] search_bins;
    logic [23:0] pull_in_word;
    logic [23:0] nh20_word;
    logic [23:0] loss_word;
    logic [3:0][23:0] track_word;
    logic [3:0] track_enable;
    logic [3:0][TimerWidth-1:0] track_dwell;
  } seq_settings_t;

  // Length overrides of the stage word that a commit in this stage and step sends. A stage register
  // keeps bits 31:8 of the word.
  localparam int unsigned DataOverrideLsb = StageDataMsLsb - 8;
  localparam int unsigned PilotOverrideLsb = StagePilotMsLsb - 8;

  function automatic stage_lengths_t stage_lengths(seq_settings_t settings, stage_e stage,
                                                   logic [StepWidth-1:0] step);
    stage_lengths_t lengths;
    lengths = '0;
    case (stage)
      StagePullIn: begin
        lengths.data_ms  = settings.pull_in_word[DataOverrideLsb+:DataMsWidth];
        lengths.pilot_ms = settings.pull_in_word[PilotOverrideLsb+:PilotMsWidth];
      end
      StageNh20Search: begin
        lengths.data_ms  = settings.nh20_word[DataOverrideLsb+:DataMsWidth];
        lengths.pilot_ms = settings.nh20_word[PilotOverrideLsb+:PilotMsWidth];
      end
      StageTrack: begin
        lengths.data_ms  = settings.track_word[step][DataOverrideLsb+:DataMsWidth];
        lengths.pilot_ms = settings.track_word[step][PilotOverrideLsb+:PilotMsWidth];
      end
      StageLoss: begin
        lengths.data_ms  = settings.loss_word[DataOverrideLsb+:DataMsWidth];
        lengths.pilot_ms = settings.loss_word[PilotOverrideLsb+:PilotMsWidth];
      end
      default: ;
    endcase
    return lengths;
  endfunction

  // A commit needs no NH20 hold when its stage word and the last one sent both override both
  // coherent lengths with the same values, because the lengths in force then stay as they are
  function automatic logic lengths_kept(stage_lengths_t sent, stage_lengths_t next);
    return next.data_ms != '0 && next.pilot_ms != '0 && next == sent;
  endfunction

endpackage
