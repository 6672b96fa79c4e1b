// Record from one source to the DMA; records never stall their source

interface chp_record_if;
  import chp_pkg::*;

  logic valid;
  record_t record;
  // The DMA takes a record presented now. A source that waits for it holds valid and the record.
  logic ready;
  // The DMA's FIFO for this source was full and the record was dropped
  logic dropped;

  modport source(output valid, record, input ready, dropped);
  modport sink(input valid, record, output ready, dropped);
endinterface
