// Column flag map assertions

module sam_csyn_flagmap_checker
  import sam_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rd_valid,
    input logic                          rd_ready,
    input logic                          busy,
    input logic                          rsp_valid,
    input logic                          arrival_valid,
    input logic                          arrival_missing,
    input slice_t                        arrival_slice,
    input flag_word_t                    rsp_flags,
    input logic                          slice_end,
    input logic                          drain_active,
    input logic                          drain_last,
    input logic                          start,
    input logic                          resume,
    input logic                          pause,
    input logic                          quiet,
    input logic                          going,
    input logic       [RFLAG_RD_LAT-1:0] tag_valid
);

  // a response comes exactly for each read taken
  a_response :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == (arrival_valid &&
      !arrival_missing));

  // the word of the last slice holds nothing past column 174
  a_last_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && arrival_slice == slice_t'(NUM_SLICES - 1) |->
      rsp_flags[FLAG_WORD_W-1:LAST_BEAT_BYTES] == '0);

  // no read goes out while ingest still writes the slot's table
  a_busy_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !rd_valid);

  // a slice never reaches the shadow before the previous one is written
  a_shadow_free :
  assert property (@(posedge clk) disable iff (!rst_n) slice_end |-> !drain_active || drain_last);

  // A pass starts with nothing in flight. A first pass in a yield starts where the re-pass
  // stopped at a slice boundary, and the re-pass resumes after it.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      (!going || pause) && tag_valid == '0 && !drain_active);

  // A hand-over in a yield leaves the maps paused where the re-pass stopped.
  a_resume_idle :
  assert property (@(posedge clk) disable iff (!rst_n) resume |->
      (!going || pause) && quiet && !start);

endmodule

bind sam_csyn_flagmap sam_csyn_flagmap_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .busy(busy),
    .rsp_valid(rsp_valid),
    .arrival_valid(arrival_valid),
    .arrival_missing(arrival.missing),
    .arrival_slice(arrival.slice),
    .rsp_flags(rsp_flags),
    .slice_end(slice_end),
    .drain_active(drain_active),
    .drain_last(drain_last),
    .start(start),
    .resume(resume),
    .pause(pause),
    .quiet(quiet),
    .going(going),
    .tag_valid(tag_valid)
);
