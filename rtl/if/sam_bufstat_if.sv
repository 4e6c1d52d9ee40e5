// Buffer correction state for the sequencer

interface sam_bufstat_if;
  import sam_pkg::*;

  logic [NUM_SLOTS-1:0] slot_idle;

  modport buffer(output slot_idle);
  modport sink(input slot_idle);
endinterface
