// Record DMA scoreboard

// Records and drop flags arrive from the harness monitor at the clock edge. The write master is
// sampled half a cycle later, after the memory model has driven its ready and response signals,
// so the record events of an edge are always handled before the bursts of the next one.
class chp_dma_scoreboard extends chp_subscriber;
  // Bursts outstanding at most, the DMA document's MaxOutstanding
  localparam int MaxOutstanding = 8;

  chp_env env;
  virtual chp_tb_axi_if bus;
  ref_dma_pkg::ref_dma_model model;
  bit enabled;
  int outstanding_peak;
  int bursts;
  int records_written;

  bit staged_valid[ref_dma_pkg::NumSources];
  record_t staged_record[ref_dma_pkg::NumSources];
  bit staged_dropped[ref_dma_pkg::NumSources];

  // Address and data seen, waiting for each other
  ref_dma_pkg::ref_dma_burst addresses[$];
  longint presented_cycle = -1;
  logic [63:0] beats[$];
  bit lasts[$];
  int outstanding;

  function new(chp_env env);
    this.env = env;
    bus = env.memory.bus;
    model = new("dma");
  endfunction

  virtual function void hardware_reset();
    model.reset();
    addresses.delete();
    beats.delete();
    lasts.delete();
    outstanding = 0;
    presented_cycle = -1;
    foreach (staged_valid[source]) begin
      staged_valid[source] = 0;
      staged_dropped[source] = 0;
    end
  endfunction

  virtual function void record(int source, record_t item);
    staged_valid[source] = 1;
    staged_record[source] = item;
  endfunction

  virtual function void abort(channel_t channel);
    model.abort(int'(channel));
  endfunction

  virtual function void switch_event(switch_t item);
    if (item.started) model.started(int'(item.channel));
  endfunction

  virtual function void abort_finished(channel_t channel);
    model.abort_finished(int'(channel));
  endfunction

  function void record_dropped(int source);
    staged_dropped[source] = 1;
  endfunction

  function int errors();
    return model.errors;
  endfunction

  // Join data beats to addresses in order, one burst at a time
  function void match();
    while (addresses.size() > 0 && beats.size() >= int'(addresses[0].length) + 1) begin
      ref_dma_pkg::ref_dma_burst burst = addresses.pop_front();
      for (int beat = 0; beat <= int'(burst.length); beat++) begin
        bit last = lasts.pop_front();
        burst.beats.push_back(beats.pop_front());
        if (last != (beat == int'(burst.length)))
          model.error($sformatf("WLAST %0d on beat %0d of burst at %h", last, beat, burst.address));
      end
      model.observe_burst(burst);
      bursts++;
      records_written += burst.records;
    end
  endfunction

  task run();
    forever begin
      logic [ref_dma_pkg::NumSources-1:0] valid;
      logic [ref_dma_pkg::NumSources-1:0] dropped;

      @(negedge bus.clk);
      #2ns;
      if (!enabled || !env.control.rst_n) continue;

      // Records of the last edge
      foreach (staged_valid[source]) begin
        valid[source] = staged_valid[source];
        dropped[source] = staged_dropped[source];
        staged_valid[source] = 0;
        staged_dropped[source] = 0;
      end
      model.observe_sources(valid, staged_record, dropped);

      // Write master at the coming edge, with the cycle each address was first presented
      if (bus.awvalid && presented_cycle < 0) presented_cycle = env.cycle;
      if (bus.awvalid && bus.awready) begin
        ref_dma_pkg::ref_dma_burst burst = new();
        burst.address = bus.awaddr;
        burst.length = bus.awlen;
        burst.address_cycle = presented_cycle;
        presented_cycle = -1;
        if (bus.awid != 0 || bus.awcache != 4'b0011 || bus.awlock != 0 || bus.awprot != 0)
          model.error($sformatf("AW attributes id %0d cache %b lock %b prot %0d", bus.awid, bus.awcache,
                                bus.awlock, bus.awprot));
        addresses.push_back(burst);
        outstanding++;
      end

      // Count a burst as outstanding from the cycle its address is presented
      begin
        int presented = outstanding + int'(bus.awvalid && !bus.awready);
        if (presented > outstanding_peak) outstanding_peak = presented;
        if (presented > MaxOutstanding)
          model.error($sformatf("%0d bursts outstanding, more than %0d", presented, MaxOutstanding));
      end
      if (bus.wvalid && bus.wready) begin
        if (bus.wstrb != 8'hFF) model.error($sformatf("WSTRB %h", bus.wstrb));
        beats.push_back(bus.wdata);
        lasts.push_back(bus.wlast);
      end
      match();
      if (bus.bvalid && bus.bready) begin
        outstanding--;
        model.observe_response(bus.bresp, env.cycle);
      end
      if (bus.arvalid !== 1'b0 || bus.rready !== 1'b1) model.error("read channel not idle");
    end
  endtask

  function void start();
    enabled = 1;
    fork
      run();
    join_none
  endfunction
endclass
