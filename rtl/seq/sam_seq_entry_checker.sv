// Decode entry order and context binding

module sam_seq_entry_checker
  import sam_pkg::*;
  import sam_seq_pkg::*;
#(
    parameter bit IMMEDIATE = 1'b0,
    parameter bit OFFER     = 1'b1,
    parameter bit BINDING   = 1'b1,
    parameter int PTR_W     = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  two_contexts,
    // offer
    input logic                  dec_avail,
    input slot_t                 dec_slot,
    input logic                  dec_redo,
    // contexts
    input logic                  take        [  NUM_CTX],
    input logic                  ctx_busy    [  NUM_CTX],
    // slots and block order
    input slot_state_e           slot_state  [NUM_SLOTS],
    input logic        [PTR_W:0] slot_pos    [NUM_SLOTS],
    input logic        [PTR_W:0] head
);

  typedef logic [PTR_W:0] ptr_t;

  ptr_t offset      [NUM_SLOTS];
  ptr_t dec_offset;
  logic dec_started;
  logic dec_rewait;
  logic any_rewait;
  logic took_q      [  NUM_CTX];
  logic take_any;
  logic room;

  // places in the order queue, counted from the drain head
  always_comb begin
    dec_offset  = '0;
    dec_started = 1'b0;
    dec_rewait  = 1'b0;
    any_rewait  = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      offset[s] = slot_pos[s] - head;
      if (slot_state[s] == SLOT_REWAIT) begin
        any_rewait = 1'b1;
      end
      if (dec_slot == slot_t'(s)) begin
        dec_offset  = offset[s];
        dec_started = (slot_state[s] == SLOT_PASS) || (slot_state[s] == SLOT_WAIT);
        dec_rewait  = (slot_state[s] == SLOT_REWAIT);
      end
    end
  end

  // A re-decode whose re-pass has ended is offered first. Otherwise the offered block has
  // started its first pass, and no block that opened before it still waits for its first
  // decode.
  logic ok_offer_redo;
  logic ok_offer_started;
  logic ok_offer_oldest;

  always_comb begin
    ok_offer_redo = !any_rewait || (dec_avail && dec_redo && dec_rewait);
    ok_offer_started = !dec_avail || dec_redo || dec_started;
    ok_offer_oldest = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (dec_avail && !dec_redo && (dec_slot != slot_t'(s)) &&
          (slot_state[s] inside {SLOT_FILL, SLOT_CLOSED, SLOT_PASS, SLOT_WAIT}) &&
          (offset[s] <= dec_offset)) begin
        ok_offer_oldest = 1'b0;
      end
    end
  end

  // One block enters per cycle, into a free context, while fewer contexts than DECODE.CONTEXTS
  // are busy, context 0 first. The context keeps the block it took.
  logic ok_take_one;
  logic ok_take_free;
  logic ok_take_first;
  logic ok_take_room;
  logic ok_take_ready;
  logic ok_take_held;

  assign take_any = take[0] || take[1];
  assign room = two_contexts ? !(ctx_busy[0] && ctx_busy[1]) : !(ctx_busy[0] || ctx_busy[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        took_q[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        took_q[c] <= take[c];
      end
    end
  end

  always_comb begin
    ok_take_one  = !(take[0] && take[1]);
    ok_take_free = 1'b1;
    ok_take_held = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (take[c] && (!dec_avail || ctx_busy[c])) begin
        ok_take_free = 1'b0;
      end
      if (took_q[c] && !ctx_busy[c]) begin
        ok_take_held = 1'b0;
      end
    end
    ok_take_first = !take[1] || ctx_busy[0];
    ok_take_room  = !take_any || room;
    ok_take_ready = !(dec_avail && room) || take_any;
  end

  if (IMMEDIATE) begin : g_immediate
    always @(posedge clk) begin
      if (rst_n) begin
        if (OFFER) begin
          assert (ok_offer_redo);
          assert (ok_offer_started);
          assert (ok_offer_oldest);
        end
        if (BINDING) begin
          assert (ok_take_one);
          assert (ok_take_free);
          assert (ok_take_first);
          assert (ok_take_room);
          assert (ok_take_ready);
          assert (ok_take_held);
        end
      end
    end
  end else begin : g_concurrent
    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    if (OFFER) begin : g_offer
      a_offer_redo :
      assert property (ok_offer_redo);
      a_offer_started :
      assert property (ok_offer_started);
      a_offer_oldest :
      assert property (ok_offer_oldest);
    end
    if (BINDING) begin : g_binding
      a_take_one :
      assert property (ok_take_one);
      a_take_free :
      assert property (ok_take_free);
      a_take_first :
      assert property (ok_take_first);
      a_take_room :
      assert property (ok_take_room);
      a_take_ready :
      assert property (ok_take_ready);
      a_take_held :
      assert property (ok_take_held);
    end
  end

endmodule
