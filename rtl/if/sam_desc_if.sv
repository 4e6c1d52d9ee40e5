// Decoded block hand-off to the drain, and slot release

interface sam_desc_if;
  import sam_pkg::*;

  logic  valid;
  logic  ready;
  logic  is_drop;
  slot_t slot;
  desc_t desc;
  logic  free_valid;
  slot_t free_slot;

  modport source(output valid, output is_drop, output slot, output desc, input ready, input free_valid, input free_slot);
  modport sink(input valid, input is_drop, input slot, input desc, output ready, output free_valid, output free_slot);
endinterface
