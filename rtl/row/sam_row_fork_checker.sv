// Row fork assertions

module sam_row_fork_checker
  import sam_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       head_valid,
    input logic                       in_valid,
    input logic                       pop
);

  // the queue never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> count < $clog2(
      DEPTH + 1
  )'(DEPTH) || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // the head register is full whenever the queue holds an entry
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));

endmodule

bind sam_row_fork sam_row_fork_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .count(count),
    .head_valid(head_valid),
    .in_valid(in_valid),
    .pop(pop)
);
