// Retained slot ownership proof harness

module sam_seq_retain_formal
  import sam_pkg::*;
  import sam_seq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    // ingest
    input logic             alloc_try,
    input logic             drop_try,
    input blk_t             open_block,
    input logic             jump_in,
    input logic             flush,
    input logic             close_try,
    input slot_t            close_slot,
    input blk_t             close_block,
    input row_map_t         close_arrived,
    input row_map_t         close_exact,
    input track_map_t       close_mask,
    input logic             close_erase_off,
    // staging windows
    input logic [NUM_SLOTS-1:0] window_in,
    input logic [NUM_SLOTS-1:0] eligible_in,
    input logic [NUM_SLOTS-1:0] slot_idle_in,
    // syndrome pass
    input logic             start_try,
    input logic             done_try,
    input logic             replaced_in,
    input row_map_t         taken_in,
    // decoder
    input logic             take_try,
    input logic             end_try,
    input logic             fin_failed,
    input logic             fin_early,
    input desc_t            block_desc,
    // source map
    input row_map_t         map_missing,
    input track_map_t       map_mask,
    input logic             map_erase_off,
    // drain
    input logic             desc_ready,
    input logic             free_try,
    input slot_t            free_slot_ret,
    // configuration
    input logic             retain_enable,
    input logic             retain_arm,
    input logic             retain_release,
    input logic             mode_pending
);

  logic                 open_jump;
  logic                 dec_end;
  logic                 finishing;
  logic                 keep_valid;
  slot_t                keep_slot;
  logic                 keep_owned;
  logic                 keep_start;
  logic [NUM_SLOTS-1:0] await_decision;
  logic                 discard;
  logic                 map_done;
  slot_t                map_slot;
  row_map_t             keep_arrived;
  row_map_t             keep_exact;
  row_map_t             keep_zero;
  track_map_t           keep_mask;
  logic                 keep_decoded;
  logic                 retain_take;
  taken_count_t         taken_count;
  logic                 retain_armed;
  blk_t                 retain_block;
  logic                 released;

  logic                 write_done;
  logic                 out_valid;
  logic                 out_drop;
  slot_t                out_slot;
  desc_t                out_desc;
  desc_t                drop_desc;
  desc_t                hand_desc;
  logic                 out_await;
  logic                 desc_valid;

`define SAM_SEQ_HARNESS_RETAIN
  `include "sam_seq_slots_harness.svh"
`undef SAM_SEQ_HARNESS_RETAIN

  sam_seq_retain u_retain (
      .clk(clk),
      .rst_n(rst_n),
      .retain_enable(retain_enable),
      .retain_arm(retain_arm),
      .retain_release(retain_release),
      .flush(flush),
      .mode_pending(mode_pending),
      .alloc(alloc),
      .alloc_block(open_block),
      .drop(drop),
      .drop_block(open_block),
      .open_jump(open_jump),
      .free_slot(free_slot),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc),
      .hand(hand),
      .out_missing(out_missing),
      .out_redo(out_redo),
      .dec_finish(dec_finish),
      .ctx_slot(ctx_slot),
      .fin_failed(fin_failed),
      .fin_early(fin_early),
      .ctx_redecoded(ctx_redecoded[0]),
      .plain_free(plain_free),
      .combine_done(combine_done),
      .done_taken(pass_done_taken),
      .keep_valid(keep_valid),
      .keep_slot(keep_slot),
      .keep_owned(keep_owned),
      .keep_start(keep_start),
      .await_decision(await_decision),
      .discard(discard),
      .map_done(map_done),
      .map_slot(map_slot),
      .keep_arrived(keep_arrived),
      .keep_exact(keep_exact),
      .keep_zero(keep_zero),
      .keep_mask(keep_mask),
      .keep_decoded(keep_decoded),
      .retain_take(retain_take),
      .taken_count(taken_count),
      .armed(retain_armed),
      .keep_block(retain_block),
      .released(released)
  );

  // Keep the real descriptor store for the hand-off timing. Its RAM is cut out, so every
  // descriptor word read back is free.
  always_comb begin
    drop_desc = '0;
    drop_desc[DB_BLOCK_LSB+:16] = head_block;
    drop_desc[DB_REREAD] = 1'b1;
    drop_desc[DB_DROPPED] = 1'b1;
    drop_desc[DB_COUNT_LSB+:16] = head_count;
  end

  sam_seq_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .write_active(finishing),
      .write_slot(ctx_slot),
      .write_desc(block_desc),
      .write_done(write_done),
      .load_request(head_valid && (head_drop || head_ended)),
      .load_drop(head_drop),
      .load_slot(head_slot),
      .drop_desc(drop_desc),
      .taken(hand),
      .discard(discard),
      .out_valid(out_valid),
      .out_drop(out_drop),
      .out_slot(out_slot),
      .out_desc(out_desc)
  );

  // hand-off as the sequencer drives it
  always_comb begin
    out_await = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!out_drop && (out_slot == slot_t'(s))) begin
        out_await = await_decision[s];
      end
    end
    hand_desc = out_desc;
    hand_desc[DB_RETAINED] = retain_take;
  end

  assign desc_valid = out_valid && !out_await;
  assign hand = desc_valid && desc_ready;

  // Ingest opens a block in the offered slot or drops it, and reports a reposition only with an
  // opening. A drop with a slot offered is allowed, because ingest drops a block when its four
  // trackers are busy.
  assign alloc = rst_n && alloc_try && free_ok;
  assign drop = rst_n && drop_try && !alloc;
  assign open_jump = jump_in && (alloc || drop);

  // A combine pass answers with the rows it took
  assign pass_done_taken = (pass_done && pass_combine) ? taken_in : '0;

  // One block in the decoder at a time. It ends only once its bank is done, and finishes when
  // the store has written its descriptor.
  typedef enum logic [1:0] {
    DECODER_IDLE,
    DECODER_RUN,
    DECODER_HAND
  } decoder_e;

  decoder_e decoder;
  slot_t    taken_slot;
  bank_t    taken_bank;

  assign dec_take = rst_n && take_try && (decoder == DECODER_IDLE) && dec_avail;
  assign dec_end = rst_n && end_try && (decoder == DECODER_RUN) && bank_done[taken_bank];
  assign finishing = (decoder == DECODER_HAND);
  assign dec_finish = write_done;
  assign ctx_slot = taken_slot;
  assign ctx_bank = taken_bank;

  // The decoder model is context 0, and context 1 stays free.
  assign ctx_end[0] = dec_end;
  assign ctx_end[1] = 1'b0;
  assign ctx_busy[0] = decoder != DECODER_IDLE;
  assign ctx_busy[1] = 1'b0;
  assign ctx_slots[0] = taken_slot;
  assign ctx_slots[1] = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoder <= DECODER_IDLE;
      taken_slot <= '0;
      taken_bank <= '0;
    end else begin
      case (decoder)
        DECODER_IDLE: begin
          if (dec_take) begin
            decoder <= DECODER_RUN;
            taken_slot <= dec_slot;
            taken_bank <= dec_bank;
          end
        end
        DECODER_RUN: if (dec_end) decoder <= DECODER_HAND;
        default: if (dec_finish) decoder <= DECODER_IDLE;
      endcase
    end
  end

  // Shadow of the retention, set by a descriptor handed with RETAINED and cleared by a release
  logic  shadow_valid;
  slot_t shadow_slot;
  logic  freed;
  logic  retain_hand;
  slot_state_e keep_state;
  logic        spare_left;

  assign freed = released || combine_done;
  assign retain_hand = hand && !out_drop && hand_desc[DB_RETAINED];
  assign keep_state = u_slots.state_q[keep_slot];

  // a free slot besides the retained one and the one this cycle's alloc takes
  always_comb begin
    spare_left = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (u_slots.state_q[s] == SLOT_FREE && keep_slot != slot_t'(s) &&
          !(alloc && free_slot == slot_t'(s))) begin
        spare_left = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      shadow_slot  <= '0;
    end else if (retain_hand) begin
      shadow_valid <= 1'b1;
      shadow_slot  <= out_slot;
    end else if (freed) begin
      shadow_valid <= 1'b0;
    end
  end

  // check ownership of the retained slot
  always_comb begin
    if (rst_n) begin
      // never allocated while retained, never offered or taken while combining
      assert (!keep_valid || keep_state == SLOT_FREE || keep_state == SLOT_HANDED);
      assert (!(keep_valid && keep_owned && alloc && free_slot == keep_slot));
      assert (!(keep_valid && keep_owned && free_ok && free_slot == keep_slot));
      assert (!keep_owned || keep_valid);

      // freed once per retention, and only by its combine while a combine owns it
      assert (!(freed && !keep_valid));
      assert (!(released && combine_done));
      assert (!(keep_owned && released));
      assert (!(combine_done && !keep_owned));

      // a combine leaves a free slot after a block that opens in the same cycle
      assert (!keep_start || spare_left);

      // one retention at a time, kept from its hand-off to its release
      assert (!(retain_hand && keep_valid && !released));
      assert (shadow_valid == keep_valid);
      assert (!shadow_valid || shadow_slot == keep_slot);

      // a block descriptor is handed only for the ended block at the head
      assert (!(hand && !out_drop &&
                (u_slots.state_q[out_slot] != SLOT_END || out_slot != head_slot)));
    end
  end

  // Strengthen the induction: the loaded descriptor is the head block's, a combine keeps its
  // re-read at the head with the store empty, and a re-pass belongs to the running pass.
  logic [4:0] level;
  slot_t      head_entry_slot;
  logic [2:0] repass_count;

  assign level = u_slots.tail_q - u_slots.head_q;
  assign head_entry_slot = u_slots.entry_slot_q[u_slots.head_q[3:0]];

  logic [4:0] to_dec;
  logic [4:0] to_pass;
  logic [3:0] offset;
  logic [3:0] owners [NUM_SLOTS];
  logic       region_ok;

  assign to_dec = u_slots.dec_ptr_q - u_slots.head_q;
  assign to_pass = u_slots.pass_ptr_q - u_slots.head_q;

  // Each held slot has one live entry, in the region of its state: taken by the decoder, passed,
  // or waiting for its pass. The slot's queue place names that entry.
  logic pos_ok;

  always_comb begin
    region_ok = 1'b1;
    pos_ok = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owners[s] = '0;
    end
    for (int e = 0; e < 16; e++) begin
      offset = 4'(e) - u_slots.head_q[3:0];
      if ({1'b0, offset} < level && !u_slots.entry_drop_q[e]) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (u_slots.entry_slot_q[e] == slot_t'(s)) begin
            owners[s] = owners[s] + 4'd1;
            pos_ok &= (u_slots.pos_q[s] - u_slots.head_q) == {1'b0, offset};
            if ({1'b0, offset} >= to_pass) begin
              region_ok &= (u_slots.state_q[s] == SLOT_FILL || u_slots.state_q[s] == SLOT_CLOSED);
            end else if ({1'b0, offset} >= to_dec) begin
              region_ok &= (u_slots.state_q[s] == SLOT_PASS || u_slots.state_q[s] == SLOT_WAIT);
            end else begin
              region_ok &= !(u_slots.state_q[s] inside {SLOT_FREE, SLOT_FILL, SLOT_CLOSED,
                  SLOT_PASS, SLOT_WAIT, SLOT_HANDED});
            end
          end
        end
      end
    end
  end

  always_comb begin
    repass_count = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      repass_count = repass_count + 3'(u_slots.state_q[s] == SLOT_REPASS);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (level <= 5'd16);
      assert (u_slots.free_slot_q < slot_t'(NUM_SLOTS));
      assert (u_slots.start_slot_q < slot_t'(NUM_SLOTS));
      assert (keep_slot < slot_t'(NUM_SLOTS));
      assert (map_slot < slot_t'(NUM_SLOTS));
      assert (taken_slot < slot_t'(NUM_SLOTS));
      assert (out_slot < slot_t'(NUM_SLOTS));
      for (int e = 0; e < 16; e++) begin
        assert (u_slots.entry_slot_q[e] < slot_t'(NUM_SLOTS));
      end

      assert (to_dec <= to_pass && to_pass <= level);
      assert (region_ok);
      assert (pos_ok);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_FREE || u_slots.state_q[s] == SLOT_HANDED) begin
          assert (owners[s] == 4'd0);
        end else begin
          assert (owners[s] == 4'd1);
        end
      end

      // a pass request names the closed block at the pass pointer or a slot awaiting re-pass
      if (u_slots.start_valid_q && !u_slots.start_redo_q) begin
        assert (to_pass < level);
        assert (!u_slots.entry_drop_q[u_slots.pass_ptr_q[3:0]]);
        assert (u_slots.entry_slot_q[u_slots.pass_ptr_q[3:0]] == u_slots.start_slot_q);
        assert (u_slots.state_q[u_slots.start_slot_q] == SLOT_CLOSED);
      end
      if (u_slots.start_valid_q && u_slots.start_redo_q) begin
        assert (u_slots.state_q[u_slots.start_slot_q] == SLOT_REDO);
        assert (!await_decision[u_slots.start_slot_q]);
      end

      // the store holds or loads the head entry only
      assert (!(u_store.load_busy_q && u_store.out_valid_q));
      if (u_store.load_busy_q || u_store.out_valid_q) begin
        assert (to_dec != 5'd0);
        assert (out_drop == head_drop);
        if (!out_drop) begin
          assert (out_slot == head_entry_slot);
          assert (u_slots.state_q[out_slot] == SLOT_END ||
                  (u_slots.state_q[out_slot] == SLOT_REDO && await_decision[out_slot]));
        end
      end

      // a combine holds the head from its decision to the end of its pass
      if (u_retain.map_q) begin
        assert (keep_owned);
        assert (map_slot == head_entry_slot);
        assert (u_slots.state_q[map_slot] == SLOT_END || u_slots.state_q[map_slot] == SLOT_REDO);
        assert (await_decision[map_slot]);
      end
      if (keep_owned) begin
        assert (!u_store.load_busy_q && !u_store.out_valid_q);
        assert (level != 5'd0 && !head_drop);
        assert (head_entry_slot != keep_slot);
        assert (u_retain.map_q || (u_slots.combined[head_entry_slot] &&
                (u_slots.state_q[head_entry_slot] == SLOT_REDO ||
                 u_slots.state_q[head_entry_slot] == SLOT_REPASS)));
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_HELD) begin
          assert (!u_slots.redecoded[s]);
        end
        if (u_slots.combined[s]) begin
          assert (!await_decision[s]);
          if (u_slots.state_q[s] == SLOT_REDO || u_slots.state_q[s] == SLOT_REPASS) begin
            assert (keep_owned && !u_retain.map_q && head_entry_slot == slot_t'(s));
          end else if (u_slots.state_q[s] != SLOT_FREE && u_slots.state_q[s] != SLOT_HANDED) begin
            assert (u_slots.redecoded[s]);
          end
        end
      end

      // the decoder holds the one decoding or ending slot
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_DECODE) begin
          assert (decoder == DECODER_RUN && taken_slot == slot_t'(s));
        end
        if (u_slots.state_q[s] == SLOT_ENDING) begin
          assert (decoder == DECODER_HAND && taken_slot == slot_t'(s));
        end
      end
      if (decoder == DECODER_RUN) begin
        assert (u_slots.state_q[taken_slot] == SLOT_DECODE);
      end
      if (decoder == DECODER_HAND) begin
        assert (u_slots.state_q[taken_slot] == SLOT_ENDING);
      end

      // a re-pass runs in the pass engine, one at a time
      assert (repass_count <= 3'd1);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (u_slots.state_q[s] == SLOT_REPASS) begin
          assert (pass_running && pass_redo && u_slots.bank_q[s] == pass_bank);
          assert (pass_combine == u_slots.combined[s]);
        end
      end
    end
  end

  // Block order of the offer. One context decodes here, and the offer does not depend on how
  // many blocks decode.
  logic take_ctx [NUM_CTX];

  assign take_ctx[0] = dec_take;
  assign take_ctx[1] = 1'b0;

  sam_seq_entry_checker #(
      .IMMEDIATE(1'b1),
      .BINDING(1'b0)
  ) u_entry_checker (
      .clk(clk),
      .rst_n(rst_n),
      .two_contexts(1'b0),
      .dec_avail(dec_avail),
      .dec_slot(dec_slot),
      .dec_redo(dec_redo),
      .take(take_ctx),
      .ctx_busy(ctx_busy),
      .slot_state(u_slots.state_q),
      .slot_pos(u_slots.pos_q),
      .head(u_slots.head_q)
  );

endmodule
