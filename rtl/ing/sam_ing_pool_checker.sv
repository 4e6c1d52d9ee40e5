// Ingest block record assertions

module sam_ing_pool_checker #(
    parameter int NUM_ENTRIES = 4,
    parameter int ENTRY_W = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [NUM_ENTRIES-1:0] busy,
    input logic                   alloc_valid,
    input logic [    ENTRY_W-1:0] alloc_index,
    input logic                   mark_valid,
    input logic [    ENTRY_W-1:0] mark_index,
    input logic                   release_valid,
    input logic [    ENTRY_W-1:0] release_index
);

  // records are taken only when free, used and released only when taken
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !busy[alloc_index]);

  a_mark_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> busy[mark_index]);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> busy[release_index]);

endmodule

bind sam_ing_pool sam_ing_pool_checker #(
    .NUM_ENTRIES(NUM_ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .alloc_valid(alloc_valid),
    .alloc_index(alloc_index),
    .mark_valid(mark_valid),
    .mark_index(mark_index),
    .release_valid(release_valid),
    .release_index(release_index)
);
