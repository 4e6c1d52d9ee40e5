// Erasure start of each context

module sam_kes_start
  import sam_pkg::*;
#(
    parameter int GROUPS = 16,
    parameter int GROUP_BITS = 16
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            ctx_active    [NUM_CTX],
    input  logic [                   GROUPS*GROUP_BITS-1:0] ctx_erase_map [NUM_CTX],
    output logic                                            fresh         [NUM_CTX],
    output logic [   $clog2(GROUPS)+$clog2(GROUP_BITS)-1:0] first_row     [NUM_CTX],
    output gf_t                                             first_locator [NUM_CTX],
    output logic [2*GROUP_BITS+2*$clog2(GROUPS)+GROUPS-1:0] rest_scan     [NUM_CTX]
);

  localparam int Rows = GROUPS * GROUP_BITS;
  localparam int GroupW = $clog2(GROUPS);
  localparam int BitW = $clog2(GROUP_BITS);

  typedef logic [Rows-1:0] map_t;
  typedef logic [GROUP_BITS-1:0] word_t;
  typedef logic [GROUPS-1:0] group_map_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [BitW-1:0] bit_t;
  typedef logic [GroupW+BitW-1:0] index_t;

  // scan position, laid out as in the front stage
  typedef struct packed {
    word_t      word;
    group_t     word_group;
    word_t      ahead;
    group_t     ahead_group;
    group_map_t left;
  } scan_t;

  // index of the lowest set bit of a word
  function automatic bit_t first_bit(input word_t word);
    bit_t index;
    index = '0;
    for (int b = GROUP_BITS - 1; b >= 0; b--) begin
      if (word[b]) begin
        index = bit_t'(b);
      end
    end
    return index;
  endfunction

  // index of the lowest nonempty group
  function automatic group_t first_group(input group_map_t groups);
    group_t index;
    index = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (groups[g]) begin
        index = group_t'(g);
      end
    end
    return index;
  endfunction

  // nonempty groups of a map
  function automatic group_map_t group_flags(input map_t map);
    group_map_t groups;
    for (int g = 0; g < GROUPS; g++) begin
      groups[g] = |map[g*GROUP_BITS+:GROUP_BITS];
    end
    return groups;
  endfunction

  function automatic word_t group_word(input map_t map, input group_t group);
    return map[group*GROUP_BITS+:GROUP_BITS];
  endfunction

  // look up the locator of a row, zero for the extension row
  function automatic gf_t row_locator(input index_t index);
    if (index == index_t'(EXT_ROW)) begin
      return '0;
    end
    return gf_exp(8'd254 - 8'(index));
  endfunction

  // fetch the first two nonempty groups of a map
  function automatic scan_t scan_prime(input map_t map, input group_map_t groups);
    scan_t      position;
    group_map_t rest;
    rest = groups & (groups - group_map_t'(1));
    position.word_group = first_group(groups);
    position.word = group_word(map, position.word_group);
    position.ahead_group = first_group(rest);
    position.ahead = (rest != '0) ? group_word(map, position.ahead_group) : '0;
    position.left = rest & (rest - group_map_t'(1));
    return position;
  endfunction

  // drop the row being fed, and move up a group when the word runs dry
  function automatic scan_t scan_pop(input scan_t position, input map_t map);
    scan_t next;
    word_t word_rest;
    next = position;
    word_rest = position.word & (position.word - word_t'(1));
    if (word_rest != '0) begin
      next.word = word_rest;
    end else begin
      next.word = position.ahead;
      next.word_group = position.ahead_group;
      next.ahead_group = first_group(position.left);
      next.ahead = (position.left != '0) ? group_word(map, next.ahead_group) : '0;
      next.left = position.left & (position.left - group_map_t'(1));
    end
    return next;
  endfunction

  logic  erase_fresh [NUM_CTX];
  scan_t erase_start [NUM_CTX];

  // keep the erasure start of each context
  // The start is taken again in the first cycle of every decode, and a column taken in that
  // cycle or outside a decode goes through the count, so a stale start is never fed.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        erase_fresh[c] <= 1'b0;
      end else begin
        erase_fresh[c] <= ctx_active[c];
      end
      if (!erase_fresh[c]) begin
        erase_start[c] <= scan_prime(ctx_erase_map[c], group_flags(ctx_erase_map[c]));
      end
    end
  end

  // form the first row, its locator and the scan past it
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      fresh[c] = erase_fresh[c];
      first_row[c] = {erase_start[c].word_group, first_bit(erase_start[c].word)};
      first_locator[c] = row_locator(first_row[c]);
      rest_scan[c] = scan_pop(erase_start[c], ctx_erase_map[c]);
    end
  end

endmodule
