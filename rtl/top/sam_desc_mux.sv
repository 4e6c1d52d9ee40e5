// Drain descriptor input shared by the read and write paths

module sam_desc_mux (
    input logic              select_write,
          sam_desc_if.sink   read_source,
          sam_desc_if.sink   write_source,
          sam_desc_if.source drain
);

  // descriptor of the selected source
  assign drain.valid              = select_write ? write_source.valid : read_source.valid;
  assign drain.is_drop            = select_write ? write_source.is_drop : read_source.is_drop;
  assign drain.slot               = select_write ? write_source.slot : read_source.slot;
  assign drain.desc               = select_write ? write_source.desc : read_source.desc;

  // hand-off and slot release go back to the selected source only
  assign read_source.ready        = !select_write && drain.ready;
  assign read_source.free_valid   = !select_write && drain.free_valid;
  assign read_source.free_slot    = drain.free_slot;
  assign write_source.ready       = select_write && drain.ready;
  assign write_source.free_valid  = select_write && drain.free_valid;
  assign write_source.free_slot   = drain.free_slot;

endmodule
