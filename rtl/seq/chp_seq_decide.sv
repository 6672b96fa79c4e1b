// Channel sequencer stage decisions

module chp_seq_decide
  import chp_pkg::*;
  import chp_seq_pkg::*;
(
    input seq_settings_t          settings,
    input logic                   compute,
    input logic                   task_channel_ok,
    input task_e                  task_kind,
    input channel_state_t         current,
    input logic            [ 1:0] command_held,
    input logic                   result_valid,
    input logic                   result_named,
    input logic                   above_threshold,
    input handoff_result_t        handoff_held,
    input event_kind_e            event_kind,
    input logic            [31:0] event_data,
    input logic                   event_from_loop,
    input logic                   start_pending,
    input logic                   commit_due,
    input logic                   anchor_valid,
    input logic                   lost,

    output channel_state_t next,
    output logic           write_back,
    output logic           record_now,
    output cause_e         cause,
    output logic           mark_commit,
    output logic           mark_handoff,
    output logic           mark_search,
    output logic           clear_requests,
    output logic           clear_commit,
    output logic           drop_result,
    output logic           refuse,
    output logic           send_commit,
    output logic           send_handoff_result,
    output logic           send_handoff_anchor,
    output logic           send_search,
    output logic           acknowledge,
    output logic           load_start
);

  localparam logic [1:0] OpHandoff = 2'(chp_regs_pkg::SeqOpHandoff);
  localparam logic [1:0] OpRelease = 2'(chp_regs_pkg::SeqOpRelease);

  // Timeout register as loaded, with 0 read as 1
  function automatic logic [TimerWidth-1:0] timeout(logic [TimerWidth-1:0] value);
    return value == '0 ? TimerWidth'(1) : value;
  endfunction

  // Decide the channel's next state
  always_comb begin
    next = current;
    write_back = 1'b0;
    record_now = 1'b0;
    cause = CauseNone;
    mark_commit = 1'b0;
    mark_handoff = 1'b0;
    mark_search = 1'b0;
    clear_requests = 1'b0;
    clear_commit = 1'b0;
    drop_result = 1'b0;
    refuse = 1'b0;
    send_commit = 1'b0;
    send_handoff_result = 1'b0;
    send_handoff_anchor = 1'b0;
    send_search = 1'b0;
    acknowledge = 1'b0;
    load_start = 1'b0;

    if (compute && task_channel_ok) begin
      write_back = 1'b1;
      case (task_kind)
        TaskAbort: begin
          acknowledge = 1'b1;
          clear_requests = 1'b1;
          clear_commit = 1'b1;
          if (current.stage != StageManual) begin
            record_now = 1'b1;
            cause = CauseAbort;
            next.manual_wait = 2'd2;
          end
          next.stage = StageManual;
          next.search_pending = 1'b0;
          next.start_due = 1'b0;
        end

        TaskRetask, TaskCommand: begin
          if (task_kind == TaskCommand && command_held == OpHandoff) begin
            if (!result_valid) begin
              refuse = 1'b1;
            end else begin
              record_now = 1'b1;
              cause = CauseHostHandoff;
              clear_requests = 1'b1;
              send_handoff_result = 1'b1;
              next.stage = StageHandoff;
              next.timer = timeout(settings.handoff_timeout);
              next.tag = current.tag + 1'b1;
              next.retries = '0;
              next.reacquisitions = '0;
              next.narrow_used = 1'b0;
              next.search_pending = 1'b0;
              next.start_due = 1'b0;
              next.manual_wait = '0;
            end
          end else if (task_kind == TaskCommand && command_held != OpRelease) begin
            refuse = 1'b1;
          end else if (current.stage != StageManual) begin
            record_now = 1'b1;
            cause = task_kind == TaskRetask ? CauseHostRetask : CauseRelease;
            clear_requests = 1'b1;
            mark_commit = 1'b1;
            next.stage = StageManual;
            next.search_pending = 1'b0;
            next.start_due = 1'b0;
            next.nh_known = 1'b0;
            next.nh_phase = '0;
          end
        end

        TaskHandoffResult: begin
          if (current.stage == StageHandoff && handoff_held.task_num == current.tag) begin
            record_now  = 1'b1;
            mark_commit = 1'b1;
            if (!handoff_held.fault) begin
              cause = CauseHandoffDone;
              next.stage = StagePullIn;
              next.timer = timeout(settings.pull_in_timeout);
              next.start_due = 1'b1;
              next.nh_known = 1'b0;
              next.nh_phase = '0;
              next.loss_count = '0;
              next.step = '0;
              load_start = 1'b1;
            end else begin
              cause = CauseHandoffFault;
              clear_requests = 1'b1;
              next.stage = StageLoss;
              next.start_due = 1'b0;
              next.nh_known = 1'b0;
              next.nh_phase = '0;
            end
          end else begin
            drop_result = 1'b1;
          end
        end

        TaskAcqResult: begin
          if (!result_named) begin
            write_back = 1'b0;
          end else if (current.stage == StageManual && settings.auto_handoff && above_threshold) begin
            record_now = 1'b1;
            cause = CauseNamedResult;
            send_handoff_result = 1'b1;
            next.stage = StageHandoff;
            next.timer = timeout(settings.handoff_timeout);
            next.tag = current.tag + 1'b1;
            next.retries = '0;
            next.reacquisitions = '0;
            next.narrow_used = 1'b0;
            next.manual_wait = '0;
          end else if (current.stage == StageLoss && current.search_pending) begin
            record_now = 1'b1;
            next.search_pending = 1'b0;
            if (above_threshold) begin
              cause = CauseSearchResult;
              send_handoff_result = 1'b1;
              next.stage = StageHandoff;
              next.timer = timeout(settings.handoff_timeout);
              next.tag = current.tag + 1'b1;
            end else begin
              cause = CauseSearchFailed;
              mark_commit = 1'b1;
              next.stage = StageManual;
            end
          end else begin
            drop_result = 1'b1;
          end
        end

        TaskEvent: begin
          if (!event_from_loop && event_kind == EventLockChange) begin
            next.locks = lock_flags_t'(event_data[2:0]);
          end
          if (event_kind == EventLockChange && current.stage == StagePullIn
              && !current.start_due && !start_pending
              && event_data[0]) begin
            record_now = 1'b1;
            cause = CauseFrequencyLock;
            mark_commit = 1'b1;
            next.stage = StageNh20Search;
            next.timer = timeout(settings.nh20_timeout);
            next.retries = '0;
          end else if (event_kind == EventNh20Found && current.stage == StageNh20Search) begin
            record_now  = 1'b1;
            mark_commit = 1'b1;
            if (event_data[Nh20DecidedBit] && !event_data[Nh20AmbiguousBit]) begin
              cause = CauseNh20Found;
              next.stage = StageTrack;
              next.step = '0;
              next.timer = settings.track_dwell[0];
              next.loss_count = '0;
              next.nh_known = 1'b1;
              next.nh_phase = event_data[NhPhaseWidth-1:0];
              next.retries = '0;
              next.reacquisitions = '0;
              next.narrow_used = 1'b0;
            end else if (current.retries < settings.nh20_retries) begin
              cause = CauseNh20Retry;
              next.retries = current.retries + 1'b1;
              next.timer = timeout(settings.nh20_timeout);
            end else begin
              cause = CauseNh20Failed;
              next.stage = StageLoss;
            end
          end else if (event_kind == EventLoopFault && (current.stage == StagePullIn
              || current.stage == StageNh20Search || current.stage == StageTrack)) begin
            record_now = 1'b1;
            cause = CauseLoopFault;
            mark_commit = 1'b1;
            next.stage = StageLoss;
          end else begin
            write_back = !event_from_loop && event_kind == EventLockChange;
          end
        end

        TaskSendCommit: begin
          send_commit = 1'b1;
          next.start_due = 1'b0;
          next.committed_lengths = stage_lengths(settings, current.stage, current.step);
        end

        TaskSendHandoff: begin
          send_handoff_anchor = 1'b1;
          next.tag = current.tag + 1'b1;
        end

        TaskSendSearch: begin
          send_search = 1'b1;
          write_back  = 1'b0;
        end

        default: begin
          // Millisecond step of one channel
          case (current.stage)
            StageHandoff, StagePullIn, StageNh20Search: begin
              if (current.timer <= TimerWidth'(1)) begin
                record_now = 1'b1;
                cause = CauseTimeout;
                mark_commit = 1'b1;
                clear_requests = 1'b1;
                next.stage = StageLoss;
                next.timer = '0;
              end else begin
                next.timer = current.timer - 1'b1;
              end
            end

            StageTrack: begin
              if (lost && current.loss_count + 1'b1 >= timeout(settings.loss_time)) begin
                record_now = 1'b1;
                cause = CauseLockLost;
                mark_commit = 1'b1;
                next.stage = StageLoss;
                next.timer = '0;
              end else begin
                next.loss_count = lost ? current.loss_count + 1'b1 : '0;
                if (current.timer == TimerWidth'(1)) begin
                  if (lost) begin
                    next.timer = settings.track_dwell[current.step];
                  end else if (current.step != '1 && settings.track_enable[current.step+1'b1]) begin
                    record_now = 1'b1;
                    cause = CauseTrackStep;
                    mark_commit = 1'b1;
                    next.step = current.step + 1'b1;
                    next.timer = settings.track_dwell[current.step+1'b1];
                  end else begin
                    next.timer = '0;
                  end
                end else if (current.timer != '0) begin
                  next.timer = current.timer - 1'b1;
                end
              end
            end

            StageLoss: begin
              if (current.search_pending) begin
                if (current.timer <= TimerWidth'(1)) begin
                  record_now = 1'b1;
                  cause = CauseSearchFailed;
                  mark_commit = 1'b1;
                  next.stage = StageManual;
                  next.search_pending = 1'b0;
                end else begin
                  next.timer = current.timer - 1'b1;
                end
              end else if (!commit_due) begin
                record_now = 1'b1;
                if (current.reacquisitions < settings.reacquisitions && anchor_valid) begin
                  cause = CauseReacquire;
                  mark_handoff = 1'b1;
                  next.stage = StageHandoff;
                  next.timer = timeout(settings.handoff_timeout);
                  next.reacquisitions = current.reacquisitions + 1'b1;
                end else if (!current.narrow_used) begin
                  cause = CauseNarrowSearch;
                  mark_search = 1'b1;
                  next.narrow_used = 1'b1;
                  next.search_pending = 1'b1;
                  next.timer = timeout(settings.search_timeout);
                end else begin
                  cause = CauseGivenUp;
                  mark_commit = 1'b1;
                  next.stage = StageManual;
                end
              end
            end

            default: begin
              // Manual: commit the manual word once an abort has surely ended
              if (current.manual_wait == 2'd1) mark_commit = 1'b1;
              if (current.manual_wait != '0) next.manual_wait = current.manual_wait - 1'b1;
            end
          endcase
        end
      endcase

      // Leaving a stage for loss or manual drops its start and NH state
      if (next.stage == StageLoss && current.stage != StageLoss) begin
        next.start_due = 1'b0;
        next.nh_known = 1'b0;
        next.nh_phase = '0;
        next.step = '0;
        next.loss_count = '0;
        next.search_pending = 1'b0;
        clear_requests = 1'b1;
      end
      if (next.stage == StageManual) begin
        clear_requests = 1'b1;
        next.start_due = 1'b0;
        next.nh_known = 1'b0;
        next.nh_phase = '0;
        next.step = '0;
        next.timer = '0;
        next.search_pending = 1'b0;
      end
    end else if (compute) begin
      drop_result = task_kind == TaskHandoffResult || (task_kind == TaskAcqResult && result_named);
      refuse = task_kind == TaskCommand;
    end
  end

endmodule
