// Close record register

module sam_seq_close
  import sam_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // ingest
    input  logic       in_valid,
    input  slot_t      in_slot,
    input  blk_t       in_block,
    input  row_map_t   in_arrived,
    input  row_map_t   in_exact,
    input  track_map_t in_mask,
    input  logic       in_erase_off,
    // slots, records and holds
    output logic       close_valid,
    output slot_t      close_slot,
    output blk_t       close_block,
    output row_map_t   close_arrived,
    output row_map_t   close_exact,
    output track_map_t close_mask,
    output logic       close_erase_off
);

  logic       valid_q;
  slot_t      slot_q;
  blk_t       block_q;
  row_map_t   arrived_q;
  row_map_t   exact_q;
  track_map_t mask_q;
  logic       erase_off_q;

  // Register the close, whose fields come late from ingest's walk queue and entry records. Every
  // sequencer unit sees the close from here, a cycle after ingest reports it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      slot_q <= '0;
      block_q <= '0;
      arrived_q <= '0;
      exact_q <= '0;
      mask_q <= '0;
      erase_off_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
      if (in_valid) begin
        slot_q <= in_slot;
        block_q <= in_block;
        arrived_q <= in_arrived;
        exact_q <= in_exact;
        mask_q <= in_mask;
        erase_off_q <= in_erase_off;
      end
    end
  end

  assign close_valid = valid_q;
  assign close_slot = slot_q;
  assign close_block = block_q;
  assign close_arrived = arrived_q;
  assign close_exact = exact_q;
  assign close_mask = mask_q;
  assign close_erase_off = erase_off_q;

endmodule
