// Block order of the decode contexts

module sam_seq_entry
  import sam_pkg::*;
  import sam_seq_pkg::*;
#(
    parameter int PTR_W = 4
) (
    input  slot_state_e             state       [NUM_SLOTS],
    input  logic        [PTR_W:0]   pos         [NUM_SLOTS],
    input  logic        [PTR_W:0]   head,
    input  logic                    alloc,
    input  logic        [      2:0] free_count,
    input  slot_t                   dec_slot,
    input  logic                    ctx_busy    [NUM_CTX],
    input  slot_t                   ctx_slot    [NUM_CTX],
    output logic                    take_older  [NUM_CTX],
    output logic                    preempt_req [NUM_CTX]
);

  typedef logic [PTR_W:0] ptr_t;

  ptr_t offset      [NUM_SLOTS];
  ptr_t take_offset;
  ptr_t ctx_offset  [NUM_CTX];
  logic decoding    [NUM_CTX];
  logic older_busy  [NUM_CTX];

  // places in the order queue, counted from the drain head
  always_comb begin
    take_offset = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      offset[s] = pos[s] - head;
      if (dec_slot == slot_t'(s)) begin
        take_offset = offset[s];
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_offset[c] = '0;
      decoding[c] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (ctx_slot[c] == slot_t'(s)) begin
          ctx_offset[c] = offset[s];
          decoding[c] = ctx_busy[c] && (state[s] == SLOT_DECODE);
        end
      end
      take_older[c] = take_offset < ctx_offset[c];
    end
  end

  // A slot whose block opened before the decoding one and still waits for the drain, or a slot
  // about to be freed, makes preemption pointless. So does an older block in the other context.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      older_busy[c] = 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        case (state[s])
          SLOT_HANDED: older_busy[c] = 1'b1;
          SLOT_DECODE, SLOT_ENDING, SLOT_END, SLOT_HELD, SLOT_REDO, SLOT_REPASS, SLOT_REWAIT: begin
            if (offset[s] < ctx_offset[c]) begin
              older_busy[c] = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Preempt only the oldest block holding a slot, so that ending it frees a slot once it drains.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      preempt_req[c] = alloc && (free_count == 3'd1) && decoding[c] && !older_busy[c];
    end
  end

endmodule
