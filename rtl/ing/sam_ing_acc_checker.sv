// Accumulation event assertions

module sam_ing_acc_checker
  import sam_pkg::*;
#(
    parameter int CLOSE_DEPTH = 4,
    parameter int LIST_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                mode_write,
    input logic                open_valid,
    input slot_t               open_slot,
    input logic                beat_valid,
    input slot_t               beat_slot,
    input slice_t              beat_slice,
    input logic                end_valid,
    input slot_t               end_slot,
    input logic                end_accept,
    input logic                end_duplicate,
    input logic                close_valid,
    input slot_t               close_slot,
    input logic                record_valid,
    input slot_t               record_slot,
    input logic   [LIST_W-1:0] list_count
);

  // close event lead over the sequencer's close record
  localparam int LEAD = 4;
  localparam int AGE_W = 3;

  logic   [NUM_SLOTS-1:0] block_open;
  logic   [NUM_SLOTS-1:0] close_seen;
  logic   [    AGE_W-1:0] close_age  [NUM_SLOTS];
  logic                   row_live;
  slot_t                  row_slot;
  slice_t                 row_next;
  logic                   write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_open <= '0;
      close_seen <= '0;
      row_live   <= 1'b0;
      row_slot   <= '0;
      row_next   <= '0;
      write_q    <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        close_age[s] <= '0;
      end
    end else begin
      write_q <= mode_write;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (close_valid && close_slot == slot_t'(s)) begin
          block_open[s] <= 1'b0;
          close_seen[s] <= 1'b1;
          close_age[s]  <= AGE_W'(1);
        end else begin
          if (open_valid && open_slot == slot_t'(s)) begin
            block_open[s] <= 1'b1;
          end
          if (close_age[s] != '1) begin
            close_age[s] <= close_age[s] + AGE_W'(1);
          end
        end
        if (record_valid && record_slot == slot_t'(s)) begin
          close_seen[s] <= 1'b0;
        end
      end
      if (beat_valid) begin
        row_live <= 1'b1;
        row_slot <= beat_slot;
        row_next <= beat_slice + slice_t'(1);
      end else if (end_valid) begin
        row_live <= 1'b0;
      end
    end
  end

  // events in read mode only, each in range
  a_event_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_valid || beat_valid) |-> !(mode_write && write_q));

  a_event_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_valid |-> open_slot < slot_t'(NUM_SLOTS)) and
      (beat_valid |-> beat_slot < slot_t'(NUM_SLOTS) && beat_slice < slice_t'(NUM_SLICES)) and
      (close_valid |-> close_slot < slot_t'(NUM_SLOTS)));

  // a block opens into a closed slot, no later than its first beat
  a_open_closed :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> !block_open[open_slot]);

  a_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |->
      block_open[beat_slot] || (open_valid && open_slot == beat_slot));

  // beats in slice order, and the end no later than the next row's first beat
  a_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_slice == '0 |->
      !row_live || end_valid);

  a_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_slice != '0 |->
      row_live && !end_valid && beat_slot == row_slot && beat_slice == row_next);

  // one end per row, for the row's own slot
  a_end_row :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |->
      row_live && end_slot == row_slot && !(end_accept && end_duplicate));

  // a block closes after the end of its last row and takes no beat after that
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |->
      block_open[close_slot] && !(open_valid && open_slot == close_slot));

  a_close_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |->
      !(row_live && row_slot == close_slot && !end_valid) &&
      !(beat_valid && beat_slot == close_slot));

  // the sequencer's close record trails the close event by LEAD cycles or more
  a_close_lead :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |->
      close_seen[record_slot] && int'(close_age[record_slot]) >= LEAD &&
      !(close_valid && close_slot == record_slot));

  // the close queue never overflows
  a_close_queue :
  assert property (@(posedge clk) disable iff (!rst_n) int'(list_count) <= CLOSE_DEPTH + 1);

endmodule

bind sam_ing sam_ing_acc_checker u_acc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mode_write(cfg.mode_write),
    .open_valid(acc_out.open_valid),
    .open_slot(acc_out.open_slot),
    .beat_valid(acc_out.beat_valid),
    .beat_slot(acc_out.beat_slot),
    .beat_slice(acc_out.beat_slice),
    .end_valid(acc_out.end_valid),
    .end_slot(acc_out.end_slot),
    .end_accept(acc_out.end_accept),
    .end_duplicate(acc_out.end_duplicate),
    .close_valid(acc_out.close_valid),
    .close_slot(acc_out.close_slot),
    .record_valid(slot.close_valid),
    .record_slot(slot.close_slot),
    .list_count(u_acc.list_count)
);
