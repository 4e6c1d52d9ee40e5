// Descriptor mux assertions

module sam_desc_mux_checker (
    input logic clk,
    input logic rst_n,
    input logic select_write,
    input logic read_valid,
    input logic write_valid,
    input logic drain_valid
);

  // the source that is not selected never offers a descriptor
  a_read_quiet_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) select_write |-> !read_valid);

  a_write_quiet_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) !select_write |-> !write_valid);

  // no descriptor is left waiting when the owner changes
  a_switch_none_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(select_write) |-> !$past(
      drain_valid
  ));

endmodule

bind sam_top sam_desc_mux_checker u_desc_mux_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select_write(cfg.mode_write),
    .read_valid(desc_bus.valid),
    .write_valid(fmt_desc.valid),
    .drain_valid(desc_drain.valid)
);
