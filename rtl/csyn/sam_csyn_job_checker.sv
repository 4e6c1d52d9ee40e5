// Column job path assertions

module sam_csyn_job_checker
  import sam_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic [$clog2(DEPTH):0] count,
    input logic                   request_fire,
    input logic                   head_valid
);

  // every request taken gives exactly one entry, a cycle later
  a_entry_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) push == $past(request_fire));

  // the FIFO never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < ($clog2(
      DEPTH
  ) + 1)'(DEPTH) || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // the head register is full whenever the FIFO holds an entry
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));

endmodule

bind sam_csyn_job sam_csyn_job_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .count(count),
    .request_fire(request_fire),
    .head_valid(head_valid)
);
