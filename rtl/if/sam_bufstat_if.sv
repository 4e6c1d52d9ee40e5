// Buffer correction state for the sequencer

interface sam_bufstat_if;
  import sam_pkg::*;

  logic                 corr_idle;
  logic [NUM_SLOTS-1:0] slot_idle;

  modport buffer(output corr_idle, output slot_idle);
  modport sink(input corr_idle, input slot_idle);
endinterface
