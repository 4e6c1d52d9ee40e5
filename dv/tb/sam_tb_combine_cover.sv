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
    input logic reread,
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
    input row_map_t   take,
    input row_map_t   missing,

    // end of the combine pass
    input row_map_t done_replaced,
    input row_map_t done_taken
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
  localparam int DECISION_NOT_REREAD = 3;
  localparam int DECISION_NO_SLOT = 4;
  localparam int DECISIONS = 5;

  // row outcome, source plus the rank of the chosen copy
  localparam int FROM_READ1 = 0;
  localparam int FROM_READ2 = 8;
  localparam int FROM_TIE = 16;
  localparam int STAGED_OVER_READ1 = 24;
  localparam int STAGED_TIE = 25;
  localparam int OUTCOMES = 26;

  covergroup cg_combine with function sample (int release_cause, bit sole, int ignored_cause,
                                              int decision_made, int row_outcome, int rank_read1, int rank_read2);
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
    sole_cause: coverpoint sole iff (release_cause != NONE) {bins alone = {1};}
    cause_alone: cross release_cause_point, sole_cause;
    ignored_while_owned: coverpoint ignored_cause {
      bins retain_release = {RELEASE_WRITE};
      bins mode_pending = {RELEASE_MODE};
    }
    decision: coverpoint decision_made {
      bins combined = {DECISION_COMBINED};
      bins refused_released = {DECISION_RELEASED};
      bins refused_unarmed = {DECISION_UNARMED};
      bins refused_not_reread = {DECISION_NOT_REREAD};
      bins refused_no_slot = {DECISION_NO_SLOT};
    }
    row: coverpoint row_outcome {
      bins read1_rank1 = {FROM_READ1 + 1};
      bins read1_rank2 = {FROM_READ1 + 2};
      bins read1_rank3 = {FROM_READ1 + 3};
      bins read1_rank4 = {FROM_READ1 + 4};
      bins read2_rank1 = {FROM_READ2 + 1};
      bins read2_rank2 = {FROM_READ2 + 2};
      bins read2_rank3 = {FROM_READ2 + 3};
      bins read2_rank4 = {FROM_READ2 + 4};
      bins tie_rank0 = {FROM_TIE + 0};
      bins tie_rank1 = {FROM_TIE + 1};
      bins tie_rank2 = {FROM_TIE + 2};
      bins tie_rank3 = {FROM_TIE + 3};
      bins tie_rank4 = {FROM_TIE + 4};
      bins read2_staged_over_read1 = {STAGED_OVER_READ1};
      bins tie_staged_rank4 = {STAGED_TIE};
    }
    // Every pair of ranks can occur, because each read ranks a row from its own arrival, mask and decode.
    read1_rank: coverpoint rank_read1 {
      bins rank0 = {0};
      bins rank1 = {1};
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    read2_rank: coverpoint rank_read2 {
      bins rank0 = {0};
      bins rank1 = {1};
      bins rank2 = {2};
      bins rank3 = {3};
      bins rank4 = {4};
    }
    ranks: cross read1_rank, read2_rank;
  endgroup

  cg_combine cover_combine = new();

  // hits for the test's figures
  int hits_release[RELEASES];
  int hits_alone[RELEASES];
  int hits_ignored[RELEASES];
  int hits_decision[DECISIONS];
  int hits_row[OUTCOMES];
  int hits_ranks[5][5];
  int maps;

  bit running = 1'b0;
  bit check_map = 1'b0;
  bit map_open = 1'b0;
  bit ignored_before[RELEASES];
  row_map_t expected_take;
  row_map_t expected_missing;
  int rank1_of[NUM_ROWS];
  int rank2_of[NUM_ROWS];

  // rank rule of the algorithm specification
  function automatic int rank_of(logic arrived, logic masked, logic exact, logic zero, logic decoded);
    if (!arrived) return 0;
    if (masked) return 1;
    if (exact && zero) return 4;
    if (zero && decoded) return 3;
    return 2;
  endfunction

  function automatic void hit_release(int cause, bit alone);
    cover_combine.sample(cause, alone, NONE, NONE, NONE, NONE, NONE);
    hits_release[cause]++;
    if (alone) hits_alone[cause]++;
  endfunction

  function automatic void hit_ignored(int cause);
    cover_combine.sample(NONE, 1'b0, cause, NONE, NONE, NONE, NONE);
    hits_ignored[cause]++;
  endfunction

  function automatic void hit_decision(int decision_made);
    cover_combine.sample(NONE, 1'b0, NONE, decision_made, NONE, NONE, NONE);
    hits_decision[decision_made]++;
  endfunction

  function automatic void hit_row(int outcome, int rank1, int rank2);
    cover_combine.sample(NONE, 1'b0, NONE, NONE, outcome, rank1, rank2);
    hits_row[outcome]++;
    hits_ranks[rank1][rank2]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Count a reset only after one has ended, because the registers start random.
      if (running && valid) hit_release(RELEASE_RESET, 1'b1);
      running = 1'b0;
      check_map = 1'b0;
      map_open = 1'b0;
      foreach (ignored_before[i]) ignored_before[i] = 1'b0;
    end else begin
      bit opened;
      bit term[RELEASES];
      int causes;
      running = 1'b1;
      opened = alloc || drop;

      // cause terms of the release table in this cycle
      foreach (term[i]) term[i] = 1'b0;
      term[RELEASE_CLEAN] = cause_clean;
      term[RELEASE_WRITE] = retain_release;
      term[RELEASE_MODE] = mode_pending;
      term[RELEASE_TAKEN] = cause_take;
      term[RELEASE_FLUSH] = opened && !armed && flushed;
      term[RELEASE_REPOSITION] = opened && !armed && open_jump;
      term[RELEASE_AHEAD] = armed && !seen && ((alloc && above_alloc) || (drop && above_drop));
      causes = 0;
      foreach (term[i]) causes += int'(term[i]);

      // Sample the release pulse with every cause behind it
      if (combine_done && valid && owned) hit_release(RELEASE_COMBINE, 1'b1);
      if (released) begin
        foreach (term[i]) if (term[i]) hit_release(i, causes == 1);
        a_release_cause :
        assert (causes > 0)
        else sam_check_pkg::fail($sformatf("retained block %0d released with no cause term binned", block));
      end

      // Causes met while the combine owns the copy, once as each arrives
      foreach (term[i]) begin
        bit ignored;
        ignored = valid && owned && term[i];
        if (ignored && !ignored_before[i]) hit_ignored(i);
        ignored_before[i] = ignored;
      end

      // Classify the decision by the copy it meets, then by the re-read mark and the slot
      if (decide) begin
        bit outcome[DECISIONS];
        outcome[DECISION_COMBINED] = combine;
        outcome[DECISION_RELEASED] = !kept_after;
        outcome[DECISION_UNARMED] = kept_after && !armed;
        outcome[DECISION_NOT_REREAD] = kept_after && armed && !reread;
        outcome[DECISION_NO_SLOT] = kept_after && armed && reread && !plain_free;
        foreach (outcome[i]) if (outcome[i]) hit_decision(i);
        a_decision_one :
        assert (int'(outcome[0]) + int'(outcome[1]) + int'(outcome[2]) + int'(outcome[3]) + int'(outcome[4]) == 1)
        else sam_check_pkg::fail($sformatf(
            "combine decision of block %0d: combine %0d, kept %0d, armed %0d, marked %0d, slot free %0d",
            reread_block, combine, kept_after, armed, reread, plain_free));
      end

      // A re-read is marked only against a kept, armed copy, and every release or new copy clears it.
      a_mark_copy :
      assert (!reread || !decide || (valid && armed))
      else sam_check_pkg::fail($sformatf("re-read of block %0d still marked with no armed copy", reread_block));

      a_combine_number :
      assert (!combine || block == reread_block)
      else sam_check_pkg::fail($sformatf("re-read of block %0d combined with the copy of block %0d",
                                         reread_block, block));

      // Check the map one cycle after the start, where the source map has registered it.
      if (check_map) begin
        a_take_rule :
        assert (take == expected_take)
        else sam_check_pkg::fail($sformatf("source map takes %064h from the retained copy, rank rule %064h",
                                           take, expected_take));
        a_missing_rule :
        assert (missing == expected_missing)
        else sam_check_pkg::fail($sformatf("source map leaves %064h missing, rank rule %064h",
                                           missing, expected_missing));
        check_map = 1'b0;
      end

      // Rank both copies of every row at the map start
      if (map_start) begin
        maps++;
        for (int r = 0; r < NUM_ROWS; r++) begin
          rank1_of[r] = rank_of(arrived1[r], mask1[r%NUM_TRACKS], exact1[r], zero1[r], decoded1);
          rank2_of[r] = rank_of(!missing2[r], mask2[r%NUM_TRACKS], exact2[r], !fail2[r], h2 != '0);
          expected_take[r] = rank1_of[r] > rank2_of[r] && rank1_of[r] >= 2;
          expected_missing[r] = rank1_of[r] <= 1 && rank2_of[r] <= 1;
        end
        hub.combine_missing[int'(block)] = expected_missing;
        check_map = 1'b1;
        map_open = 1'b1;
      end

      // Bin every row at the end of the combine pass, where a staged row of the re-read ranks 4.
      if (combine_done && map_open) begin
        row_map_t want_taken;
        for (int r = 0; r < NUM_ROWS; r++) begin
          int rank1;
          int rank2;
          rank1 = rank1_of[r];
          rank2 = rank2_of[r];
          want_taken[r] = !done_replaced[r] && rank1 > rank2 && rank1 >= 2;
          if (done_replaced[r]) begin
            if (rank1 == 4) hit_row(STAGED_TIE, rank1, 4);
            else if (rank1 > rank2) hit_row(STAGED_OVER_READ1, rank1, 4);
            else hit_row(FROM_READ2 + 4, rank1, 4);
          end else if (rank1 > rank2) hit_row(FROM_READ1 + rank1, rank1, rank2);
          else if (rank1 < rank2) hit_row(FROM_READ2 + rank2, rank1, rank2);
          else hit_row(FROM_TIE + rank2, rank1, rank2);
        end
        a_taken_rule :
        assert (done_taken == want_taken)
        else sam_check_pkg::fail($sformatf("combine pass takes %064h from the retained copy, rank rule %064h",
                                           done_taken, want_taken));
        map_open = 1'b0;
      end
    end
  end

  // Print the hits once the test has ended, since both environments end with $finish.
  final begin
    string text;
    text = "releases by combine/clean/RETAIN_RELEASE/mode/slot taken/flush/reposition/armed ahead/reset";
    foreach (hits_release[i]) text = {text, $sformatf("%s%0d", i == 0 ? " " : "/", hits_release[i])};
    text = {text, ", of them alone"};
    foreach (hits_alone[i]) text = {text, $sformatf("%s%0d", i == 0 ? " " : "/", hits_alone[i])};
    text = {text, ", ignored while owned by clean/RETAIN_RELEASE/mode/slot taken/flush/reposition/armed ahead"};
    for (int k = RELEASE_CLEAN; k <= RELEASE_AHEAD; k++)
      text = {text, $sformatf("%s%0d", k == RELEASE_CLEAN ? " " : "/", hits_ignored[k])};
    text = {text, ", decisions combined/released/unarmed/not re-read/no slot"};
    foreach (hits_decision[i]) text = {text, $sformatf("%s%0d", i == 0 ? " " : "/", hits_decision[i])};
    text = {text, $sformatf(", %0d source maps, rows from read 1 at rank 1 to 4", maps)};
    for (int k = 1; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 1 ? " " : "/", hits_row[FROM_READ1+k])};
    text = {text, ", from read 2 at rank 1 to 4"};
    for (int k = 1; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 1 ? " " : "/", hits_row[FROM_READ2+k])};
    text = {text, ", tied at rank 0 to 4"};
    for (int k = 0; k <= 4; k++) text = {text, $sformatf("%s%0d", k == 0 ? " " : "/", hits_row[FROM_TIE+k])};
    text = {text, $sformatf(", staged over read 1 %0d, staged tie at rank 4 %0d", hits_row[STAGED_OVER_READ1],
                            hits_row[STAGED_TIE])};
    text = {text, ", rank pairs of read 1 by read 2"};
    foreach (hits_ranks[i]) begin
      text = {text, $sformatf(" %0d:%0d", i, hits_ranks[i][0])};
      for (int k = 1; k <= 4; k++) text = {text, $sformatf("/%0d", hits_ranks[i][k])};
    end
    sam_report::figure({"retention and combine cover points: ", text});
  end
endmodule
