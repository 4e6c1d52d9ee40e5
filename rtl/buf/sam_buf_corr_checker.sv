// Buffer correction engine assertions

module sam_buf_corr_checker
  import sam_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int PENDING_W = 6
) (
    input logic        clk,
    input logic        rst_n,
    input logic        push,
    input logic        pop,
    input logic        full,
    input logic        head_valid,
    input logic        merge,
    input logic        read_valid,
    input logic        write_done,
    input logic  [1:0] write_valid,
    input logic  [1:0] match_write,
    input logic        match_read,
    input slot_t       op_slot,
    input logic        op_valid,
    input logic        push_fire,
    input slot_t       push_slot,
    input slot_t       head_slot,
    input slot_t       write_slot,
    input logic [$clog2(DEPTH):0] count,
    input logic [PENDING_W-1:0] pending [NUM_SLOTS],
    input logic [NUM_SLOTS-1:0] slot_busy
);

  logic [7:0] pending_total;
  logic [7:0] held_total;

  always_comb begin
    pending_total = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      pending_total = pending_total + 8'(pending[slot]);
    end
    held_total = 8'(count) + 8'(read_valid) + 8'(write_valid[0]) + 8'(write_valid[1]);
  end

  // the per-slot counts add up to the queue and the words in flight
  a_pending_total :
  assert property (@(posedge clk) disable iff (!rst_n) pending_total == held_total);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic [1:0] retire;
    assign retire = 2'(merge && head_slot == slot_t'(slot)) +
        2'(write_done && write_slot == slot_t'(slot));

    // a slot count never underflows and is busy exactly while nonzero
    a_pending_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, pending[slot]} + (PENDING_W + 1)'(push_fire && push_slot == slot_t'(slot)) >=
        (PENDING_W + 1)'(retire));

    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(pending[slot]) <= DEPTH + 3);

    a_busy_count :
    assert property (@(posedge clk) disable iff (!rst_n) slot_busy[slot] == (pending[slot] != '0));
  end

  // queue never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // write buffer fills in order and always has room for a capture
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid[1] |-> write_valid[0]);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> !write_valid[1] || write_done);

  // a word is in flight at most once, so a head hits one entry at most
  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({match_read, match_write}));

  a_op_slot :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_slot < slot_t'(NUM_SLOTS));

  // a merge never issues a macro read
  a_merge_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> !op_valid || write_valid[0]);

endmodule

bind sam_buf_corr sam_buf_corr_checker #(
    .DEPTH(DEPTH),
    .PENDING_W(PENDING_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .full(full),
    .head_valid(head_valid),
    .merge(merge),
    .read_valid(read_valid),
    .write_done(write_done),
    .write_valid(write_valid),
    .match_write(match_write),
    .match_read(match_read),
    .op_slot(op_slot),
    .op_valid(op_valid),
    .push_fire(push),
    .push_slot(push_slot),
    .head_slot(head.slot),
    .write_slot(write_entry[0].slot),
    .count(count),
    .pending(pending),
    .slot_busy(slot_busy)
);
