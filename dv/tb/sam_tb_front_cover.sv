// Flag cover points of one solver

module sam_tb_front_cover
  import sam_pkg::*;
  import sam_tb_pkg::*;
#(
    parameter int SOLVER = 0
) (
    input logic clk,
    input logic rst_n,

    // context and column job
    input logic        flags_en,
    input flag_limit_t flag_limit,
    input row_map_t    erase_map,
    input eps_t        erase_count,
    input logic        start,
    input col_t        start_col,
    input row_map_t    start_flags,

    // front stage decision
    input logic       fast,
    input logic       summing,
    input logic       union_extra,
    input logic [8:0] union_total,
    input logic       choose_union,

    // start of the core
    input logic go,
    input eps_t go_count,
    input logic go_dropped
);
  localparam int PATH_FAST = 0;
  localparam int PATH_SLOW = 1;

  covergroup cg_flags with function sample (int limit_choice, bit in_e, bit extension, bit extension_outside,
                                            bit dropped, int path);
    limit: coverpoint limit_choice {bins below = {FRONT_BELOW}; bins at = {FRONT_AT}; bins above = {FRONT_ABOVE};}
    inside_e: coverpoint in_e {bins hit = {1};}
    extension_row: coverpoint extension {bins hit = {1};}
    extension_outside_e: coverpoint extension_outside {bins hit = {1};}
    dropped_column: coverpoint dropped {bins hit = {1};}
    front_path: coverpoint path {bins fast = {PATH_FAST}; bins slow = {PATH_SLOW};}
    // The simulator keeps ignore_bins out of a cross, so the cross takes a limit point without above.
    limit_taken: coverpoint limit_choice {bins below = {FRONT_BELOW}; bins at = {FRONT_AT};}
    extension_limit: cross extension_outside_e, limit_taken;
    inside_e_path: cross inside_e, front_path;
  endgroup

  cg_flags cover_flags = new();

  // column held from its start to the go of the slow path
  col_t held_col;
  logic held_in_e;
  logic held_extension;
  logic held_outside;
  sam_front_choice pending;

  function automatic sam_front_choice choice_of(int choice, logic in_e, logic extension, col_t col);
    sam_front_choice item;
    item = new();
    item.solver = SOLVER;
    item.col = int'(col);
    item.choice = choice;
    item.in_e = in_e;
    item.extension = extension;
    return item;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending = null;
    end else begin
      sam_front_choice item;

      // fast path: E alone, decided as the job is taken
      if (start && fast) begin
        item = choice_of(FRONT_NONE, flags_en && |(start_flags & erase_map), flags_en && start_flags[EXT_ROW],
                         start_col);
        item.count = int'(go_count);
        item.dropped = go_dropped;
        cover_flags.sample(item.choice, item.in_e, item.extension,
                           flags_en && start_flags[EXT_ROW] && !erase_map[EXT_ROW], go_dropped, PATH_FAST);
        hub.on_front_choice(item);
      end

      // slow path: keep the job until the sum step decides
      if (start && !fast) begin
        held_col <= start_col;
        held_in_e <= flags_en && |(start_flags & erase_map);
        held_extension <= flags_en && start_flags[EXT_ROW];
        held_outside <= flags_en && start_flags[EXT_ROW] && !erase_map[EXT_ROW];
      end

      // Take the choice from the front's own compare of the union with the limit, then sample it
      // with the count and dropped bit that the go hands to the core one cycle later.
      if (summing) begin
        int choice;
        choice = !union_extra ? FRONT_NONE : !choose_union ? FRONT_ABOVE :
            union_total == 9'(flag_limit) ? FRONT_AT : FRONT_BELOW;
        pending = choice_of(choice, held_in_e, held_extension, held_col);
      end else if (go && pending != null) begin
        pending.count = int'(go_count);
        pending.dropped = go_dropped;
        cover_flags.sample(pending.choice, pending.in_e, pending.extension, held_outside, go_dropped, PATH_SLOW);
        hub.on_front_choice(pending);
        pending = null;
      end
    end
  end
endmodule
