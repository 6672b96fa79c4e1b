// Snapshot formal harness

module chp_snapshot_formal
  import chp_pkg::*;
#(
    parameter int unsigned Samples = 20
) (
    input logic            clk,
    input logic            rst,
    input logic            tick,
    input rx_time_t        sample_index,
    input logic            decimated_valid,
    input sample_t         decimated_i,
    input sample_t         decimated_q,
    input logic            decimated_blank,
    input logic            acquire,
    input logic            capture,
    input logic            request,
    input logic     [13:0] address,
    input logic            start_ready,
    input logic            ready,
    input logic            done,
    input logic            error,
    input logic            csr_request,
    input logic            csr_write,
    input logic     [ 7:0] csr_address,
    input logic     [31:0] csr_write_data,
    input logic     [ 3:0] csr_write_strobe,
    input logic            soft_reset
);

  chp_sample_if samples ();
  chp_time_if time_bus ();
  chp_snapshot_if acq ();
  chp_export_if export_port ();
  chp_csr_if csr ();

  // Drive the memory's inputs freely
  assign samples.tick = tick;
  assign samples.i = '0;
  assign samples.q = '0;
  assign samples.decimated_valid = decimated_valid;
  assign samples.decimated_i[0] = decimated_i;
  assign samples.decimated_q[0] = decimated_q;
  assign samples.decimated_blank[0] = decimated_blank;
  assign time_bus.sample_index = sample_index;
  assign time_bus.epoch = 1'b0;
  assign time_bus.ms_tick = 1'b0;
  assign acq.acquire = acquire;
  assign acq.capture = capture;
  assign acq.request = request;
  assign acq.address = address;
  assign export_port.start_ready = start_ready;
  assign export_port.ready = ready;
  assign export_port.done = done;
  assign export_port.error = error;
  assign csr.request = csr_request;
  assign csr.write = csr_write;
  assign csr.address = csr_address;
  assign csr.write_data = csr_write_data;
  assign csr.write_strobe = csr_write_strobe;
  assign csr.soft_reset = soft_reset;

  chp_snapshot #(
      .NumAntennas(1),
      .Samples(Samples)
  ) dut (
      .clk(clk),
      .rst(rst),
      .samples(samples),
      .time_bus(time_bus),
      .acq(acq),
      .export_port(export_port),
      .csr(csr)
  );

endmodule
