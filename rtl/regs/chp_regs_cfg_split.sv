// Configuration bus split

module chp_regs_cfg_split (
    input logic clk,
    input logic rst,

    chp_cfg_if.sink   bus,
    chp_cfg_if.source corr,
    chp_cfg_if.source idu,
    chp_cfg_if.source loop
);

  localparam int unsigned NumUnits = 3;

  logic [NumUnits-1:0] unit_ready;
  logic [NumUnits-1:0] unit_valid;
  logic [NumUnits-1:0] taken;
  logic [NumUnits-1:0] done;

  // Offer each access to every unit once, and hold it on the bus until the last unit has taken it.
  // A unit that was shown the access again would repeat it (the loop engine repeats its slot copy),
  // and two units stalling in step could then keep the bus from ever completing.
  assign unit_ready = {loop.ready, idu.ready, corr.ready};
  assign unit_valid = {NumUnits{bus.valid}} & ~taken;
  assign done = taken | unit_ready;
  assign bus.ready = &done;

  always_ff @(posedge clk) begin
    if (rst || (bus.valid && bus.ready)) begin
      taken <= '0;
    end else begin
      taken <= taken | (unit_valid & unit_ready);
    end
  end

  // Drive the units
  assign corr.valid  = unit_valid[0];
  assign idu.valid   = unit_valid[1];
  assign loop.valid  = unit_valid[2];

  assign corr.access = bus.access;
  assign idu.access  = bus.access;
  assign loop.access = bus.access;

endmodule
