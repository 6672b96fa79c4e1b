// Loop job queue, one entry per channel in arrival order

module chp_loop_queue
  import chp_pkg::*;
  import chp_loop_pkg::*;
#(
    parameter int unsigned NumChannels = MaxChannels
) (
    input logic                    clk,
    input logic                    rst,
    input logic [ArrivalWidth-1:0] now,

    input  logic    packet_valid,
    output logic    packet_ready,
    input  packet_t packet,

    input logic        seed_valid,
    input channel_t    seed_channel,
    input generation_t seed_generation,
    input task_num_t   seed_task,

    input logic     abort_valid,
    input channel_t abort_channel,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,

    output logic       superseded,
    output logic       stale_dropped,
    output logic [6:0] waiting
);

  localparam int unsigned OrderDepth = NumChannels;
  localparam int unsigned StoreWidth = $bits(job_t);
  localparam int unsigned StoreAddressWidth = $clog2(NumChannels);

  logic [NumChannels-1:0] queued;
  logic [NumChannels-1:0] queued_seed;
  logic [NumChannels-1:0] aborted;
  logic [NumChannels-1:0] placed;

  logic order_push_valid;
  logic order_push_ready;
  channel_t order_push_data;
  logic order_pop_valid;
  logic order_pop_ready;
  channel_t order_pop_data;
  logic [$clog2(OrderDepth+1)-1:0] order_count;

  logic pop;
  logic pop_live;
  logic accept;
  logic packet_kept;
  logic packet_dead;
  channel_t write_channel;
  job_t write_entry;
  logic store_write;
  logic out_valid;
  job_t read_entry;
  logic [6:0] queued_count;
  logic count_abort;
  logic count_write;
  logic count_pop;
  logic [1:0] count_down;

  // A seed or a pop takes the store for the cycle, so packets wait
  assign pop = !rst && order_pop_valid && !out_valid && !seed_valid;
  assign pop_live = pop && queued[order_pop_data] && !(abort_valid && abort_channel == order_pop_data);
  assign order_pop_ready = pop;
  assign packet_ready = !rst && !seed_valid && !pop;
  assign accept = packet_valid && packet_ready;

  // Drop every packet of an aborted channel until its next start. The integration unit may still
  // deliver the old task's last packet after this engine has acknowledged the abort, and its job
  // would send a loop record of that task.
  assign packet_dead = aborted[packet.channel] || (abort_valid && abort_channel == packet.channel);

  // Never let a packet displace a waiting seed
  assign packet_kept = accept && !queued_seed[packet.channel];

  always_comb begin
    write_entry = '0;
    if (seed_valid) begin
      write_channel = seed_channel;
      write_entry.seed = 1'b1;
      write_entry.arrival = now;
      write_entry.packet.channel = seed_channel;
      write_entry.packet.generation = seed_generation;
      write_entry.packet.task_num = seed_task;
    end else begin
      write_channel = packet.channel;
      write_entry.arrival = now;
      write_entry.packet = packet;
    end
  end

  assign store_write = !rst && (seed_valid || (packet_kept && !packet_dead));

  // Give a channel a place in the order only while it holds none. A channel keeps its place
  // until the place is popped, so the job stored after an abort or a replaced packet runs at the
  // older place, and the order never holds more places than channels.
  assign order_push_valid = store_write && !placed[write_channel];
  assign order_push_data = write_channel;

  // Keep the number of queued channels by the changes of each cycle instead of counting the flags.
  // A later change to the same channel overrides an earlier one, as in the flag update below.
  assign count_abort = abort_valid && queued[abort_channel];
  assign count_write = store_write && !(abort_valid && abort_channel == write_channel)
                       && !queued[write_channel];
  assign count_pop = pop && queued[order_pop_data] && !(abort_valid && abort_channel == order_pop_data)
                     && !(store_write && write_channel == order_pop_data);
  assign count_down = {count_abort && count_pop, count_abort != count_pop};

  always_ff @(posedge clk) begin
    if (rst) begin
      queued <= '0;
      queued_seed <= '0;
      placed <= '0;
      out_valid <= 1'b0;
      superseded <= 1'b0;
      stale_dropped <= 1'b0;
      aborted <= '0;
      queued_count <= '0;
      waiting <= '0;
    end else begin
      superseded <= accept && !packet_dead && (queued[packet.channel] || queued_seed[packet.channel]);
      stale_dropped <= accept && packet_dead;
      if (seed_valid) begin
        aborted[seed_channel] <= 1'b0;
      end
      if (pop) begin
        queued[order_pop_data] <= 1'b0;
        queued_seed[order_pop_data] <= 1'b0;
        placed[order_pop_data] <= 1'b0;
      end
      if (order_push_valid && order_push_ready) begin
        placed[order_push_data] <= 1'b1;
      end
      if (store_write) begin
        queued[write_channel] <= 1'b1;
        queued_seed[write_channel] <= seed_valid;
      end
      if (abort_valid) begin
        queued[abort_channel] <= 1'b0;
        queued_seed[abort_channel] <= 1'b0;
        aborted[abort_channel] <= 1'b1;
      end
      if (pop_live) begin
        out_valid <= 1'b1;
      end else if (job_ready || (abort_valid && abort_channel == read_entry.packet.channel)) begin
        out_valid <= 1'b0;
      end
      queued_count <= queued_count + 7'(count_write) - 7'(count_down);
      waiting <= queued_count;
    end
  end

  assign job_valid = out_valid;
  assign job = read_entry;

  chp_fifo #(
      .Width(ChannelWidth),
      .Depth(OrderDepth)
  ) order (
      .clk(clk),
      .rst(rst),
      .push_valid(order_push_valid),
      .push_ready(order_push_ready),
      .push_data(order_push_data),
      .pop_valid(order_pop_valid),
      .pop_ready(order_pop_ready),
      .pop_data(order_pop_data),
      .count(order_count)
  );

  chp_ram_2p #(
      .Words(NumChannels),
      .Width(StoreWidth)
  ) store (
      .clk(clk),
      .write_enable(store_write),
      .write_address(StoreAddressWidth'(write_channel)),
      .write_data(write_entry),
      .read_enable(pop_live),
      .read_address(StoreAddressWidth'(order_pop_data)),
      .read_data(read_entry)
  );

endmodule
