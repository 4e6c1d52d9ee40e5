// Free slot offer

module sam_seq_offer
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  slot_state_e          state      [NUM_SLOTS],
    input  logic                 alloc,
    input  logic                 free_valid,
    input  slot_t                free_slot_ret,
    // retained slot
    input  logic                 keep_valid,
    input  slot_t                keep_slot,
    input  logic                 keep_owned,
    input  logic                 keep_start,
    input  logic                 combine_done,
    // offer
    output slot_t                free_slot,
    output logic                 any_hold,
    output logic                 any_take,
    output logic                 plain_free,
    output logic [          2:0] free_count,
    output logic                 all_free
);

  slot_t                 free_slot_q;

  logic  [NUM_SLOTS-1:0] free_now;
  logic  [NUM_SLOTS-1:0] free_hold;
  logic  [NUM_SLOTS-1:0] free_take;
  logic  [NUM_SLOTS-1:0] plain_hold;
  logic  [NUM_SLOTS-1:0] plain_take;
  logic  [NUM_SLOTS-1:0] kept;
  logic  [NUM_SLOTS-1:0] kept_out;
  logic  [NUM_SLOTS-1:0] spare_hold;
  logic  [NUM_SLOTS-1:0] spare_take;
  logic                  plain_hold_any;
  logic                  plain_take_any;
  slot_t                 plain_hold_pick;
  slot_t                 plain_take_pick;
  slot_t                 hold_pick;
  slot_t                 take_pick;

  // free slots, lowest first
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      kept[s] = keep_valid && (keep_slot == slot_t'(s));
      // The slot leaves the combine's hold in the cycle the pass ends, so that the offer of the
      // next cycle already includes it.
      kept_out[s] = kept[s] && ((keep_owned && !combine_done) || keep_start);
      free_now[s] = (state[s] == SLOT_FREE) && !(kept[s] && keep_owned);
    end
    free_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      free_count = free_count + 3'(free_now[s]);
    end
  end

  // Find the free slots of the next cycle without and with this cycle's alloc, from the current
  // states, so that the late alloc only selects between them. The retained slot is offered only
  // when no other slot is free, and never once a combine owns it.
  always_comb begin
    hold_pick = '0;
    take_pick = '0;
    plain_hold_pick = '0;
    plain_take_pick = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      free_hold[s] = ((state[s] == SLOT_FREE) ||
          ((state[s] == SLOT_HANDED) && free_valid && (free_slot_ret == slot_t'(s)))) &&
          !kept_out[s];
      free_take[s] = free_hold[s] && !((state[s] == SLOT_FREE) && (free_slot_q == slot_t'(s)));
      plain_hold[s] = free_hold[s] && !kept[s];
      plain_take[s] = free_take[s] && !kept[s];
      if (free_hold[s]) begin
        hold_pick = slot_t'(s);
      end
      if (free_take[s]) begin
        take_pick = slot_t'(s);
      end
      if (plain_hold[s]) begin
        plain_hold_pick = slot_t'(s);
      end
      if (plain_take[s]) begin
        plain_take_pick = slot_t'(s);
      end
    end
    plain_hold_any = |plain_hold;
    plain_take_any = |plain_take;
  end

  // Judge the combine's spare slot without and with this cycle's alloc, from the current states.
  // A block that opens in the cycle of the decision takes its slot first.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      spare_hold[s] = free_now[s] && !kept[s];
      spare_take[s] = spare_hold[s] && (free_slot_q != slot_t'(s));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_slot_q <= '0;
    end else if (alloc) begin
      free_slot_q <= plain_take_any ? plain_take_pick : take_pick;
    end else begin
      free_slot_q <= plain_hold_any ? plain_hold_pick : hold_pick;
    end
  end

  assign free_slot = free_slot_q;
  assign any_hold = |free_hold;
  assign any_take = |free_take;
  assign plain_free = alloc ? (|spare_take) : (|spare_hold);
  assign all_free = &free_now;

endmodule
