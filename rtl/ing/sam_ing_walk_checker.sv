// Ingest report queue assertions

module sam_ing_walk_checker #(
    parameter int QUEUE_DEPTH = 8,
    parameter int COUNT_W = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_report,
    input logic               push_close_a,
    input logic               push_close_b,
    input logic               pop,
    input logic [COUNT_W-1:0] queue_count,
    input logic               start_walk,
    input logic               walk_busy,
    input logic               release_valid
);

  // the queue never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !pop |-> queue_count < COUNT_W'(QUEUE_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count != '0);

  // items carry work, second close only behind a first
  a_item_shape :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |->
      (push_report || push_close_a) && (!push_close_b || push_close_a));

  // a walk runs eight cycles and then releases its record
  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) start_walk |->
      ##1 walk_busy [* 7] ##0 release_valid);

  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) walk_busy |-> !start_walk);

endmodule

bind sam_ing_walk sam_ing_walk_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .COUNT_W(QW + 1)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_report(push_report),
    .push_close_a(push_close_a),
    .push_close_b(push_close_b),
    .pop(pop),
    .queue_count(queue_count),
    .start_walk(start_walk),
    .walk_busy(walk_busy),
    .release_valid(release_valid)
);
