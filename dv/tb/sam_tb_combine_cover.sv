// Retention and combine cover points

module sam_tb_combine_cover
  import sam_pkg::*;
  import sam_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // retained copy
    input logic valid,
    input logic armed,
    input logic owned,
    input logic seen,
    input logic flushed,
    input blk_t block,

    // release and its causes
    input logic released,
    input logic combine_done,
    input logic cause_take,
    input logic cause_clean,
    input logic retain_release,
    input logic mode_pending,
    input logic alloc,
    input logic drop,
    input logic above_alloc,
    input logic above_drop,
    input logic open_jump,

    // combine decision
    input logic decide,
    input logic combine,
    input logic kept_after,
    input logic plain_free,
    input blk_t reread_block,

    // source map
    input logic       map_start,
    input row_map_t   arrived1,
    input row_map_t   exact1,
    input row_map_t   zero1,
    input track_map_t mask1,
    input logic       decoded1,
    input row_map_t   missing2,
    input row_map_t   exact2,
    input row_map_t   fail2,
    input track_map_t mask2,
    input hcount_t    h2,
    input row_map_t   take
);
  localparam int NONE = -1;

  localparam int RELEASE_COMBINE = 0;
  localparam int RELEASE_CLEAN = 1;
  localparam int RELEASE_WRITE = 2;
  localparam int RELEASE_MODE = 3;
  localparam int RELEASE_TAKEN = 4;
  localparam int RELEASE_FLUSH = 5;
  localparam int RELEASE_REPOSITION = 6;
  localparam int RELEASE_AHEAD = 7;
  localparam int RELEASE_RESET = 8;
  localparam int RELEASES = 9;

  localparam int DECISION_COMBINED = 0;
  localparam int DECISION_RELEASED = 1;
  localparam int DECISION_UNARMED = 2;
  localparam int DECISION_NO_SLOT = 3;
  localparam int DECISIONS = 4;

  // row outcome, source plus the rank of the chosen copy
  localparam int FROM_READ1 = 0;
  localparam int FROM_READ2 = 8;
  localparam int FROM_TIE = 16;

  covergroup cg_combine with function sample (int release_cause, int decision_made, int row_outcome);
    release_cause_point: coverpoint release_cause {
      bins combine = {RELEASE_COMBINE};
      bins reread_clean = {RELEASE_CLEAN};
      bins retain_release = {RELEASE_WRITE};
      bins mode_pending = {RELEASE_MODE};
      bins slot_taken = {RELEASE_TAKEN};
      bins open_after_flush = {RELEASE_FLUSH};
      bins open_by_reposition = {RELEASE_REPOSITION};
      bins armed_block_ahead = {RELEASE_AHEAD};
      bins reset = {RELEASE_RESET};
    }
    decision: coverpoint decision_made {
      bins combined = {DECISION_COMBINED};
      bins refused_released = {DECISION_RELEASED};
      // A re-read is marked only while the copy is armed, and only a release disarms it, which
      // also drops the decision, so an unarmed refusal cannot be reached.
      ignore_bins refused_unarmed = {DECISION_UNARMED};
      bins refused_no_slot = {DECISION_NO_SLOT};
    }
    row: coverpoint row_outcome {
      bins read1_rank2 = {FROM_READ1 + 2};
      bins read1_rank3 = {FROM_READ1 + 3};
      bins read1_rank4 = {FROM_READ1 + 4};
      bins read2_rank0 = {FROM_READ2 + 0};
      bins read2_rank1 = {FROM_READ2 + 1};
      bins read2_rank2 = {FROM_READ2 + 2};
      bins read2_rank3 = {FROM_READ2 + 3};
      bins read2_rank4 = {FROM_READ2 + 4};
      bins tie_rank0 = {FROM_TIE + 0};
      bins tie_rank1 = {FROM_TIE + 1};
      bins tie_rank2 = {FROM_TIE + 2};
      bins tie_rank3 = {FROM_TIE + 3};
      bins tie_rank4 = {FROM_TIE + 4};
    }
  endgroup

  cg_combine cover_combine = new();

  // hits for the test's figures
  int hits_release[RELEASES];
  int hits_decision[DECISIONS];
  int hits_row[24];
  int maps;

  bit running = 1'b0;
  bit check_take = 1'b0;
  row_map_t expected_take;

  // rank rule of the algorithm specification
  function automatic int rank_of(logic arrived, logic masked, logic exact, logic zero, logic decoded);
    if (!arrived) return 0;
    if (masked) return 1;
    if (exact && zero) return 4;
    if (zero && decoded) return 3;
    return 2;
  endfunction

  function automatic void hit_release(int cause);
    cover_combine.sample(cause, NONE, NONE);
    hits_release[cause]++;
  endfunction

  function automatic void hit_decision(int decision_made);
    cover_combine.sample(NONE, decision_made, NONE);
    hits_decision[decision_made]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Count a reset only after one has ended, because the registers start random.
      if (running && valid) hit_release(RELEASE_RESET);
      running = 1'b0;
      check_take = 1'b0;
    end else begin
      bit opened;
      int causes;
      running = 1'b1;
      opened = alloc || drop;

      // Sample the release pulse with every cause behind it
      if (combine_done && valid && owned) hit_release(RELEASE_COMBINE);
      if (released) begin
        causes = 0;
        if (cause_clean) begin
          hit_release(RELEASE_CLEAN);
          causes++;
        end
        if (retain_release) begin
          hit_release(RELEASE_WRITE);
          causes++;
        end
        if (mode_pending) begin
          hit_release(RELEASE_MODE);
          causes++;
        end
        if (cause_take) begin
          hit_release(RELEASE_TAKEN);
          causes++;
        end
        if (opened && !armed && flushed) begin
          hit_release(RELEASE_FLUSH);
          causes++;
        end
        if (opened && !armed && open_jump) begin
          hit_release(RELEASE_REPOSITION);
          causes++;
        end
        if (armed && !seen && ((alloc && above_alloc) || (drop && above_drop))) begin
          hit_release(RELEASE_AHEAD);
          causes++;
        end
        a_release_cause :
        assert (causes > 0)
        else $error("retained block %0d released with no cause of the release table", block);
      end

      // Classify the decision, a refusal by its first failing condition
      if (decide) begin
        if (combine) hit_decision(DECISION_COMBINED);
        else if (!kept_after) hit_decision(DECISION_RELEASED);
        else if (!armed) hit_decision(DECISION_UNARMED);
        else if (!plain_free) hit_decision(DECISION_NO_SLOT);
      end
      a_combine_number :
      assert (!combine || block == reread_block)
      else $error("re-read of block %0d combined with the copy of block %0d", reread_block, block);

      // Check the take map one cycle after the start, where the source map has registered it.
      if (check_take) begin
        a_take_rule :
        assert (take == expected_take)
        else $error("source map takes %064h from the retained copy, rank rule %064h", take, expected_take);
        check_take = 1'b0;
      end

      // Rank both copies of every row at the map start
      if (map_start) begin
        maps++;
        for (int r = 0; r < NUM_ROWS; r++) begin
          int rank1;
          int rank2;
          int outcome;
          rank1 = rank_of(arrived1[r], mask1[r%NUM_TRACKS], exact1[r], zero1[r], decoded1);
          rank2 = rank_of(!missing2[r], mask2[r%NUM_TRACKS], exact2[r], !fail2[r], h2 != '0);
          expected_take[r] = rank1 > rank2 && rank1 >= 2;
          if (expected_take[r]) outcome = FROM_READ1 + rank1;
          else if (rank1 == rank2) outcome = FROM_TIE + rank2;
          else outcome = FROM_READ2 + rank2;
          cover_combine.sample(NONE, NONE, outcome);
          hits_row[outcome]++;
        end
        check_take = 1'b1;
      end
    end
  end

  // Print the hits once the test has ended, since both environments end with $finish.
  final begin
    string text;
    text = "releases by combine/clean/RETAIN_RELEASE/mode/slot taken/flush/reposition/armed ahead/reset";
    foreach (hits_release[i]) text = {text, $sformatf("%s%0d", i == 0 ? " " : "/", hits_release[i])};
    text = {text, ", decisions combined/released/unarmed/no slot"};
    foreach (hits_decision[i]) text = {text, $sformatf("%s%0d", i == 0 ? " " : "/", hits_decision[i])};
    text = {text, $sformatf(", %0d source maps, rows from read 1 at rank 2 to 4", maps)};
    for (int k = 2; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 2 ? " " : "/", hits_row[FROM_READ1+k])};
    text = {text, ", from read 2 at rank 0 to 4"};
    for (int k = 0; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 0 ? " " : "/", hits_row[FROM_READ2+k])};
    text = {text, ", tied at rank 0 to 4"};
    for (int k = 0; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 0 ? " " : "/", hits_row[FROM_TIE+k])};
    sam_report::figure({"retention and combine cover points: ", text});
  end
endmodule
