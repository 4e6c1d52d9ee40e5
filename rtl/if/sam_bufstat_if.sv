// Buffer correction state for the sequencer

interface sam_bufstat_if;
  logic corr_idle;

  modport buffer(output corr_idle);
  modport sink(input corr_idle);
endinterface
