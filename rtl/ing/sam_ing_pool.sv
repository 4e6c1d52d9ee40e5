// Block records of ingest

module sam_ing_pool
  import sam_pkg::*;
#(
    parameter int NUM_ENTRIES = 4,
    parameter int ENTRY_W = $clog2(NUM_ENTRIES)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // allocation at block open
    output logic                   free_any,
    output logic     [ENTRY_W-1:0] free_index,
    input  logic                   alloc_valid,
    input  logic     [ENTRY_W-1:0] alloc_index,
    input  blk_t                   alloc_block,
    input  logic                   alloc_store,
    input  slot_t                  alloc_slot,
    // row outcome
    input  logic                   mark_valid,
    input  logic     [ENTRY_W-1:0] mark_index,
    input  row_t                   mark_row,
    input  logic                   mark_arrived,
    input  logic                   mark_exact,
    // release after the close walk
    input  logic                   release_valid,
    input  logic     [ENTRY_W-1:0] release_index,
    // read by the close walk
    input  logic     [ENTRY_W-1:0] read_index,
    output row_map_t               read_arrived,
    output row_map_t               read_exact,
    output blk_t                   read_block,
    output slot_t                  read_slot,
    output logic                   read_store
);

  logic     [NUM_ENTRIES-1:0] busy;
  row_map_t                   arrived   [NUM_ENTRIES];
  row_map_t                   exact     [NUM_ENTRIES];
  blk_t                       block     [NUM_ENTRIES];
  slot_t                      entry_slot[NUM_ENTRIES];
  logic     [NUM_ENTRIES-1:0] store;

  // lowest free record
  always_comb begin
    free_any   = 1'b0;
    free_index = '0;
    for (int i = NUM_ENTRIES - 1; i >= 0; i--) begin
      if (!busy[i]) begin
        free_any   = 1'b1;
        free_index = ENTRY_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        if (alloc_valid && alloc_index == ENTRY_W'(i)) begin
          busy[i] <= 1'b1;
        end else if (release_valid && release_index == ENTRY_W'(i)) begin
          busy[i] <= 1'b0;
        end
      end
    end
  end

  // record contents
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      if (alloc_valid && alloc_index == ENTRY_W'(i)) begin
        arrived[i]    <= '0;
        exact[i]      <= '0;
        block[i]      <= alloc_block;
        entry_slot[i] <= alloc_slot;
        store[i]      <= alloc_store;
      end else if (mark_valid && mark_index == ENTRY_W'(i)) begin
        arrived[i][mark_row] <= mark_arrived;
        exact[i][mark_row]   <= mark_exact;
      end
    end
  end

  assign read_arrived = arrived[read_index];
  assign read_exact   = exact[read_index];
  assign read_block   = block[read_index];
  assign read_slot    = entry_slot[read_index];
  assign read_store   = store[read_index];

endmodule
