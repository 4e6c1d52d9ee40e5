// Retained read and combine assertions

module sam_seq_retain_checker
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    // ingest
    input logic                        alloc,
    input slot_t                       free_slot,
    input logic                        free_ok,
    // retained read
    input logic                        keep_valid,
    input slot_t                       keep_slot,
    input logic                        keep_owned,
    input logic                        keep_start,
    input logic                        released,
    input logic                        combine_done,
    input logic                        plain_free,
    input slot_state_e                 slot_state    [NUM_SLOTS],
    input logic        [NUM_SLOTS-1:0] await_decision,
    // decode end
    input logic                        dec_finish,
    input logic                        fin_failed,
    // syndrome pass
    input logic                        start_valid,
    input slot_t                       start_slot,
    input logic                        start_redo,
    input logic                        start_combine,
    input slot_t                       start_src_slot,
    // hand-off
    input logic                        desc_valid,
    input logic                        desc_ready,
    input logic                        desc_is_drop,
    input slot_t                       desc_slot,
    input desc_t                       desc_desc,
    input logic                        free_valid,
    input slot_t                       free_slot_ret
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  slot_state_e keep_state;
  logic        hand;
  logic        retain_hand;
  logic        alloc_kept;
  logic        spare_left;

  assign keep_state = slot_state[keep_slot];
  assign hand = desc_valid && desc_ready;
  assign retain_hand = hand && desc_desc[DB_RETAINED];
  assign alloc_kept = alloc && (free_slot == keep_slot);

  // find a free slot besides the retained one and the one this cycle's alloc takes
  always_comb begin
    spare_left = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if ((slot_state[s] == SLOT_FREE) && (keep_slot != slot_t'(s)) &&
          !(alloc && (free_slot == slot_t'(s)))) begin
        spare_left = 1'b1;
      end
    end
  end

  // Clocked forms of one expression, as the formal harness takes them

  // the retained slot holds no block of ingest, and is never allocated during a combine
  a_keep_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      !keep_valid || (keep_state == SLOT_FREE) || (keep_state == SLOT_HANDED));
  a_keep_owned_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !(keep_valid && keep_owned && alloc_kept));
  a_owned_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(keep_valid && keep_owned && free_ok && (free_slot == keep_slot)));

  // one release per retained block, and none but the combine while it owns the slot
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !((released || combine_done) && !keep_valid));
  a_release_one_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !(released && combine_done));
  a_owned_no_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(keep_owned && released));
  a_combine_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !(combine_done && !keep_owned));

  // at most one retained block: a new one only once the last is released
  a_one_retained :
  assert property (@(posedge clk) disable iff (!rst_n) !(retain_hand && keep_valid && !released));
  a_owned_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(keep_owned && !keep_valid));

  // only a failed block or one for re-read is retained, and a re-read waiting for its decision
  // is not handed
  a_retain_reread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(desc_valid && desc_desc[DB_RETAINED] &&
      (desc_is_drop || !(desc_desc[DB_FAILED] || desc_desc[DB_REREAD]))));
  a_await_not_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(desc_valid && !desc_is_drop && await_decision[desc_slot]));
  a_hand_ended :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hand && !desc_is_drop && (slot_state[desc_slot] != SLOT_END)));

  // a combine starts with a free slot left after a block that opens in the same cycle, and reads
  // another slot
  a_combine_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(keep_start && !plain_free));
  a_combine_spare :
  assert property (@(posedge clk) disable iff (!rst_n) !(keep_start && !spare_left));
  a_combine_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start_valid && start_combine && (!start_redo || (start_src_slot == start_slot) ||
        !keep_owned)));

  // Sequence forms

  // a combine owns the slot from its decision to its pass end
  a_owned_until_done :
  assert property (keep_start |=> keep_owned until_with combine_done);
  a_freed_after_combine :
  assert property (combine_done |=> !keep_valid);

  // a retained block keeps its slot until one of its releases
  a_kept_until_release :
  assert property (keep_valid && !released && !combine_done |=> keep_valid && $stable(keep_slot));

  // the slot of a retained descriptor is kept when the drain frees it
  a_kept_at_free :
  assert property (retain_hand |=> keep_valid && (keep_slot == $past(desc_slot)));
  a_free_kept :
  assert property (keep_valid && free_valid && (free_slot_ret == keep_slot) && !released |=>
      slot_state[$past(
      free_slot_ret
  )] == SLOT_FREE);

  // the outcome of a decode holds still in the cycle before its end, where the release takes it
  a_finish_stable :
  assert property (dec_finish |-> $stable(fin_failed));

  // A slot taken from the retained copy by ingest releases the copy in the same cycle. A
  // descriptor handed off in that cycle may be retained after the release, in another slot.
  a_take_releases :
  assert property (keep_valid && alloc_kept |-> released ##1 (!keep_valid || keep_slot != $past(keep_slot)));

endmodule
