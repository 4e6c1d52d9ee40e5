// Column syndrome update assertions

module sam_csyn_upd_checker
  import sam_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  head_valid,
    input logic  merge,
    input logic  read_valid,
    input logic  write_valid,
    input logic  match_write,
    input logic  match_read,
    input logic  op_valid,
    input logic  bank_busy  [NUM_BANKS],
    input logic  in_valid,
    input logic  in_ready,
    input bank_t read_bank,
    input bank_t write_bank,
    input logic  read_busy  [NUM_BANKS],
    input logic  write_busy [NUM_BANKS]
);

  logic busy;

  always_comb begin
    busy = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) busy |= bank_busy[b];
  end

  // a column is in the read-modify-write at most once
  a_single_match :
  assert property (@(posedge clk) disable iff (!rst_n) !(match_read && match_write));

  // a merge never issues a macro read
  a_merge_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) merge |-> !op_valid || write_valid);

  // a capture always finds the pending write retiring
  a_write_retires :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> op_valid);

  // an accepted update keeps busy high until it is written
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |=> busy);

  a_busy_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid || read_valid |-> busy);

  // the busy flops of the read and write stages follow their entries
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stage_busy
    a_read_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_busy[b] == (read_valid && read_bank == bank_t'(b)));

    a_write_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_busy[b] == (write_valid && write_bank == bank_t'(b)));
  end

endmodule

bind sam_csyn_upd sam_csyn_upd_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .merge(merge),
    .read_valid(read_valid),
    .write_valid(write_valid),
    .match_write(match_write),
    .match_read(match_read),
    .op_valid(op_valid),
    .bank_busy(bank_busy),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .read_bank(read_entry.bank),
    .write_bank(write_entry.bank),
    .read_busy(read_busy),
    .write_busy(write_busy)
);
