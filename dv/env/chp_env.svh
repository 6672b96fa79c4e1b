// Testbench environment

// Checkers subscribe to what the harness observes inside the core
virtual class chp_subscriber;
  virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
  endfunction
  virtual function void decimated(sample_t i0, sample_t q0, sample_t i1, sample_t q1);
  endfunction
  virtual function void dump(dump_t item);
  endfunction
  virtual function void latch(latch_t item);
  endfunction
  virtual function void packet(packet_t item);
  endfunction
  virtual function void rate(rate_write_t item);
  endfunction
  virtual function void cfg(cfg_access_t access);
  endfunction
  virtual function void arm(arm_t item);
  endfunction
  virtual function void refuse(channel_t channel);
  endfunction
  virtual function void switch_event(switch_t item);
  endfunction
  virtual function void abort(channel_t channel);
  endfunction
  virtual function void abort_done(switch_t item);
  endfunction
  // Every unit has acknowledged the channel's abort
  virtual function void abort_finished(channel_t channel);
  endfunction
  virtual function void record(int source, record_t item);
  endfunction
  // The DMA dropped a record of this source
  virtual function void record_dropped(int source);
  endfunction
  // Every monitor of this clock edge has published
  virtual function void end_of_cycle(longint cycle);
  endfunction
  // Drop everything in flight when a hardware reset begins
  virtual function void hardware_reset();
  endfunction
endclass

// Finds which model sample the design ticked as sample index 0
class chp_sample_alignment extends chp_subscriber;
  localparam int RunLength = 24;
  chp_fe_model fe;
  sample_t observed_i[$];
  sample_t observed_q[$];
  rx_time_t first_index;
  longint offset;
  bit aligned;

  function new(chp_fe_model fe);
    this.fe = fe;
  endfunction

  virtual function void sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
    longint found;
    if (aligned) return;
    if (observed_i.size() == 0) first_index = index;
    observed_i.push_back(i0);
    observed_q.push_back(q0);
    if (observed_i.size() < RunLength) return;
    found = fe.locate(observed_i, observed_q);
    if (found >= 0) begin
      offset = found - longint'(first_index);
      aligned = 1;
    end else begin
      void'(observed_i.pop_front());
      void'(observed_q.pop_front());
      first_index++;
    end
  endfunction

  virtual function void hardware_reset();
    aligned = 0;
    observed_i.delete();
    observed_q.delete();
  endfunction
endclass

// Prints everything the core does for one channel, with +trace_channel=<n>
class chp_channel_trace extends chp_subscriber;
  int channel;

  function new(int channel);
    this.channel = channel;
  endfunction

  virtual function void dump(dump_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("dump gen %0d task %0d epoch %0d time %0d last %0d", item.generation,
                                          item.task_num, item.epoch, item.sample_time, item.last));
    end
  endfunction

  virtual function void packet(packet_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("packet gen %0d task %0d epoch %0d length %0d ms", item.generation,
                                          item.task_num, item.epoch, item.length_ms));
    end
  endfunction

  virtual function void rate(rate_write_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("rate gen %0d task %0d epoch %0d freq %0d code 0x%08h", item.generation,
                                          item.task_num, item.epoch, item.carrier_freq, item.code_rate));
    end
  endfunction

  virtual function void arm(arm_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("arm kind %0d hold %0d pair %0d", item.kind, item.nh20_hold, item.pair));
    end
  endfunction

  virtual function void switch_event(switch_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("switch gen %0d task %0d started %0d", item.generation, item.task_num,
                                          item.started));
    end
  endfunction

  virtual function void abort(channel_t abort_channel);
    if (int'(abort_channel) == channel) chp_report::info("trace", "abort");
  endfunction

  virtual function void abort_done(switch_t item);
    if (int'(item.channel) == channel) begin
      chp_report::info("trace", $sformatf("abort done gen %0d task %0d", item.generation, item.task_num));
    end
  endfunction

  virtual function void record(int source, record_t item);
    if (int'(item.header.channel) == channel) begin
      chp_report::info("trace", $sformatf("record source %0d type %0d gen %0d", source, item.header.record_type,
                                          item.header.generation));
    end
  endfunction
endclass

class chp_env;
  chp_fe_model fe;
  chp_host host;
  chp_memory memory;
  virtual chp_tb_antenna_if antenna[2];
  virtual chp_tb_control_if control;
  int num_antennas;
  int num_channels;
  longint cycle;
  longint watchdog_cycles = 5_000_000;
  chp_subscriber subscribers[$];
  chp_sample_alignment alignment;
  int trace_channel;
  int resets;
  // Publish the bit-stream and acquisition record sources as well
  bit all_record_sources;

  function new(virtual chp_tb_antenna_if antenna0, virtual chp_tb_antenna_if antenna1,
               virtual chp_tb_axil_if lite, virtual chp_tb_axi_if master,
               virtual chp_tb_control_if control, int num_channels);
    antenna[0] = antenna0;
    antenna[1] = antenna1;
    this.control = control;
    num_antennas = antenna1 == null ? 1 : 2;
    this.num_channels = num_channels;
    chp_l5_code::load_table();
    fe = new(antenna0, antenna1);
    host = new(lite);
    memory = new(master);
    alignment = new(fe);
    subscribe(alignment);
    control.rst_n = 0;
    control.time_mark = 0;
    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    if ($value$plusargs("trace_channel=%d", trace_channel)) begin
      chp_channel_trace trace = new(trace_channel);
      subscribe(trace);
    end
  endfunction

  function void subscribe(chp_subscriber subscriber);
    subscribers.push_back(subscriber);
  endfunction

  // Start the models at the clock's first rising edge. A falling edge at time 0 is seen or missed
  // depending on the order of the initial blocks, while a rising edge never falls at time 0.
  task automatic start();
    @(posedge control.clk);
    fe.start();
    memory.start();
  endtask

  // Cycle counter and watchdog, advanced by the harness at every clock edge
  function void next_cycle();
    cycle++;
    if (cycle == watchdog_cycles) begin
      chp_report::fatal("watchdog", $sformatf("test still running after %0d cycles", cycle));
    end
  endfunction

  task automatic cycles(int count);
    repeat (count) @(negedge control.clk);
  endtask

  // Reset with the samples stopped and restart them from model sample 0, so that a repeated run
  // sees the same samples on the same design sample indices
  task automatic fresh_start(int length = 20);
    fe.stop();
    cycles(8);
    fe.rewind();
    hardware_reset(length);
    fe.resume();
  endtask

  // Hold rst_n low for a random or given number of cycles, losing the transfers in flight
  task automatic hardware_reset(int length = 0);
    if (length == 0) length = chp_random::range(3, 40);
    @(negedge control.clk);
    control.rst_n = 0;
    resets++;
    host.bus_reset();
    memory.in_reset = 1;
    foreach (subscribers[s]) subscribers[s].hardware_reset();
    chp_report::info("env", $sformatf("hardware reset for %0d cycles", length));
    cycles(length);
    control.rst_n = 1;
    memory.in_reset = 0;
    fe.buffer_reset();
  endtask

  // Wait until the register file accepts transfers
  task automatic wait_init_done(int limit = 20_000);
    logic [31:0] status;
    for (int poll = 0; poll < limit; poll++) begin
      host.read_ok(RegStatus, status);
      if (status[StatusInitDone]) return;
    end
    chp_report::fatal("env", "StatusInitDone never set");
  endtask

  // Model sample number of design sample index 0, valid while the front end sends no overrun
  task automatic wait_alignment(output longint offset);
    for (int wait_cycles = 0; !alignment.aligned; wait_cycles++) begin
      if (wait_cycles == 100_000) chp_report::fatal("env", "design samples never matched the front-end model");
      cycles(1);
    end
    offset = alignment.offset;
  endtask

  // Publish what the harness monitors saw
  function void publish_sample(rx_time_t index, bit epoch, sample_t i0, sample_t q0, sample_t i1, sample_t q1);
    foreach (subscribers[s]) subscribers[s].sample(index, epoch, i0, q0, i1, q1);
  endfunction

  function void publish_decimated(sample_t i0, sample_t q0, sample_t i1, sample_t q1);
    foreach (subscribers[s]) subscribers[s].decimated(i0, q0, i1, q1);
  endfunction

  function void publish_dump(dump_t item);
    foreach (subscribers[s]) subscribers[s].dump(item);
  endfunction

  function void publish_latch(latch_t item);
    foreach (subscribers[s]) subscribers[s].latch(item);
  endfunction

  function void publish_packet(packet_t item);
    foreach (subscribers[s]) subscribers[s].packet(item);
  endfunction

  function void publish_rate(rate_write_t item);
    foreach (subscribers[s]) subscribers[s].rate(item);
  endfunction

  function void publish_cfg(cfg_access_t access);
    foreach (subscribers[s]) subscribers[s].cfg(access);
  endfunction

  function void publish_arm(arm_t item);
    foreach (subscribers[s]) subscribers[s].arm(item);
  endfunction

  function void publish_refuse(channel_t channel);
    foreach (subscribers[s]) subscribers[s].refuse(channel);
  endfunction

  function void publish_switch(switch_t item);
    foreach (subscribers[s]) subscribers[s].switch_event(item);
  endfunction

  function void publish_abort(channel_t channel);
    foreach (subscribers[s]) subscribers[s].abort(channel);
  endfunction

  function void publish_abort_done(switch_t item);
    foreach (subscribers[s]) subscribers[s].abort_done(item);
  endfunction

  function void publish_abort_finished(channel_t channel);
    foreach (subscribers[s]) subscribers[s].abort_finished(channel);
  endfunction

  function void publish_record(int source, record_t item);
    foreach (subscribers[s]) subscribers[s].record(source, item);
  endfunction

  function void publish_record_dropped(int source);
    foreach (subscribers[s]) subscribers[s].record_dropped(source);
  endfunction

  function void publish_end_of_cycle();
    foreach (subscribers[s]) subscribers[s].end_of_cycle(cycle);
  endfunction
endclass
