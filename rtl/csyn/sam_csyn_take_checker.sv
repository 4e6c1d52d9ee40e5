// Taken-row write assertions

module sam_csyn_take_checker
  import sam_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic             done,
    input logic             word_issue,
    input logic             word_room,
    input logic             word_valid,
    input logic             word_pop,
    input logic       [3:0] word_count,
    input logic       [3:0] word_flight,
    input logic             flag_issue,
    input logic             flag_room,
    input logic             flag_valid,
    input logic             flag_pop,
    input logic       [3:0] flag_count,
    input logic       [3:0] flag_flight,
    input logic             cmb_valid,
    input slot_t            cmb_slot,
    input slice_t           cmb_slice,
    input row_t             cmb_row,
    input word_t            cmb_wdata,
    input logic             write_valid,
    input row_t             write_row,
    input flag_idx_t        write_word,
    input flag_word_t       write_flags
);

  localparam int WORD_DEPTH = 8;
  localparam int FLAG_DEPTH = 8;

  // a read or flag copy goes out only with a place kept for its word
  a_word_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) word_issue |-> word_room);

  a_flag_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) flag_issue |-> flag_room);

  // queued and reserved words together fit the queue
  a_word_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(word_count) + 32'(word_flight) <= WORD_DEPTH);

  a_flag_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(flag_count) + 32'(flag_flight) <= FLAG_DEPTH);

  // every arrival was reserved
  a_word_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> word_flight != '0);

  a_flag_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |-> flag_flight != '0);

  // a push never lands on a full queue, and a pop never on an empty one
  a_word_push :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> 32'(word_count) < WORD_DEPTH);

  a_flag_push :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |-> 32'(flag_count) < FLAG_DEPTH);

  a_word_pop :
  assert property (@(posedge clk) disable iff (!rst_n) word_pop |-> word_count != '0);

  a_flag_pop :
  assert property (@(posedge clk) disable iff (!rst_n) flag_pop |-> flag_count != '0);

  // The ports allow a waiting write to be withdrawn on a clash, so only the payload of the head
  // is held until it is written.
  a_word_hold :
  assert property (@(posedge clk) disable iff (!rst_n) word_count != '0 && !word_pop |=> $stable(
      {cmb_slot, cmb_slice, cmb_row, cmb_wdata}
  ));

  a_flag_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flag_count != '0 && !flag_pop |=> $stable(
      {write_row, write_word, write_flags}
  ));

  // a pass starts and ends with both queues empty and nothing in flight
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      word_count == '0 && word_flight == '0 && flag_count == '0 && flag_flight == '0);

  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) done |->
      word_count == '0 && word_flight == '0 && flag_count == '0 && flag_flight == '0);

  // no write in reset, from the first edge on
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !cmb_valid && !write_valid);

endmodule

bind sam_csyn_pass sam_csyn_take_checker u_take_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(fresh_fire || launch),
    .done(done),
    .word_issue(u_take.word_issue),
    .word_room(word_room),
    .word_valid(u_take.word_valid),
    .word_pop(u_take.word_pop),
    .word_count(u_take.word_count),
    .word_flight(u_take.word_flight),
    .flag_issue(u_take.flag_issue),
    .flag_room(flag_room),
    .flag_valid(u_take.flag_valid),
    .flag_pop(u_take.flag_pop),
    .flag_count(u_take.flag_count),
    .flag_flight(u_take.flag_flight),
    .cmb_valid(cmb_port.req_valid),
    .cmb_slot(cmb_port.req_slot),
    .cmb_slice(cmb_port.req_slice),
    .cmb_row(cmb_port.req_row),
    .cmb_wdata(cmb_port.req_wdata),
    .write_valid(take_write),
    .write_row(take_row),
    .write_word(take_word),
    .write_flags(take_flags)
);
