// Byte-flag state assertions

module sam_seq_flags_checker
  import sam_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input flag_limit_t limit,
    input logic        erase_off,
    input logic        flags_en,
    input flag_limit_t flag_limit,
    input col_map_t    dropped,
    input drop_count_t drop_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // sample the limit at decode start, and enable flags by the rule
  a_sample_limit :
  assert property (start |=> flag_limit == $past(limit));
  a_sample_enable :
  assert property (start |=> flags_en == $past((limit != '0) && !erase_off));

  // context static between decode starts
  a_static :
  assert property (!start |=> $stable(flags_en) && $stable(flag_limit));

  // the count is the number of columns in the map
  a_count :
  assert property (drop_count == DROP_COUNT_W'($countones(dropped)));

  // a decode starts with no dropped column
  a_clear :
  assert property (start |=> dropped == '0);

  // nothing is dropped while flags are off
  a_off :
  assert property (!flags_en && !start |=> $stable(dropped));

endmodule

bind sam_seq_flags sam_seq_flags_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .limit(limit),
    .erase_off(erase_off),
    .flags_en(flags_en_q),
    .flag_limit(limit_q),
    .dropped(dropped_q),
    .drop_count(drop_count_q)
);
