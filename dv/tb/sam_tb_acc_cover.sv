// Accumulation cover points

module sam_tb_acc_cover
  import sam_pkg::*;
  import sam_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fallback events and ACCUM.ENABLE
    input logic accum_enable,
    input logic fb_disabled,
    input logic fb_none,
    input logic fb_dup,
    input logic fb_ovf,

    // slots
    input logic  alloc,
    input slot_t free_slot,
    input logic  close_valid,
    input slot_t close_slot,

    // syndrome passes
    input logic        start_valid,
    input logic        start_ready,
    input slot_t       start_slot,
    input row_map_t    start_missing,
    input logic        start_redo,
    input logic        start_combine,
    input logic        start_accum,
    input logic        done,
    input logic        done_redo,
    input flag_count_t done_flagged,
    input logic        accum_pending[NUM_SLOTS],
    input logic        accum_ready  [NUM_SLOTS]
);
  localparam int NONE = -1;

  localparam int CAUSE_DISABLED = 0;
  localparam int CAUSE_NONE = 1;
  localparam int CAUSE_DUP = 2;
  localparam int CAUSE_OVF = 3;
  localparam int CAUSES = 4;

  localparam int SPARSE_NONE = 0;
  localparam int SPARSE_MISSING = 1;
  localparam int SPARSE_FLAGS = 2;
  localparam int SPARSE_BOTH = 3;
  localparam int SPARSE_KINDS = 4;

  localparam int EVENT_OPEN_WAITS = 0;
  localparam int EVENT_HANDOVER_HELD = 1;
  localparam int EVENT_BOTH_HELD = 2;
  localparam int EVENTS = 3;

  // cycles after an open in which its NONE fallback can still be reported
  localparam int OPEN_WINDOW = 8;

  covergroup cg_acc with function sample (int cause, int sparse, int occasion);
    cause_point: coverpoint cause {
      bins disabled = {CAUSE_DISABLED};
      bins none = {CAUSE_NONE};
      bins duplicate = {CAUSE_DUP};
      bins overflow = {CAUSE_OVF};
    }
    sparse_point: coverpoint sparse {
      bins handover_only = {SPARSE_NONE};
      bins missing_only = {SPARSE_MISSING};
      bins flags_only = {SPARSE_FLAGS};
      bins missing_and_flags = {SPARSE_BOTH};
    }
    occasion_point: coverpoint occasion {
      bins open_waits_for_handover = {EVENT_OPEN_WAITS};
      bins handover_held_back = {EVENT_HANDOVER_HELD};
      bins both_accumulators_closed = {EVENT_BOTH_HELD};
    }
  endgroup

  cg_acc cover_acc = new();

  int hits_cause[CAUSES];
  int hits_sparse[SPARSE_KINDS];
  int hits_event[EVENTS];

  // state between samples
  bit closed[NUM_SLOTS];
  bit handing_over;
  slot_t handover_slot;
  bit handover_missing;
  int open_wait;
  bit event_before[EVENTS];

  function automatic void hit_cause(int cause);
    cover_acc.sample(cause, NONE, NONE);
    hits_cause[cause]++;
  endfunction

  function automatic void hit_sparse(int kind);
    cover_acc.sample(NONE, kind, NONE);
    hits_sparse[kind]++;
  endfunction

  function automatic void hit_event(int occasion);
    cover_acc.sample(NONE, NONE, occasion);
    hits_event[occasion]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (closed[s]) closed[s] = 1'b0;
      handing_over = 1'b0;
      handover_missing = 1'b0;
      open_wait = 0;
      foreach (event_before[i]) event_before[i] = 1'b0;
    end else begin
      bit now[EVENTS];
      int in_use;
      int held_closed;

      // fallback causes
      if (fb_disabled) hit_cause(CAUSE_DISABLED);
      if (fb_none) hit_cause(CAUSE_NONE);
      if (fb_dup) hit_cause(CAUSE_DUP);
      if (fb_ovf) hit_cause(CAUSE_OVF);

      // accumulators taken, and those that hold a closed block
      in_use = int'(handing_over);
      held_closed = int'(handing_over);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (handing_over && slot_t'(s) == handover_slot) continue;
        if (accum_pending[s] || accum_ready[s]) in_use++;
        if (accum_ready[s] || (accum_pending[s] && closed[s])) held_closed++;
      end

      // An open with both accumulators taken waits for a hand-over unless NONE is reported
      // within a few cycles, because the fallback is decided at the open.
      if (open_wait > 0) begin
        if (fb_none) open_wait = 0;
        else if (open_wait == 1) begin
          hit_event(EVENT_OPEN_WAITS);
          open_wait = 0;
        end else open_wait--;
      end
      if (alloc && accum_enable && in_use >= NUM_ACC && held_closed > 0) open_wait = OPEN_WINDOW;

      // hand-over start and end, and the kind of its sparse pass
      if (start_valid && start_ready && start_accum && !start_redo && !start_combine) begin
        handing_over = 1'b1;
        handover_slot = start_slot;
        handover_missing = start_missing != '0;
      end
      if (done && !done_redo && handing_over) begin
        hit_sparse({done_flagged != '0, handover_missing});
        handing_over = 1'b0;
      end

      // Count each condition once as it arises, not in every cycle that it lasts.
      foreach (now[i]) now[i] = 1'b0;
      now[EVENT_HANDOVER_HELD] = start_valid && !start_ready && start_accum;
      now[EVENT_BOTH_HELD] = held_closed >= NUM_ACC;
      for (int i = EVENT_HANDOVER_HELD; i < EVENTS; i++) begin
        if (now[i] && !event_before[i]) hit_event(i);
        event_before[i] = now[i];
      end

      // slots that have closed
      if (alloc) closed[free_slot] = 1'b0;
      if (close_valid) closed[close_slot] = 1'b1;
    end
  end

  // Print the hits once the test has ended, since both environments end with $finish.
  final begin
    sam_report::figure($sformatf(
                       "accumulation cover points: fallbacks disabled %0d, none %0d, duplicate %0d, overflow %0d, hand-overs without a sparse pass %0d, with missing rows only %0d, flags only %0d, both %0d, opens waiting for a hand-over %0d, hand-overs held back %0d, both accumulators holding closed blocks %0d",
                       hits_cause[CAUSE_DISABLED], hits_cause[CAUSE_NONE], hits_cause[CAUSE_DUP],
                       hits_cause[CAUSE_OVF], hits_sparse[SPARSE_NONE], hits_sparse[SPARSE_MISSING],
                       hits_sparse[SPARSE_FLAGS], hits_sparse[SPARSE_BOTH], hits_event[EVENT_OPEN_WAITS],
                       hits_event[EVENT_HANDOVER_HELD], hits_event[EVENT_BOTH_HELD]));
  end
endmodule

// Sample the fallback events, the slot bus and the pass requests at the top
bind sam_top sam_tb_acc_cover u_tb_acc_cover (
    .clk(clk),
    .rst_n(rst_n),
    .accum_enable(cfg.accum_enable),
    .fb_disabled(stat.acc_fb_disabled),
    .fb_none(stat.acc_fb_none),
    .fb_dup(stat.acc_fb_dup),
    .fb_ovf(stat.acc_fb_ovf),
    .alloc(slot_bus.alloc),
    .free_slot(slot_bus.free_slot),
    .close_valid(slot_bus.close_valid),
    .close_slot(slot_bus.close_slot),
    .start_valid(synpass.start_valid),
    .start_ready(synpass.start_ready),
    .start_slot(synpass.start_slot),
    .start_missing(synpass.start_missing),
    .start_redo(synpass.start_redo),
    .start_combine(synpass.start_combine),
    .start_accum(synpass.start_accum),
    .done(synpass.done),
    .done_redo(synpass.done_redo),
    .done_flagged(synpass.done_flagged),
    .accum_pending(synpass.accum_pending),
    .accum_ready(synpass.accum_ready)
);
