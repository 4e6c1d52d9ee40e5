// Staged-row copy assertions

module sam_csyn_copy_checker
  import sam_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rd_valid,
    input logic                          rd_ready,
    input stage_idx_t                    rd_index,
    input slice_t                        rd_slice,
    input logic                          rsp_valid,
    input logic       [STAGE_RD_LAT-1:0] flight_valid,
    input logic                          push,
    input logic                          pop,
    input logic       [             2:0] fifo_count,
    input logic                          write_valid,
    input row_t                          write_row,
    input row_map_t                      exact,
    input logic                          done,
    input logic                          qualify,
    input logic                          queue_pop,
    input logic       [             2:0] queue_count,
    input logic                          flag_push,
    input logic                          flag_pop,
    input logic       [             2:0] flag_count,
    input logic                          flag_valid,
    input logic                          flag_ready,
    input row_t                          flag_row,
    input flag_idx_t                     flag_word
);

  localparam int FIFO_DEPTH = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int FLAG_DEPTH = 4;

  // staging reads hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=>
      rd_valid && $stable(
      {rd_index, rd_slice}
  ));

  a_read_slice :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_slice < slice_t'(NUM_SLICES));

  // every response was asked for and finds room
  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> flight_valid[STAGE_RD_LAT-1]);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_count < 3'(FIFO_DEPTH) || pop);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) qualify |->
      queue_count < 3'(QUEUE_DEPTH) || queue_pop);

  // a row exact at arrival is never overwritten
  a_keep_exact :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !exact[write_row]);

  // a flag word never overwrites one that the table has not taken
  a_flag_room :
  assert property (@(posedge clk) disable iff (!rst_n) flag_push |->
      flag_count < 3'(FLAG_DEPTH) || flag_pop);

  a_flag_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid && !flag_ready |=>
      flag_count != '0 && $stable(
      {flag_row, flag_word}
  ));

  a_flag_word :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |->
      flag_word < flag_idx_t'(FLAG_WORDS));

  a_flag_exact :
  assert property (@(posedge clk) disable iff (!rst_n) flag_valid |-> !exact[flag_row]);

  // the copy ends with nothing in flight
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) done |->
      fifo_count == '0 && flight_valid == '0 && queue_count == '0 && flag_count == '0);

endmodule

bind sam_csyn_copy sam_csyn_copy_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(stage.rd_valid),
    .rd_ready(stage.rd_ready),
    .rd_index(stage.rd_index),
    .rd_slice(stage.rd_slice),
    .rsp_valid(stage.rsp_valid),
    .flight_valid(flight_valid),
    .push(push),
    .pop(pop),
    .fifo_count(fifo_count),
    .write_valid(write_valid),
    .write_row(write_row),
    .exact(exact),
    .done(done),
    .qualify(qualify),
    .queue_pop(queue_pop),
    .queue_count(queue_count),
    .flag_push(flag_push),
    .flag_pop(flag_pop),
    .flag_count(flag_count),
    .flag_valid(flag_valid),
    .flag_ready(flag_ready),
    .flag_row(flag_row),
    .flag_word(flag_word)
);
