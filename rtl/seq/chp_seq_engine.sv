// Channel sequencer stage engine

module chp_seq_engine
  import chp_pkg::*;
  import chp_seq_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,

    input seq_settings_t settings,
    input logic          ms_tick,

    // Host command
    input  logic           command_valid,
    input  channel_t       command_channel,
    input  logic     [1:0] command_op,
    output logic           command_take,

    // Inputs and requests
    chp_stream_if.sink   idu_events,
    chp_stream_if.sink   loop_events,
    chp_stream_if.sink   acq_results,
    chp_stream_if.source acq_cancels,
    chp_stream_if.sink   handoff_results,

    // Switches and aborts
    chp_unit_ctrl_if.unit ctrl,

    // Anchor and generator stores
    output logic     [NumChannels-1:0] anchor_enable,
    output logic                       anchor_forget,
    output logic                       anchor_read,
    output channel_t                   anchor_channel,
    output logic     [            1:0] anchor_select,
    input  logic     [           63:0] anchor_data,
    input  logic     [NumChannels-1:0] anchor_valid,
    output logic                       switch_write,
    output channel_t                   switch_channel,
    output logic     [           15:0] switch_value,
    output logic                       generator_read,
    output channel_t                   generator_channel,
    output logic     [            2:0] generator_word,
    input  logic                       generator_read_ok,
    output logic                       generator_load,
    output logic     [            2:0] generator_load_word,
    output logic                       generator_used,
    input  logic     [NumChannels-1:0] generator_valid,

    // Output registers, busy with an unsent item
    input logic     commit_busy,
    input channel_t commit_channel,
    input logic     handoff_busy,
    input logic     search_busy,
    input logic     search_ready,

    // Decisions for the output registers
    output channel_t       task_channel,
    output channel_state_t current,
    output channel_state_t next,
    output logic           send_commit,
    output logic           send_handoff_result,
    output logic           send_handoff_anchor,
    output logic           send_search,
    output logic           record_now,
    output cause_e         cause,
    output acq_result_t    result_held,
    output rx_time_t       anchor_time,
    output generation_t    switch_generation,
    output task_num_t      switch_task,
    output logic           after_abort_here,
    output logic           anchor_valid_here,

    // Abort acknowledge through the record queue
    output logic     abort_done,
    input  logic     abort_release,
    input  channel_t abort_release_channel,
    input  logic     abort_holding,

    // Status
    output logic result_dropped,
    output logic command_refused
);

  localparam logic [1:0] OpHandoff = 2'(chp_regs_pkg::SeqOpHandoff);
  localparam int unsigned PowerWidth = 40;

  // Lowest set bit of a channel vector
  function automatic channel_t lowest(logic [NumChannels-1:0] bits);
    channel_t pick;
    pick = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (bits[c]) pick = channel_t'(c);
    end
    return pick;
  endfunction

  // Initialization of the state SRAM
  logic init_done;
  channel_t init_channel;

  // Per-channel flags
  logic [NumChannels-1:0] commit_due;
  logic [NumChannels-1:0] handoff_due;
  logic [NumChannels-1:0] search_due;
  logic [NumChannels-1:0] start_pending;
  logic [NumChannels-1:0] abort_request;
  logic [NumChannels-1:0] retask_request;
  logic [NumChannels-1:0] controlled;
  logic [NumChannels-1:0] after_abort;
  logic [NumChannels-1:0] task_select;
  logic [NumChannels-1:0] switch_select;
  logic [NumChannels-1:0] abort_select;
  logic [NumChannels-1:0] write_select;

  // Task in progress
  logic busy;
  task_e task_kind;
  logic task_channel_ok;
  logic [2:0] phase;
  logic [2:0] last_phase;
  event_kind_e event_kind;
  logic [31:0] event_data;
  logic result_valid;
  logic [1:0] command_held;
  logic [2:0] generator_index;
  logic event_from_loop;
  logic event_turn;
  logic apply;

  // Last switch of the task's channel
  logic switch_taken;
  logic switch_read;
  logic switch_here;
  logic switch_caught;
  logic [15:0] switch_latest;
  logic [15:0] switch_tag;
  logic abort_step;
  logic abort_wait;

  // Millisecond sweep
  logic [1:0] sweep_backlog;
  logic sweep_active;
  channel_t sweep_channel;

  // Issue
  logic issue;
  task_e issue_kind;
  channel_t issue_channel;
  logic issue_channel_ok;
  logic [NumChannels-1:0] commit_blocked;
  logic [NumChannels-1:0] abort_ready;
  logic flag_any;
  task_e flag_kind;
  logic [NumChannels-1:0] flag_bits;
  channel_t flag_channel;
  logic take_handoff;
  logic take_result;
  logic take_command;
  logic take_idu;
  logic take_loop;
  logic issue_idu;
  logic issue_loop;
  logic compute;

  // State SRAM
  logic ram_enable;
  logic ram_write;
  channel_t ram_address;
  channel_state_t ram_write_data;
  logic [StateWidth-1:0] ram_read_data;

  // Decisions of the compute cycle and their registers for the write-back cycle
  task_decision_t decision;
  channel_state_t decision_state;
  task_decision_t decided;
  logic [StateWidth-1:StartWidth] decided_state;
  start_state_t start_next;
  logic lost;
  logic above_threshold;

  // Narrow search request offered and taken, withdrawn once its channel stops waiting
  logic search_taken;
  channel_t search_offer_channel;
  logic search_offer_withdrawn;
  logic search_running;
  channel_t search_running_channel;
  logic search_running_withdrawn;
  logic search_left;
  logic result_withdrawn;
  logic cancel_offered;
  logic cancel_running;

  assign commit_blocked = commit_busy ? (NumChannels'(1) << commit_channel) : '0;

  // Start no abort while the last one's acknowledge waits for its records
  assign abort_ready = abort_holding ? '0 : abort_request & ~commit_blocked;

  // Pick the flagged channel work of highest priority, served through one priority encoder
  always_comb begin
    flag_any  = 1'b1;
    flag_kind = TaskAbort;
    flag_bits = abort_ready;
    if (|abort_ready) begin
      flag_kind = TaskAbort;
      flag_bits = abort_ready;
    end else if (|retask_request) begin
      flag_kind = TaskRetask;
      flag_bits = retask_request;
    end else if (|commit_due && !commit_busy) begin
      flag_kind = TaskSendCommit;
      flag_bits = commit_due;
    end else if (|handoff_due && !handoff_busy) begin
      flag_kind = TaskSendHandoff;
      flag_bits = handoff_due;
    end else if (|search_due && !search_busy) begin
      flag_kind = TaskSendSearch;
      flag_bits = search_due;
    end else begin
      flag_any = 1'b0;
    end
  end

  assign flag_channel = lowest(flag_bits);

  // Pick the next task by priority
  always_comb begin
    issue = 1'b0;
    issue_kind = TaskSweep;
    issue_channel = '0;
    issue_channel_ok = 1'b1;
    take_result = 1'b0;
    take_command = 1'b0;
    issue_idu = 1'b0;
    issue_loop = 1'b0;
    if (init_done && !busy) begin
      issue = 1'b1;
      if (flag_any && (flag_kind == TaskAbort || flag_kind == TaskRetask)) begin
        issue_kind = flag_kind;
        issue_channel = flag_channel;
      end else if (handoff_results.valid) begin
        issue_kind = TaskHandoffResult;
        issue_channel = handoff_results.payload.channel;
      end else if (acq_results.valid && !handoff_busy) begin
        issue_kind = TaskAcqResult;
        issue_channel = acq_results.payload.channel;
        take_result = 1'b1;
      end else if (command_valid && !(command_op == OpHandoff && handoff_busy)) begin
        issue_kind = TaskCommand;
        issue_channel = command_channel;
        take_command = 1'b1;
      end else if (idu_events.valid && (!loop_events.valid || !event_turn)) begin
        issue_kind = TaskEvent;
        issue_channel = idu_events.payload.channel;
        issue_idu = 1'b1;
      end else if (loop_events.valid) begin
        issue_kind = TaskEvent;
        issue_channel = loop_events.payload.channel;
        issue_loop = 1'b1;
      end else if (flag_any) begin
        issue_kind = flag_kind;
        issue_channel = flag_channel;
      end else if (sweep_active) begin
        issue_kind = TaskSweep;
        issue_channel = sweep_channel;
      end else begin
        issue = 1'b0;
      end
      issue_channel_ok = 32'(issue_channel) < NumChannels;
    end
  end

  // Take a handoff result in the last cycle of its task, so that its fields need no copy
  assign take_handoff = apply && task_kind == TaskHandoffResult;

  assign handoff_results.ready = take_handoff;
  assign acq_results.ready = take_result;
  assign command_take = take_command;
  // Take an event in the last cycle of its task as well, and read it from its port
  assign take_idu = apply && task_kind == TaskEvent && !event_from_loop;
  assign take_loop = apply && task_kind == TaskEvent && event_from_loop;
  assign event_kind = event_from_loop ? loop_events.payload.kind : idu_events.payload.kind;
  assign event_data = event_from_loop ? loop_events.payload.data : idu_events.payload.data;

  assign idu_events.ready = take_idu;
  assign loop_events.ready = take_loop;

  // Hold the task and its input
  always_ff @(posedge clk) begin
    if (rst) begin
      busy <= 1'b0;
      apply <= 1'b0;
      task_kind <= TaskSweep;
      task_channel <= '0;
      task_channel_ok <= 1'b0;
      phase <= '0;
      last_phase <= '0;
      result_valid <= 1'b0;
      command_held <= '0;
      event_from_loop <= 1'b0;
      event_turn <= 1'b0;
    end else begin
      if (issue) begin
        busy <= 1'b1;
        task_kind <= issue_kind;
        task_channel <= issue_channel;
        task_channel_ok <= issue_channel_ok;
        phase <= '0;
        case (issue_kind)
          TaskSendHandoff: last_phase <= 3'd2;
          TaskSendSearch: last_phase <= 3'd7;
          default: last_phase <= 3'd1;
        endcase
      end else if (busy) begin
        if (phase != last_phase) phase <= phase + 1'b1;
        if (apply) busy <= 1'b0;
      end
      apply <= compute;
      if (take_result) result_valid <= 1'b1;
      if (take_command) command_held <= command_op;
      if (issue_idu) begin
        event_from_loop <= 1'b0;
        event_turn <= 1'b1;
      end
      if (issue_loop) begin
        event_from_loop <= 1'b1;
        event_turn <= 1'b0;
      end
    end
  end

  // Hold the input data, which is read only under its valid flag or task
  always_ff @(posedge clk) begin
    if (take_result) result_held <= acq_results.payload;
  end

  // Decide in the last phase and write the decision back one cycle later. An abort's compute
  // cycle writes the switch word, so it waits out a cycle that writes a switch.
  assign abort_wait = busy && !apply && task_kind == TaskAbort && phase == last_phase
      && switch_taken;
  assign compute = busy && !apply && phase == last_phase && !(task_kind == TaskSendSearch
      && !(generator_index == 3'd7 && !generator_load)) && !abort_wait;

  // Count an abort into the channel's switch word as the correlator array counts it into the
  // generation and task number
  assign abort_step = compute && task_kind == TaskAbort && task_channel_ok;

  // Clear every channel's switch word during initialization, then write each switch and abort
  assign switch_taken = ctrl.switch_valid && 32'(ctrl.switch_event.channel) < NumChannels;
  assign switch_write = init_done ? switch_taken || abort_step : !rst;

  always_comb begin
    switch_channel = init_channel;
    switch_value   = '0;
    if (init_done && switch_taken) begin
      switch_channel = ctrl.switch_event.channel;
      switch_value   = {ctrl.switch_event.generation, ctrl.switch_event.task_num};
    end else if (init_done) begin
      switch_channel = task_channel;
      switch_value   = {switch_generation + 1'b1, switch_task + 1'b1};
    end
  end

  // Read the last switch of a task that may send a record, unless the switch arrives right now
  assign switch_read = issue && issue_channel_ok && issue_kind != TaskSendCommit
      && issue_kind != TaskSendHandoff && issue_kind != TaskSendSearch
      && !(switch_taken && ctrl.switch_event.channel == issue_channel);

  // Read the anchor: the time in the issue cycle, the carrier word one cycle later
  always_comb begin
    anchor_read = 1'b0;
    anchor_select = AnchorTime;
    anchor_channel = issue ? issue_channel : task_channel;
    if (issue && issue_kind == TaskSendHandoff) begin
      anchor_read = 1'b1;
    end else if (issue && issue_kind == TaskSendSearch && anchor_valid[issue_channel]) begin
      anchor_read   = 1'b1;
      anchor_select = AnchorFreq;
    end else if (busy && task_kind == TaskSendHandoff && phase == 3'd0) begin
      anchor_read   = 1'b1;
      anchor_select = AnchorFreq;
    end else if (switch_read) begin
      anchor_read   = 1'b1;
      anchor_select = AnchorSwitch;
    end
  end

  always_ff @(posedge clk) begin
    if (busy && task_kind == TaskSendHandoff && phase == 3'd0) anchor_time <= anchor_data;
  end

  // Catch a switch of the task's channel that the RAM read missed
  assign switch_here = switch_taken && ctrl.switch_event.channel == anchor_channel;

  always_ff @(posedge clk) begin
    if (rst) begin
      switch_caught <= 1'b0;
    end else if (issue) begin
      switch_caught <= switch_here;
    end else if (busy && switch_here) begin
      switch_caught <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (switch_here) switch_latest <= {ctrl.switch_event.generation, ctrl.switch_event.task_num};
  end

  assign switch_tag = switch_caught ? switch_latest : anchor_data[15:0];

  assign switch_generation = switch_tag[TaskWidth+:GenerationWidth];
  assign switch_task = switch_tag[TaskWidth-1:0];
  assign after_abort_here = after_abort[task_channel];
  assign anchor_valid_here = anchor_valid[task_channel];

  // Read the generator words of a search, waiting out a configuration write to the same word
  assign generator_channel = task_channel;
  assign generator_word = generator_index;
  assign generator_read = busy && task_kind == TaskSendSearch && generator_index != 3'd7;

  always_ff @(posedge clk) begin
    if (rst) begin
      generator_index <= 3'd7;
      generator_load <= 1'b0;
      generator_load_word <= '0;
      generator_used <= 1'b0;
    end else begin
      if (issue && issue_kind == TaskSendSearch) begin
        generator_index <= generator_valid[issue_channel] ? 3'd0 : 3'd7;
        generator_load  <= 1'b0;
        generator_used  <= generator_valid[issue_channel];
      end else begin
        generator_load <= generator_read && generator_read_ok;
        generator_load_word <= generator_index;
        if (generator_read && generator_read_ok) generator_index <= generator_index + 1'b1;
      end
    end
  end

  // State SRAM: initialization, then the read of each task and the write of its result.
  // Initialization leaves the start state as it is, because it is read only under start_due.
  always_comb begin
    ram_enable = 1'b0;
    ram_write = 1'b0;
    ram_address = issue_channel;
    ram_write_data = next;
    if (!init_done) begin
      ram_enable = !rst;
      ram_write = 1'b1;
      ram_address = init_channel;
      ram_write_data = '0;
      ram_write_data.start = next.start;
      ram_write_data.start.carrier_freq = '0;
    end else if (decided.write_back) begin
      ram_enable  = 1'b1;
      ram_write   = 1'b1;
      ram_address = task_channel;
    end else if (issue && issue_channel_ok) begin
      ram_enable = 1'b1;
    end
  end

  chp_ram_1p #(
      .Words(NumChannels),
      .Width(StateWidth)
  ) states (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .address(ram_address),
      .write_data(ram_write_data),
      .read_data(ram_read_data)
  );

  // Hold the channel's state from the first cycle after its read. The SRAM's read takes over 5 ns
  // at the slow corner, which leaves too little of the cycle for the decision behind it.
  always_ff @(posedge clk) begin
    if (busy && phase == '0) current <= channel_state_t'(ram_read_data);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      init_done <= 1'b0;
      init_channel <= '0;
    end else if (!init_done) begin
      init_channel <= init_channel + 1'b1;
      if (init_channel == channel_t'(NumChannels - 1)) init_done <= 1'b1;
    end
  end

  // Compare the peak with the shifted floor
  always_comb begin
    logic [PowerWidth-1:0] floor_shifted;
    floor_shifted   = PowerWidth'(result_held.floor_power) << settings.search_shift;
    above_threshold = PowerWidth'(result_held.peak_power) >= floor_shifted;
  end

  assign lost = |(settings.loss_mask & ~current.locks);

  // Follow the search request through the engine, which answers it before it takes another. A
  // request taken together with its own cancel is dropped by the engine and never runs.
  assign search_taken = search_busy && search_ready
      && !(acq_cancels.valid && acq_cancels.payload == search_offer_channel);
  assign search_left = apply && task_channel_ok && !next.search_pending;

  // Cancel a withdrawn request that is offered or running, once
  assign cancel_offered = search_busy && !search_offer_withdrawn
      && task_channel == search_offer_channel;
  assign cancel_running = search_running && !search_running_withdrawn
      && task_channel == search_running_channel;

  always_ff @(posedge clk) begin
    if (rst) begin
      acq_cancels.valid   <= 1'b0;
      acq_cancels.payload <= '0;
    end else begin
      acq_cancels.valid <= search_left && (cancel_offered || cancel_running);
      if (search_left) acq_cancels.payload <= task_channel;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      search_offer_channel <= '0;
      search_offer_withdrawn <= 1'b0;
      search_running <= 1'b0;
      search_running_channel <= '0;
      search_running_withdrawn <= 1'b0;
      result_withdrawn <= 1'b0;
    end else begin
      if (send_search) begin
        search_offer_channel   <= task_channel;
        search_offer_withdrawn <= 1'b0;
      end else if (search_left && task_channel == search_offer_channel) begin
        search_offer_withdrawn <= 1'b1;
      end
      if (search_left && task_channel == search_running_channel) begin
        search_running_withdrawn <= 1'b1;
      end

      // Classify each result as it is taken by its source. The answer to a request is dropped
      // unless it names the channel of the request taken last and still waited for.
      if (take_result) begin
        result_withdrawn <= acq_results.payload.from_request && !(search_running
            && !search_running_withdrawn && acq_results.payload.named_channel
            && acq_results.payload.channel == search_running_channel);
        if (acq_results.payload.from_request) search_running <= 1'b0;
      end
      if (search_taken) begin
        search_running <= 1'b1;
        search_running_channel <= search_offer_channel;
        search_running_withdrawn <= search_offer_withdrawn
            || (search_left && task_channel == search_offer_channel);
      end
    end
  end

  // Decide the channel's next state
  chp_seq_decide decide (
      .settings(settings),
      .compute(compute),
      .task_channel_ok(task_channel_ok),
      .task_kind(task_kind),
      .current(current),
      .command_held(command_held),
      .result_valid(result_valid),
      .result_named(result_held.named_channel && !result_withdrawn),
      .above_threshold(above_threshold),
      .handoff_held(handoff_results.payload),
      .event_kind(event_kind),
      .event_data(event_data),
      .event_from_loop(event_from_loop),
      .start_pending(start_pending[task_channel]),
      .commit_due(commit_due[task_channel]),
      .anchor_valid(anchor_valid_here),
      .lost(lost),
      .next(decision_state),
      .write_back(decision.write_back),
      .record_now(decision.record_now),
      .cause(decision.cause),
      .mark_commit(decision.mark_commit),
      .mark_handoff(decision.mark_handoff),
      .mark_search(decision.mark_search),
      .clear_requests(decision.clear_requests),
      .clear_commit(decision.clear_commit),
      .drop_result(decision.drop_result),
      .refuse(decision.refuse),
      .send_commit(decision.send_commit),
      .send_handoff_result(decision.send_handoff_result),
      .send_handoff_anchor(decision.send_handoff_anchor),
      .send_search(decision.send_search),
      .acknowledge(decision.acknowledge),
      .load_start(decision.load_start)
  );

  // Register the decision, which keeps the chain from the stage registers to the anchor store and
  // the state SRAM within a cycle. No task is issued before the write-back, so the next task reads
  // the written state.
  always_ff @(posedge clk) begin
    if (rst) decided <= '0;
    else decided <= decision;
  end

  always_ff @(posedge clk) begin
    decided_state <= decision_state[StateWidth-1:StartWidth];
  end

  // Take the start state from the handoff result, which its port holds until the write-back cycle
  always_comb begin
    start_next = current.start;
    if (decided.load_start) begin
      start_next.sample = handoff_results.payload.start_time;
      start_next.carrier_freq = handoff_results.payload.carrier_freq;
      start_next.code_chip = handoff_results.payload.code_chip;
      start_next.code_fraction = handoff_results.payload.code_fraction;
      start_next.code_rate = handoff_results.payload.code_rate;
    end
  end

  assign next = {decided_state, start_next};
  assign record_now = decided.record_now;
  assign cause = decided.cause;
  assign send_commit = decided.send_commit;
  assign send_handoff_result = decided.send_handoff_result;
  assign send_handoff_anchor = decided.send_handoff_anchor;
  assign send_search = decided.send_search;

  // Select the channels of this cycle's task, switch and abort
  assign task_select = apply && task_channel_ok ? NumChannels'(1) << task_channel : '0;
  assign switch_select = switch_taken && ctrl.switch_event.started
      ? NumChannels'(1) << ctrl.switch_event.channel : '0;
  assign abort_select = ctrl.abort_valid && 32'(ctrl.abort_channel) < NumChannels
      ? NumChannels'(1) << ctrl.abort_channel : '0;
  assign write_select = decided.write_back ? task_select : '0;

  // Per-channel flags. A switch that starts a task is taken as the sequencer's own start when one
  // is pending and as a host retask otherwise. The task's own changes win over the switch's, except
  // that a start clears the after-abort flag in any case.
  always_ff @(posedge clk) begin
    if (rst) begin
      commit_due <= '0;
      handoff_due <= '0;
      search_due <= '0;
      start_pending <= '0;
      abort_request <= '0;
      retask_request <= '0;
      controlled <= '0;
      anchor_enable <= '0;
      after_abort <= '0;
    end else begin
      commit_due <= (commit_due | (decided.mark_commit ? task_select : '0))
          & ~(decided.clear_commit || send_commit ? task_select : '0);
      handoff_due <= (handoff_due & ~(decided.clear_requests ? task_select : '0)
          | (decided.mark_handoff ? task_select : '0)) & ~(send_handoff_anchor ? task_select : '0);
      // Drop a due search request once its channel stops waiting, a search result included
      search_due <= (search_due & ~(decided.clear_requests || search_left ? task_select : '0)
          | (decided.mark_search ? task_select : '0)) & ~(send_search ? task_select : '0);
      start_pending <= (start_pending & ~switch_select
          | (send_commit && current.start_due ? task_select : '0))
          & ~(next.stage == StageManual ? task_select : '0);
      abort_request <= (abort_request | abort_select)
          & ~(task_kind == TaskAbort ? task_select : '0);
      retask_request <= (retask_request | switch_select & ~start_pending & controlled)
          & ~(task_kind == TaskRetask ? task_select : '0);
      controlled <= controlled & ~write_select | (next.stage != StageManual ? write_select : '0);
      anchor_enable <= anchor_enable & ~write_select
          | (next.stage == StageTrack && !(|(settings.loss_mask & ~next.locks)) ? write_select : '0);
      after_abort <= (after_abort | (task_kind == TaskAbort ? task_select : '0)) & ~switch_select;
    end
  end

  // A handoff from the host or a named result begins a new anchor
  assign anchor_forget = apply && task_channel_ok && (cause == CauseHostHandoff
      || cause == CauseNamedResult);

  // Millisecond sweep over every channel
  always_ff @(posedge clk) begin
    if (rst) begin
      sweep_backlog <= '0;
      sweep_active  <= 1'b0;
      sweep_channel <= '0;
    end else begin
      logic [1:0] backlog;
      backlog = sweep_backlog;
      if (ms_tick && backlog != '1) backlog = backlog + 1'b1;
      if (!sweep_active && backlog != '0 && init_done) begin
        sweep_active  <= 1'b1;
        sweep_channel <= '0;
        backlog = backlog - 1'b1;
      end
      if (issue && issue_kind == TaskSweep) begin
        if (sweep_channel == channel_t'(NumChannels - 1)) begin
          sweep_active <= 1'b0;
        end else begin
          sweep_channel <= sweep_channel + 1'b1;
        end
      end
      sweep_backlog <= backlog;
    end
  end

  assign abort_done = decided.acknowledge;

  // Done at once for every switch, abort acknowledge once the records before it have left
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl.done_valid <= 1'b0;
      ctrl.done_channel <= '0;
      ctrl.abort_ack_valid <= 1'b0;
      ctrl.abort_ack_channel <= '0;
    end else begin
      ctrl.done_valid <= ctrl.switch_valid;
      ctrl.done_channel <= ctrl.switch_event.channel;
      ctrl.abort_ack_valid <= abort_release;
      ctrl.abort_ack_channel <= abort_release_channel;
    end
  end

  // Status pulses
  always_ff @(posedge clk) begin
    if (rst) begin
      result_dropped  <= 1'b0;
      command_refused <= 1'b0;
    end else begin
      result_dropped  <= decided.drop_result
          || (apply && task_kind == TaskAcqResult && result_withdrawn);
      command_refused <= decided.refuse;
    end
  end

endmodule
