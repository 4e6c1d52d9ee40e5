// Descriptor mux assertions

module sam_desc_mux_checker
  import sam_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  select_write,
    input logic  read_valid,
    input logic  read_ready,
    input logic  read_free_valid,
    input slot_t read_free_slot,
    input logic  write_valid,
    input logic  write_ready,
    input logic  write_free_valid,
    input slot_t write_free_slot,
    input logic  drain_valid,
    input logic  drain_ready,
    input logic  drain_is_drop,
    input slot_t drain_slot,
    input logic  drain_free_valid
);

  logic [NUM_SLOTS-1:0] held;
  logic [NUM_SLOTS-1:0] held_write;

  // track the slots the drain holds and the source that handed each
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      held_write <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (drain_valid && drain_ready && !drain_is_drop && drain_slot == slot_t'(s)) begin
          held[s]       <= 1'b1;
          held_write[s] <= select_write;
        end else if (read_free_valid && read_free_slot == slot_t'(s)) begin
          held[s] <= 1'b0;
        end else if (write_free_valid && write_free_slot == slot_t'(s)) begin
          held[s] <= 1'b0;
        end
      end
    end
  end

  // the source that is not selected never offers a descriptor
  a_read_quiet_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_valid);

  a_write_quiet_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !select_write |-> !write_valid);

  // the source that is not selected sees no hand-off and no slot release
  a_read_unselected :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_ready && !read_free_valid);

  a_write_unselected :
  assert property (@(posedge clk) disable iff (!rst_n)
      !select_write |-> !write_ready && !write_free_valid);

  // a slot release goes to the source that handed the slot
  a_read_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_free_valid |-> held[read_free_slot] && !held_write[read_free_slot]);

  a_write_free_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_free_valid |-> held[write_free_slot] && held_write[write_free_slot]);

  a_free_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_free_valid |-> read_free_valid || write_free_valid);

  // no descriptor is left waiting and no slot is held by the drain when the owner changes
  // The sampled rst_n of this edge and the last is compared, because the disable condition
  // is off at the edge that ends reset, and a one-cycle reset leaves an earlier sample.
  a_switch_none_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $changed(select_write) |-> !$past(drain_valid));

  a_switch_none_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && $past(rst_n) && $changed(select_write) |-> held == '0);

endmodule

bind sam_top sam_desc_mux_checker u_desc_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(desc_bus.valid),
    .read_ready(desc_bus.ready),
    .read_free_valid(desc_bus.free_valid),
    .read_free_slot(desc_bus.free_slot),
    .write_valid(fmt_desc.valid),
    .write_ready(fmt_desc.ready),
    .write_free_valid(fmt_desc.free_valid),
    .write_free_slot(fmt_desc.free_slot),
    .drain_valid(desc_drain.valid),
    .drain_ready(desc_drain.ready),
    .drain_is_drop(desc_drain.is_drop),
    .drain_slot(desc_drain.slot),
    .drain_free_valid(desc_drain.free_valid)
);
