// Dead-track detector assertions

module sam_dtd_checker
  import sam_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       row_valid,
    input track_t     row_track,
    input logic       miss_valid,
    input track_map_t miss_tracks,
    input track_map_t dead
);

  track_map_t hit;

  always_comb begin
    hit = miss_valid ? miss_tracks : '0;
    if (row_valid) begin
      hit[row_track] = 1'b1;
    end
  end

  // one report kind per cycle
  a_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(row_valid && miss_valid));

  // a state changes only at the end of a window, so right after a row of that track
  // The sampled rst_n of this edge and the last is compared, because the disable condition
  // is off at the edge that ends reset, and a one-cycle reset leaves an earlier sample.
  for (genvar t = 0; t < NUM_TRACKS; t++) begin : g_track
    a_change_on_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && $past(rst_n) && $changed(dead[t]) |-> $past(hit[t]));
  end

  // reset leaves every track live
  a_reset_live :
  assert property (@(posedge clk) $rose(rst_n) |-> dead == '0);

endmodule

bind sam_dtd sam_dtd_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(dtd.row_valid),
    .row_track(dtd.row_track),
    .miss_valid(dtd.miss_valid),
    .miss_tracks(dtd.miss_tracks),
    .dead(dtd.dead)
);
