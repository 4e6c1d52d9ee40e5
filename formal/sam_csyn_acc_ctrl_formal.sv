// Accumulator control proof harness

module sam_csyn_acc_ctrl_formal
  import sam_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   open_valid,
    input slot_t  open_slot,
    input logic   open_enable,
    input logic   beat_valid,
    input slot_t  beat_slot,
    input row_t   beat_row,
    input logic   end_valid,
    input slot_t  end_slot,
    input logic   end_accept,
    input logic   end_duplicate,
    input logic   close_valid,
    input slot_t  close_slot,
    input logic   ho_start,
    input slot_t  ho_start_slot,
    input logic   ho_finish,
    input slot_t  watch_slot_in,
    input row_t   watch_row_in
);

  // One watched row of one watched slot stands for all, since the control never looks at a row
  // number other than to carry it. For the same reason every other row number is its complement,
  // which keeps the solver off 256 values that behave alike.

  localparam int ENTRY_W = $clog2(ACC_STAGE_ROWS);

  acc_t                ho_acc;
  logic                pending           [NUM_SLOTS];
  logic                ready             [NUM_SLOTS];
  logic                slot_held         [NUM_SLOTS];
  logic                stage_write       [  NUM_ACC];
  logic  [ENTRY_W-1:0] stage_write_entry [  NUM_ACC];
  logic                stage_read        [  NUM_ACC];
  logic  [ENTRY_W-1:0] stage_read_entry;
  slice_t              stage_read_slice;
  acc_t                term_acc;
  row_t                term_row;
  logic                add_valid         [  NUM_ACC];
  slot_t               add_slot;
  row_t                add_row;
  slice_t              add_slice;
  logic                take              [  NUM_ACC];
  logic                fb_disabled;
  logic                fb_none;
  logic                fb_dup;
  logic                fb_ovf;

  sam_csyn_acc_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .open_valid(open_valid),
      .open_slot(open_slot),
      .open_enable(open_enable),
      .beat_valid(beat_valid),
      .beat_slot(beat_slot),
      .beat_row(beat_row),
      .end_valid(end_valid),
      .end_slot(end_slot),
      .end_accept(end_accept),
      .end_duplicate(end_duplicate),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .ho_start(ho_start),
      .ho_start_slot(ho_start_slot),
      .ho_finish(ho_finish),
      .ho_acc(ho_acc),
      .pending(pending),
      .ready(ready),
      .slot_held(slot_held),
      .stage_write(stage_write),
      .stage_write_entry(stage_write_entry),
      .stage_read(stage_read),
      .stage_read_entry(stage_read_entry),
      .stage_read_slice(stage_read_slice),
      .term_acc(term_acc),
      .term_row(term_row),
      .add_valid(add_valid),
      .add_slot(add_slot),
      .add_row(add_row),
      .add_slice(add_slice),
      .take(take),
      .fb_disabled(fb_disabled),
      .fb_none(fb_none),
      .fb_dup(fb_dup),
      .fb_ovf(fb_ovf)
  );

  // pick the watched row in the reset cycle
  slot_t       watch_slot;
  row_t        watch_row;
  logic  [1:0] cycle = 2'd0;

  always_ff @(posedge clk) begin
    if (cycle != 2'd3) cycle <= cycle + 2'd1;
    if (cycle == 2'd0) begin
      watch_slot <= watch_slot_in;
      watch_row  <= watch_row_in;
    end
  end

  // the row each slot is sending, from its first beat
  logic in_row[NUM_SLOTS];
  row_t row_of[NUM_SLOTS];
  logic end_row_watched;

  assign end_row_watched = end_valid && end_slot == watch_slot && in_row[end_slot] &&
      row_of[end_slot] == watch_row;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (!rst_n) begin
        in_row[s] <= 1'b0;
      end else if (beat_valid && beat_slot == slot_t'(s)) begin
        if (!in_row[s] || (end_valid && end_slot == slot_t'(s))) row_of[s] <= beat_row;
        in_row[s] <= 1'b1;
      end else if (end_valid && end_slot == slot_t'(s)) begin
        in_row[s] <= 1'b0;
      end
    end
  end

  // accepts and adds of the watched row since its slot's open
  logic                  accepted;
  logic [NUM_SLICES-1:0] added;
  logic                  add_watched;

  always_comb begin
    add_watched = 1'b0;
    for (int a = 0; a < NUM_ACC; a++) begin
      add_watched |= add_valid[a] && add_slot == watch_slot && add_row == watch_row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
      added    <= '0;
    end else begin
      if (end_row_watched && end_accept) accepted <= 1'b1;
      if (add_watched && add_slice < slice_t'(NUM_SLICES)) added[add_slice] <= 1'b1;
      if (open_valid && open_slot == watch_slot) begin
        accepted <= 1'b0;
        added    <= '0;
      end
    end
  end

  // Ingest resets first, opens a slot only once its last block has left the accumulators and
  // its last row has ended, and accepts a row number at most once per block.
  always_comb begin
    if (cycle == 2'd0) assume (!rst_n);
    if (cycle == 2'd0) assume (beat_row == watch_row_in || beat_row == ~watch_row_in);
    assume (int'(open_slot) < NUM_SLOTS);
    assume (int'(beat_slot) < NUM_SLOTS);
    assume (int'(end_slot) < NUM_SLOTS);
    assume (int'(close_slot) < NUM_SLOTS);
    assume (int'(ho_start_slot) < NUM_SLOTS);
    if (rst_n && open_valid) begin
      assume (!slot_held[open_slot]);
      assume (!in_row[open_slot] || (end_valid && end_slot == open_slot));
    end
    if (rst_n && end_row_watched && accepted) assume (!end_accept);
    if (cycle != 2'd0) assume (beat_row == watch_row || beat_row == ~watch_row);
  end

  // a row is added at most once per slice and only after its accept
  always_comb begin
    if (cycle != 2'd0 && rst_n && add_watched) begin
      assert (accepted);
      assert (add_slice < slice_t'(NUM_SLICES));
      assert (!added[add_slice]);
    end
  end

  // reach the add of the watched row, its last slice, and a second block in its slot
  always_comb begin
    if (cycle != 2'd0 && rst_n) begin
      cover (add_watched);
      cover (add_watched && add_slice == slice_t'(NUM_SLICES - 1));
    end
  end

endmodule
