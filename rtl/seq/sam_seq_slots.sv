// Slot life cycle and block order

module sam_seq_slots
  import sam_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // ingest
    output logic             free_ok,
    output slot_t            free_slot,
    input  logic             alloc,
    input  logic             drop,
    input  blk_t             drop_block,
    input  logic             flush,
    input  logic             close_valid,
    input  slot_t            close_slot,
    input  blk_t             close_block,
    input  row_map_t         close_arrived,
    input  row_map_t         close_exact,
    input  track_map_t       close_mask,
    input  logic             close_erase_off,
    // syndrome pass
    output logic             start_valid,
    output slot_t            start_slot,
    output bank_t            start_bank,
    output row_map_t         start_missing,
    input  logic             start_ready,
    input  logic             pass_done,
    input  bank_t            pass_done_bank,
    output logic             bank_done      [NUM_BANKS],
    // decoder
    output logic             dec_avail,
    output slot_t            dec_slot,
    output bank_t            dec_bank,
    input  logic             dec_take,
    input  logic             dec_end,
    input  logic             dec_finish,
    input  slot_t            ctx_slot,
    input  bank_t            ctx_bank,
    output row_map_t         ctx_missing,
    output track_map_t       ctx_mask,
    output logic             ctx_erase_off,
    output blk_t             ctx_block,
    output row_map_t         ctx_exact,
    output logic             preempt_req,
    // drain
    output logic             head_valid,
    output logic             head_drop,
    output slot_t            head_slot,
    output blk_t             head_block,
    output blk_t             head_count,
    input  logic             hand,
    input  logic             free_valid,
    input  slot_t            free_slot_ret,
    // status
    output logic       [2:0] free_slots,
    output logic             idle
);

  localparam int QUEUE_DEPTH = 16;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_CLOSED,
    SLOT_PASS,
    SLOT_WAIT,
    SLOT_DECODE,
    SLOT_END,
    SLOT_HANDED
  } slot_state_e;

  typedef logic [PTR_W:0] ptr_t;

  // slot state
  slot_state_e                 state_q       [  NUM_SLOTS];
  slot_state_e                 state_d       [  NUM_SLOTS];
  row_map_t                    missing_q     [  NUM_SLOTS];
  row_map_t                    exact_q       [  NUM_SLOTS];
  track_map_t                  mask_q        [  NUM_SLOTS];
  logic                        erase_off_q   [  NUM_SLOTS];
  blk_t                        block_q       [  NUM_SLOTS];
  bank_t                       bank_q        [  NUM_SLOTS];
  logic                        free_ok_q;
  slot_t                       free_slot_q;

  // banks
  logic                        bank_busy_q   [  NUM_BANKS];
  logic                        bank_done_q   [  NUM_BANKS];

  // order queue
  logic                        entry_drop_q  [QUEUE_DEPTH];
  slot_t                       entry_slot_q  [QUEUE_DEPTH];
  blk_t                        entry_block_q [QUEUE_DEPTH];
  blk_t                        entry_count_q [QUEUE_DEPTH];
  ptr_t                        head_q;
  ptr_t                        dec_ptr_q;
  ptr_t                        pass_ptr_q;
  ptr_t                        tail_q;
  logic                        drop_open_q;

  // syndrome pass request
  logic                        start_valid_q;
  slot_t                       start_slot_q;
  bank_t                       start_bank_q;

  logic        [NUM_SLOTS-1:0] free_now;
  logic        [NUM_SLOTS-1:0] free_next;
  logic        [          2:0] free_count;
  logic                        any_decode;
  logic                        any_after;
  ptr_t                        last_ptr;
  logic        [    PTR_W-1:0] head_index;
  logic        [    PTR_W-1:0] dec_index;
  logic        [    PTR_W-1:0] pass_index;
  logic        [    PTR_W-1:0] tail_index;
  logic        [    PTR_W-1:0] last_index;
  logic                        merge_drop;
  logic                        pass_skip;
  logic                        pass_request;
  logic                        pass_closed;
  logic                        dec_skip;
  logic                        start_fire;
  logic                        bank_free;
  bank_t                       bank_pick;

  assign head_index = head_q[PTR_W-1:0];
  assign dec_index  = dec_ptr_q[PTR_W-1:0];
  assign pass_index = pass_ptr_q[PTR_W-1:0];
  assign tail_index = tail_q[PTR_W-1:0];
  assign last_index = last_ptr[PTR_W-1:0];

  // slot state transitions
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      state_d[s] = state_q[s];
      case (state_q[s])
        SLOT_FREE: if (alloc && (free_slot_q == slot_t'(s))) state_d[s] = SLOT_FILL;
        SLOT_FILL: if (close_valid && (close_slot == slot_t'(s))) state_d[s] = SLOT_CLOSED;
        SLOT_CLOSED: if (start_fire && (start_slot_q == slot_t'(s))) state_d[s] = SLOT_PASS;
        SLOT_PASS: begin
          if (dec_take && (dec_slot == slot_t'(s))) begin
            state_d[s] = SLOT_DECODE;
          end else if (pass_done && (pass_done_bank == bank_q[s])) begin
            state_d[s] = SLOT_WAIT;
          end
        end
        SLOT_WAIT: if (dec_take && (dec_slot == slot_t'(s))) state_d[s] = SLOT_DECODE;
        SLOT_DECODE: if (dec_end && (ctx_slot == slot_t'(s))) state_d[s] = SLOT_END;
        SLOT_END: if (hand && !head_drop && (head_slot == slot_t'(s))) state_d[s] = SLOT_HANDED;
        SLOT_HANDED: if (free_valid && (free_slot_ret == slot_t'(s))) state_d[s] = SLOT_FREE;
        default: state_d[s] = SLOT_FREE;
      endcase
    end
  end

  // free slots, lowest first
  always_comb begin
    any_decode = 1'b0;
    any_after  = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      free_now[s] = (state_q[s] == SLOT_FREE);
      free_next[s] = (state_d[s] == SLOT_FREE);
      any_decode = any_decode || (state_q[s] == SLOT_DECODE);
      any_after = any_after || (state_q[s] == SLOT_END) || (state_q[s] == SLOT_HANDED);
    end
    free_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      free_count = free_count + 3'(free_now[s]);
    end
  end

  // Preempt only when the block in the decoder is the oldest one holding a slot, so that
  // ending it frees a slot once it drains.
  assign preempt_req = alloc && (free_count == 3'd1) && any_decode && !any_after;

  // A drop record stays open for merging, and is not handed on, until a block opens with a
  // slot or a flush closes every open block.
  assign last_ptr = tail_q - ptr_t'(1);
  assign merge_drop = drop_open_q && (entry_count_q[last_index] != '1);

  // syndrome pass pointer
  always_comb begin
    bank_free = 1'b0;
    bank_pick = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (!bank_busy_q[b]) begin
        bank_free = 1'b1;
        bank_pick = bank_t'(b);
      end
    end
  end

  assign pass_skip = (pass_ptr_q != tail_q) && entry_drop_q[pass_index];
  assign pass_request = (pass_ptr_q != tail_q) && !entry_drop_q[pass_index] && pass_closed &&
      !start_valid_q && bank_free;
  assign start_fire = start_valid_q && start_ready;

  // decoder pointer
  assign dec_skip = (dec_ptr_q != pass_ptr_q) && entry_drop_q[dec_index];
  assign dec_avail = (dec_ptr_q != pass_ptr_q) && !entry_drop_q[dec_index];
  assign dec_slot = entry_slot_q[dec_index];

  // drain head
  assign head_valid = (head_q != dec_ptr_q) && !(drop_open_q && (head_q == last_ptr));
  assign head_drop = entry_drop_q[head_index];
  assign head_slot = entry_slot_q[head_index];
  assign head_block = entry_block_q[head_index];
  assign head_count = entry_count_q[head_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= SLOT_FREE;
        missing_q[s] <= '0;
        exact_q[s] <= '0;
        mask_q[s] <= '0;
        erase_off_q[s] <= 1'b0;
        block_q[s] <= '0;
        bank_q[s] <= '0;
      end
      free_ok_q   <= 1'b1;
      free_slot_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_busy_q[b] <= 1'b0;
        bank_done_q[b] <= 1'b0;
      end
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        entry_drop_q[e]  <= 1'b0;
        entry_slot_q[e]  <= '0;
        entry_block_q[e] <= '0;
        entry_count_q[e] <= '0;
      end
      head_q <= '0;
      dec_ptr_q <= '0;
      pass_ptr_q <= '0;
      tail_q <= '0;
      drop_open_q <= 1'b0;
      start_valid_q <= 1'b0;
      start_slot_q <= '0;
      start_bank_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        state_q[s] <= state_d[s];
      end

      // next free slot for ingest
      free_ok_q   <= |free_next;
      free_slot_q <= '0;
      for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
        if (free_next[s]) begin
          free_slot_q <= slot_t'(s);
        end
      end

      // record a closed block
      if (close_valid) begin
        missing_q[close_slot] <= ~close_arrived;
        exact_q[close_slot] <= close_exact;
        mask_q[close_slot] <= close_mask;
        erase_off_q[close_slot] <= close_erase_off;
        block_q[close_slot] <= close_block;
      end

      // push opened blocks and drop records in open order
      if (alloc || flush) begin
        drop_open_q <= 1'b0;
      end
      if (alloc) begin
        entry_drop_q[tail_index] <= 1'b0;
        entry_slot_q[tail_index] <= free_slot_q;
        entry_block_q[tail_index] <= '0;
        entry_count_q[tail_index] <= '0;
        tail_q <= tail_q + ptr_t'(1);
      end else if (drop && merge_drop && !flush) begin
        entry_count_q[last_index] <= entry_count_q[last_index] + blk_t'(1);
      end else if (drop) begin
        drop_open_q <= 1'b1;
        entry_drop_q[tail_index] <= 1'b1;
        entry_slot_q[tail_index] <= '0;
        entry_block_q[tail_index] <= drop_block;
        entry_count_q[tail_index] <= blk_t'(1);
        tail_q <= tail_q + ptr_t'(1);
      end

      // start syndrome passes in order
      if (pass_skip) begin
        pass_ptr_q <= pass_ptr_q + ptr_t'(1);
      end else if (pass_request) begin
        start_valid_q <= 1'b1;
        start_slot_q  <= entry_slot_q[pass_index];
        start_bank_q  <= bank_pick;
      end else if (start_fire) begin
        start_valid_q <= 1'b0;
        pass_ptr_q <= pass_ptr_q + ptr_t'(1);
        bank_busy_q[start_bank_q] <= 1'b1;
        bank_done_q[start_bank_q] <= 1'b0;
        bank_q[start_slot_q] <= start_bank_q;
      end

      if (pass_done) begin
        bank_done_q[pass_done_bank] <= 1'b1;
      end

      // hand blocks to the decoder in order
      if (dec_skip || dec_take) begin
        dec_ptr_q <= dec_ptr_q + ptr_t'(1);
      end

      // release the bank of a finished block
      if (dec_finish) begin
        bank_busy_q[ctx_bank] <= 1'b0;
      end

      // hand entries to the drain in order
      if (hand) begin
        head_q <= head_q + ptr_t'(1);
      end
    end
  end

  assign free_ok = free_ok_q;
  assign free_slot = free_slot_q;

  assign start_valid = start_valid_q;
  assign start_slot = start_slot_q;
  assign start_bank = start_bank_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_done[b] = bank_done_q[b];
    end
  end

  // Select slot records with a compare per slot, because a slot number can name an entry past
  // the sixth.
  always_comb begin
    pass_closed = 1'b0;
    dec_bank = '0;
    start_missing = '0;
    ctx_missing = '0;
    ctx_mask = '0;
    ctx_erase_off = 1'b0;
    ctx_block = '0;
    ctx_exact = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (entry_slot_q[pass_index] == slot_t'(s)) begin
        pass_closed = (state_q[s] == SLOT_CLOSED);
      end
      if (dec_slot == slot_t'(s)) begin
        dec_bank = bank_q[s];
      end
      if (start_slot_q == slot_t'(s)) begin
        start_missing = missing_q[s];
      end
      if (ctx_slot == slot_t'(s)) begin
        ctx_missing = missing_q[s];
        ctx_mask = mask_q[s];
        ctx_erase_off = erase_off_q[s];
        ctx_block = block_q[s];
        ctx_exact = exact_q[s];
      end
    end
  end

  assign free_slots = free_count;
  assign idle = &free_now;

endmodule
