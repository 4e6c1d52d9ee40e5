// Erasure front stage of one solver

module sam_kes_front
  import sam_pkg::*;
#(
    parameter int GROUPS = 16,
    parameter int GROUP_BITS = 16
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic        [                   GROUPS*GROUP_BITS-1:0] ctx_erase_map   [NUM_CTX],
    input  eps_t                                                   ctx_erase_count [NUM_CTX],
    input  logic                                                   ctx_flags_en    [NUM_CTX],
    input  flag_limit_t                                            ctx_flag_limit  [NUM_CTX],
    input  logic                                                   start,
    input  ctx_t                                                   start_ctx,
    input  logic        [                   GROUPS*GROUP_BITS-1:0] start_flags,
    input  logic                                                   core_idle,
    input  logic                                                   erase_fresh     [NUM_CTX],
    input  logic        [   $clog2(GROUPS)+$clog2(GROUP_BITS)-1:0] erase_row       [NUM_CTX],
    input  gf_t                                                    erase_locator   [NUM_CTX],
    input  logic        [2*GROUP_BITS+2*$clog2(GROUPS)+GROUPS-1:0] erase_rest      [NUM_CTX],
    output logic                                                   go,
    output eps_t                                                   go_count,
    output logic                                                   go_dropped,
    output logic        [   $clog2(GROUPS)+$clog2(GROUP_BITS)-1:0] row,
    output gf_t                                                    locator,
    input  logic                                                   pop,
    input  logic                                                   run_pop,
    output logic                                                   busy
);

  localparam int Rows = GROUPS * GROUP_BITS;
  localparam int GroupW = $clog2(GROUPS);
  localparam int BitW = $clog2(GROUP_BITS);
  localparam int PartW = $clog2(GROUP_BITS + 1);
  localparam int TotalW = $clog2(Rows + 1);

  typedef logic [Rows-1:0] map_t;
  typedef logic [GROUP_BITS-1:0] word_t;
  typedef logic [GROUPS-1:0] group_map_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [BitW-1:0] bit_t;
  typedef logic [PartW-1:0] part_t;
  typedef logic [TotalW-1:0] total_t;
  typedef logic [GroupW+BitW-1:0] index_t;

  // scan position: the word being fed, the next word and the groups not yet fetched
  typedef struct packed {
    word_t      word;
    group_t     word_group;
    word_t      ahead;
    group_t     ahead_group;
    group_map_t left;
  } scan_t;

  typedef enum logic [1:0] {
    FRONT_IDLE  = 2'd0,
    FRONT_COUNT = 2'd1,
    FRONT_SUM   = 2'd2,
    FRONT_READY = 2'd3
  } front_state_e;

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

  // set bits of a word
  function automatic part_t count_word(input word_t word);
    part_t total;
    total = '0;
    for (int b = 0; b < GROUP_BITS; b++) begin
      total = total + part_t'(word[b]);
    end
    return total;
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

  // flags outside the map of each context
  logic         outside_of     [NUM_CTX];

  // constants of the selected context
  ctx_t         run_ctx;
  ctx_t         sel_ctx;
  map_t         erase_map;
  eps_t         erase_count;
  logic         flags_en;
  flag_limit_t  flag_limit;

  // front control
  front_state_e state;
  logic         fast;
  logic         flags_outside;

  // union and count
  map_t         union_map;
  logic         union_extra;
  part_t        part           [GROUPS];
  group_map_t   union_groups;
  total_t       union_total;
  logic         choose_union;
  logic         use_union;
  eps_t         chosen_count;
  logic         chosen_dropped;

  // scan
  scan_t        scan;
  logic         scan_union;
  logic         from_erase;
  scan_t        start_popped;
  scan_t        scan_popped;
  logic         scan_step;
  index_t       start_row;
  index_t       scan_row;

  // Select the context of the new job while the core is idle and the held one after, because
  // a fast start feeds its first row in the cycle of the start.
  always_ff @(posedge clk) begin
    if (start) begin
      run_ctx <= start_ctx;
    end
  end

  assign sel_ctx     = core_idle ? start_ctx : run_ctx;
  assign erase_map   = ctx_erase_map[sel_ctx];
  assign erase_count = ctx_erase_count[sel_ctx];
  assign flags_en    = ctx_flags_en[sel_ctx];
  assign flag_limit  = ctx_flag_limit[sel_ctx];

  // choose the path of a new column
  // Test the flags against both maps and select the bit, to keep the context select off the
  // wide compare.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      outside_of[c] = |(start_flags & ~ctx_erase_map[c]);
    end
  end

  assign flags_outside = outside_of[sel_ctx];
  assign fast = erase_fresh[sel_ctx] && !(flags_en && flags_outside);

  // count the union
  always_comb begin
    union_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      union_total = union_total + total_t'(part[g]);
    end
  end

  assign choose_union = flags_en && union_total <= total_t'(flag_limit);

  always_ff @(posedge clk) begin
    if (start && !fast) begin
      union_map   <= erase_map | start_flags;
      union_extra <= flags_en && flags_outside;
    end
    if (state == FRONT_COUNT) begin
      for (int g = 0; g < GROUPS; g++) begin
        part[g] <= count_word(union_map[g*GROUP_BITS+:GROUP_BITS]);
      end
      union_groups <= group_flags(union_map);
    end
    if (state == FRONT_SUM) begin
      chosen_count   <= choose_union ? eps_t'(union_total) : erase_count;
      chosen_dropped <= union_extra && !choose_union;
    end
  end

  // step the front control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FRONT_IDLE;
      use_union <= 1'b0;
      scan_union <= 1'b0;
    end else begin
      if (state == FRONT_SUM) begin
        use_union  <= choose_union;
        scan_union <= 1'b1;
      end else if (pop && from_erase) begin
        scan_union <= 1'b0;
      end

      case (state)
        FRONT_IDLE: begin
          if (start && !fast) begin
            state <= FRONT_COUNT;
          end
        end
        FRONT_COUNT: state <= FRONT_SUM;
        FRONT_SUM:   state <= FRONT_READY;
        FRONT_READY: state <= FRONT_IDLE;
        default:     state <= FRONT_IDLE;
      endcase
    end
  end

  // start the core
  assign go = (start && fast) || state == FRONT_READY;
  assign go_count = (state == FRONT_READY) ? chosen_count : erase_count;
  assign go_dropped = (state == FRONT_READY) && chosen_dropped;

  // feed the erasure rows
  // The first row of the erasure start is fed straight from its register when a column starts
  // on that map, and every later row comes from the scan.
  assign from_erase = core_idle || (state == FRONT_READY && !use_union);

  // Step both sources so that the choice comes last. The erasure start of each context comes
  // stepped past its first row.
  assign start_popped = erase_rest[sel_ctx];
  assign scan_popped = scan_pop(scan, scan_union ? union_map : erase_map);

  // Look up the locators of both rows, so that the choice of the source comes last.
  assign start_row = erase_row[sel_ctx];
  assign scan_row = {scan.word_group, first_bit(scan.word)};
  assign row = from_erase ? start_row : scan_row;
  assign locator = from_erase ? erase_locator[sel_ctx] : row_locator(scan_row);

  // Step the scan while the core is idle as well, where it starts from the erasure start and is
  // not read before a start, so that a fast start does not wait for the late go.
  assign scan_step = core_idle || (state == FRONT_READY && chosen_count != '0) || run_pop;

  always_ff @(posedge clk) begin
    if (state == FRONT_SUM) begin
      scan <= scan_prime(union_map, union_groups);
    end else if (scan_step) begin
      scan <= from_erase ? start_popped : scan_popped;
    end
  end

  // report activity
  assign busy = state != FRONT_IDLE;

endmodule
