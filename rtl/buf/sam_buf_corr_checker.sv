// Buffer correction engine assertions

module sam_buf_corr_checker
  import sam_pkg::*;
(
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
    input logic        op_valid
);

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

bind sam_buf_corr sam_buf_corr_checker u_checker (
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
    .op_valid(op_valid)
);
