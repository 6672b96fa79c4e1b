// Anchor and generator watch

module chp_seq_watch
  import chp_pkg::*;
  import chp_seq_pkg::*;
#(
    parameter int unsigned NumChannels = 48
) (
    input logic clk,
    input logic rst,

    // Watched buses
    chp_stream_if.monitor dumps,
    chp_rate_if.sink      rates,
    chp_cfg_if.monitor    cfg,

    // Channels whose anchor may be recorded, and a channel whose anchor is forgotten
    input logic     [NumChannels-1:0] anchor_enable,
    input logic                       anchor_forget,
    input channel_t                   anchor_forget_channel,

    // Anchor reads of the sample time, the carrier word or the last switch
    input  logic                       anchor_read,
    input  channel_t                   anchor_channel,
    input  logic     [            1:0] anchor_select,
    output logic     [           63:0] anchor_data,
    output logic     [NumChannels-1:0] anchor_valid,

    // Last switch of each channel, kept beside its anchor
    input logic            switch_write,
    input channel_t        switch_channel,
    input logic     [15:0] switch_value,

    // Generator reads, refused in a cycle that writes the same word
    input  logic                          generator_read,
    input  channel_t                      generator_channel,
    input  logic     [               2:0] generator_word,
    output logic                          generator_read_ok,
    output logic     [GeneratorWidth-1:0] generator_data,
    output logic     [   NumChannels-1:0] generator_valid
);

  localparam int unsigned AnchorWords = 4 * 64;
  localparam int unsigned GeneratorRamWords = 8 * 64;

  // Pending anchor writes
  logic time_pending;
  channel_t time_channel;
  rx_time_t time_value;
  logic freq_pending;
  channel_t freq_channel;
  logic [31:0] freq_value;
  logic [NumChannels-1:0] time_valid;
  logic [NumChannels-1:0] freq_valid;

  logic dump_seen;
  logic rate_seen;
  logic time_blocked;
  logic freq_blocked;
  logic write_time;
  logic write_freq;
  logic anchor_write;
  logic [7:0] anchor_write_address;
  logic [63:0] anchor_write_data;

  channel_t dump_channel;
  rx_time_t dump_time;
  assign dump_channel = dumps.payload.channel;
  assign dump_time = dumps.payload.sample_time;

  assign dump_seen = dumps.valid && dumps.ready && 32'(dump_channel) < NumChannels
      && anchor_enable[dump_channel];
  assign rate_seen = rates.valid && 32'(rates.write.channel) < NumChannels
      && anchor_enable[rates.write.channel];

  // Step aside for a read of the same word, which the dual-port macros leave undefined
  assign time_blocked = anchor_read && anchor_select == AnchorTime
      && anchor_channel == time_channel;
  assign freq_blocked = anchor_read && anchor_select == AnchorFreq
      && anchor_channel == freq_channel;

  // Write a switch at once, and an anchor part when the port is free
  assign write_time = time_pending && !time_blocked && !switch_write;
  assign write_freq = freq_pending && !freq_blocked && !write_time && !switch_write;
  assign anchor_write = switch_write || write_time || write_freq;

  always_comb begin
    if (switch_write) begin
      anchor_write_address = {switch_channel, AnchorSwitch};
      anchor_write_data = 64'(switch_value);
    end else if (write_time) begin
      anchor_write_address = {time_channel, AnchorTime};
      anchor_write_data = time_value;
    end else begin
      anchor_write_address = {freq_channel, AnchorFreq};
      anchor_write_data = 64'(freq_value);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      time_pending <= 1'b0;
      time_channel <= '0;
      time_value   <= '0;
      freq_pending <= 1'b0;
      freq_channel <= '0;
      freq_value   <= '0;
      time_valid   <= '0;
      freq_valid   <= '0;
    end else begin
      if (write_time) begin
        time_pending <= 1'b0;
        time_valid[time_channel] <= 1'b1;
      end
      if (write_freq) begin
        freq_pending <= 1'b0;
        freq_valid[freq_channel] <= 1'b1;
      end
      if (dump_seen) begin
        time_pending <= 1'b1;
        time_channel <= dump_channel;
        time_value   <= dump_time;
      end
      if (rate_seen) begin
        freq_pending <= 1'b1;
        freq_channel <= rates.write.channel;
        freq_value   <= rates.write.carrier_freq;
      end
      if (anchor_forget) begin
        time_valid[anchor_forget_channel] <= 1'b0;
        freq_valid[anchor_forget_channel] <= 1'b0;
        if (time_channel == anchor_forget_channel) time_pending <= 1'b0;
        if (freq_channel == anchor_forget_channel) freq_pending <= 1'b0;
      end
    end
  end

  chp_ram_2p #(
      .Words(AnchorWords),
      .Width(64)
  ) anchors (
      .clk(clk),
      .write_enable(anchor_write),
      .write_address(anchor_write_address),
      .write_data(anchor_write_data),
      .read_enable(anchor_read),
      .read_address({anchor_channel, anchor_select}),
      .read_data(anchor_data)
  );

  assign anchor_valid = time_valid & freq_valid;

  // Record generator words 0 to 6 of every configuration write
  logic generator_write;
  logic [8:0] generator_write_address;
  logic [GeneratorWidth-1:0] generator_write_data;
  logic [NumChannels-1:0] generator_seen;

  assign generator_write = cfg.valid && cfg.ready && cfg.access.op == CfgWrite
      && cfg.access.word <= PageCodeLengths && 32'(cfg.access.channel) < NumChannels;
  assign generator_write_address = {cfg.access.channel, cfg.access.word[2:0]};
  assign generator_write_data = cfg.access.word == PageCodeLengths
      ? {cfg.access.data[XaShortLsb+:LfsrWidth], cfg.access.data[CodeLengthLsb+:ChipIndexWidth]}
      : GeneratorWidth'(cfg.access.data[LfsrWidth-1:0]);
  assign generator_read_ok = !(generator_write
      && generator_write_address == {generator_channel, generator_word});

  always_ff @(posedge clk) begin
    if (rst) begin
      generator_seen <= '0;
    end else if (generator_write && cfg.access.word == PageCodeLengths) begin
      generator_seen[cfg.access.channel] <= 1'b1;
    end
  end

  assign generator_valid = generator_seen;

  chp_ram_2p #(
      .Words(GeneratorRamWords),
      .Width(GeneratorWidth)
  ) generators (
      .clk(clk),
      .write_enable(generator_write),
      .write_address(generator_write_address),
      .write_data(generator_write_data),
      .read_enable(generator_read && generator_read_ok),
      .read_address({generator_channel, generator_word}),
      .read_data(generator_data)
  );

endmodule
