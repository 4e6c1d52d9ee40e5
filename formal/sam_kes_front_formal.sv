// Solver front stage proof harness, 16 rows in four groups

module sam_kes_front_formal
  import sam_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               active_in     [NUM_CTX],
    input logic        [15:0] erase_map_in  [NUM_CTX],
    input logic               flags_en_in   [NUM_CTX],
    input flag_limit_t        flag_limit_in [NUM_CTX],
    input logic               job_valid,
    input ctx_t               job_ctx,
    input logic        [15:0] job_flags,
    input logic               take
);

  localparam int Groups = 4;
  localparam int GroupBits = 4;
  localparam int Rows = Groups * GroupBits;
  localparam int RowW = $clog2(Rows);
  localparam int FrontCycles = 3;
  localparam int GroupW = $clog2(Groups);
  localparam int ScanW = 3 * GroupBits + 2 * GroupW + Groups - GroupBits;

  typedef logic [Rows-1:0] map_t;
  typedef logic [RowW-1:0] row_index_t;

  typedef enum logic [1:0] {
    MODEL_IDLE = 2'd0,
    MODEL_WAIT = 2'd1,
    MODEL_FEED = 2'd2,
    MODEL_HOLD = 2'd3
  } model_state_e;

  function automatic eps_t count_rows(input map_t map);
    eps_t total;
    total = '0;
    for (int r = 0; r < Rows; r++) begin
      total = total + eps_t'(map[r]);
    end
    return total;
  endfunction

  // Reset first, then no reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // block contexts
  logic         ctx_active     [NUM_CTX];
  map_t         ctx_erase_map  [NUM_CTX];
  eps_t         ctx_erase_count[NUM_CTX];
  logic         ctx_flags_en   [NUM_CTX];
  flag_limit_t  ctx_flag_limit [NUM_CTX];
  logic         holds          [NUM_CTX];

  // constants of the context of the job in the core, or of the job starting
  ctx_t         model_ctx;
  ctx_t         job_or_model_ctx;
  map_t         erase_map;
  logic         flags_en;
  flag_limit_t  flag_limit;

  // core model
  model_state_e model_state;
  eps_t         pops_left;
  logic         core_idle;
  logic         start;
  logic         go;
  eps_t         go_count;
  logic         go_dropped;
  row_index_t   row;
  logic         pop;
  logic         run_pop;
  logic         busy;

  // erasure start of each context
  logic             erase_fresh  [NUM_CTX];
  row_index_t       erase_row    [NUM_CTX];
  gf_t              erase_locator[NUM_CTX];
  logic [ScanW-1:0] erase_rest   [NUM_CTX];

  assign core_idle = model_state == MODEL_IDLE;
  assign start = job_valid && core_idle && rst_n;

  // A context changes only between its decodes while the solver holds no job of it, and its
  // decode ends only then. The other context is free meanwhile.
  always_ff @(posedge clk) begin
    if (start) begin
      model_ctx <= job_ctx;
    end
  end

  assign job_or_model_ctx = core_idle ? job_ctx : model_ctx;
  assign erase_map = ctx_erase_map[job_or_model_ctx];
  assign flags_en = ctx_flags_en[job_or_model_ctx];
  assign flag_limit = ctx_flag_limit[job_or_model_ctx];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    assign holds[c] = (start && job_ctx == ctx_t'(c)) || (!core_idle && model_ctx == ctx_t'(c));
    assign ctx_erase_count[c] = count_rows(ctx_erase_map[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctx_active[c] <= 1'b0;
      end else if (active_in[c] || !holds[c]) begin
        ctx_active[c] <= active_in[c];
      end
      if (!ctx_active[c] && !holds[c]) begin
        ctx_erase_map[c]  <= erase_map_in[c];
        ctx_flags_en[c]   <= flags_en_in[c];
        ctx_flag_limit[c] <= flag_limit_in[c];
      end
    end
  end

  sam_kes_start #(
      .GROUPS(Groups),
      .GROUP_BITS(GroupBits)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_active(ctx_active),
      .ctx_erase_map(ctx_erase_map),
      .fresh(erase_fresh),
      .first_row(erase_row),
      .first_locator(erase_locator),
      .rest_scan(erase_rest)
  );

  sam_kes_front #(
      .GROUPS(Groups),
      .GROUP_BITS(GroupBits)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_erase_map(ctx_erase_map),
      .ctx_erase_count(ctx_erase_count),
      .ctx_flags_en(ctx_flags_en),
      .ctx_flag_limit(ctx_flag_limit),
      .start(start),
      .start_ctx(job_ctx),
      .start_flags(job_flags),
      .core_idle(core_idle),
      .erase_fresh(erase_fresh),
      .erase_row(erase_row),
      .erase_locator(erase_locator),
      .erase_rest(erase_rest),
      .go(go),
      .go_count(go_count),
      .go_dropped(go_dropped),
      .row(row),
      .locator(),
      .pop(pop),
      .run_pop(run_pop),
      .busy(busy)
  );

  // Feed one row per cycle from the start, as the erasure steps take them, then hold the result
  assign run_pop = model_state == MODEL_FEED && pops_left != '0;
  assign pop = go ? go_count != '0 : run_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_state <= MODEL_IDLE;
      pops_left   <= '0;
    end else begin
      case (model_state)
        MODEL_IDLE: begin
          if (start) begin
            model_state <= go ? MODEL_FEED : MODEL_WAIT;
          end
        end
        MODEL_WAIT: begin
          if (go) begin
            model_state <= MODEL_FEED;
          end
        end
        MODEL_FEED: begin
          if (pops_left <= eps_t'(1)) begin
            model_state <= MODEL_HOLD;
          end
        end
        MODEL_HOLD: begin
          if (take) begin
            model_state <= MODEL_IDLE;
          end
        end
        default: model_state <= MODEL_IDLE;
      endcase
      if (go) begin
        pops_left <= (go_count != '0) ? go_count - eps_t'(1) : '0;
      end else if (pop) begin
        pops_left <= pops_left - eps_t'(1);
      end
    end
  end

  // Expected erasures of the column by the rule
  map_t union_now;
  logic union_fits;
  map_t chosen_now;
  logic dropped_now;
  map_t chosen_held;
  logic dropped_held;
  map_t fed_held;
  map_t chosen;
  logic dropped;
  map_t fed;
  logic [1:0] wait_cycles;

  assign union_now = erase_map | job_flags;
  assign union_fits = flags_en && count_rows(union_now) <= eps_t'(flag_limit);
  assign chosen_now = union_fits ? union_now : erase_map;
  assign dropped_now = flags_en && (job_flags & ~erase_map) != '0 && !union_fits;

  assign chosen = start ? chosen_now : chosen_held;
  assign dropped = start ? dropped_now : dropped_held;
  assign fed = start ? '0 : fed_held;

  always_ff @(posedge clk) begin
    if (start) begin
      chosen_held  <= chosen_now;
      dropped_held <= dropped_now;
    end
    if (start || pop) begin
      fed_held <= fed | (pop ? map_t'(1) << row : '0);
    end
    if (start) begin
      wait_cycles <= '0;
    end else if (model_state == MODEL_WAIT) begin
      wait_cycles <= wait_cycles + 2'd1;
    end
  end

  // The count, the dropped bit and the rows fed follow the rule
  always_comb begin
    if (rst_n) begin
      if (go) begin
        assert (go_count == count_rows(chosen));
        assert (go_dropped == dropped);
        assert (start || model_state == MODEL_WAIT);
      end
      if (pop) begin
        assert (chosen[row]);
        assert (!fed[row]);
      end
      if (model_state == MODEL_HOLD) begin
        assert (fed_held == chosen_held);
      end
      if (model_state == MODEL_WAIT) begin
        assert (go == (wait_cycles == 2'(FrontCycles - 1)));
        assert (busy);
      end
    end
  end

  // Helper invariants for the induction, on the front stage's registers

  typedef logic [GroupBits-1:0] word_t;
  typedef logic [GroupW-1:0] group_t;
  typedef logic [Groups-1:0] group_map_t;

  function automatic word_t group_word(input map_t map, input group_t group);
    return map[group*GroupBits+:GroupBits];
  endfunction

  function automatic group_map_t group_flags(input map_t map);
    group_map_t groups;
    for (int g = 0; g < Groups; g++) begin
      groups[g] = |map[g*GroupBits+:GroupBits];
    end
    return groups;
  endfunction

  function automatic map_t place(input word_t word, input group_t group);
    return map_t'(word) << (group * GroupBits);
  endfunction

  // A scan position holds exactly the rows left, as a word, a whole next group and whole
  // nonempty groups of the map, each group once
  function automatic logic scan_holds(input logic [ScanW-1:0] position, input map_t map,
                                      input map_t rows_left);
    word_t      word;
    group_t     word_group;
    word_t      ahead;
    group_t     ahead_group;
    group_map_t left;
    map_t       rows;
    {word, word_group, ahead, ahead_group, left} = position;
    rows = place(word, word_group) | place(ahead, ahead_group);
    for (int g = 0; g < Groups; g++) begin
      if (left[g]) begin
        rows = rows | place(group_word(map, group_t'(g)), group_t'(g));
      end
    end
    return rows == rows_left && (word != '0 || ahead == '0) && (ahead != '0 || left == '0)
        && (ahead == '0 || (ahead_group != word_group && ahead == group_word(
        map, ahead_group
    ))) && (word & ~group_word(
        map, word_group
    )) == '0 && (left & ~group_flags(
        map
    )) == '0 && !left[word_group] && !left[ahead_group];
  endfunction

  logic [1:0] front_state;
  map_t       union_map;
  map_t       rule_chosen;
  logic       rule_dropped;
  logic       rule_fits;
  map_t       scan_map;
  map_t       rows_left;

  assign front_state = u_front.state;
  assign union_map = u_front.union_map;
  assign rule_fits = flags_en && count_rows(union_map) <= eps_t'(flag_limit);
  assign rule_chosen = rule_fits ? union_map : erase_map;
  assign rule_dropped = flags_en && (union_map & ~erase_map) != '0 && !rule_fits;
  assign scan_map = u_front.scan_union ? union_map : erase_map;
  assign rows_left = chosen_held & ~fed_held;

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (u_start.erase_fresh[c] || (model_state != MODEL_IDLE && model_ctx == ctx_t'(c))) begin
          assert (scan_holds(u_start.erase_start[c], ctx_erase_map[c], ctx_erase_map[c]));
        end
      end
      if (model_state != MODEL_IDLE) begin
        assert (u_front.run_ctx == model_ctx);
      end
      assert ((model_state == MODEL_WAIT) == (front_state != 2'd0));
      if (model_state == MODEL_WAIT) begin
        assert (wait_cycles == front_state - 2'd1);
        assert (u_front.union_extra == (flags_en && (union_map & ~erase_map) != '0));
        assert (chosen_held == rule_chosen && dropped_held == rule_dropped);
      end
      if (front_state == 2'd2) begin
        assert (u_front.union_groups == group_flags(union_map));
        for (int g = 0; g < Groups; g++) begin
          assert (u_front.part[g] == 3'(count_rows(map_t'(group_word(union_map, group_t'(g))))));
        end
      end
      if (front_state == 2'd3) begin
        assert (u_front.use_union == rule_fits);
        assert (u_front.chosen_count == count_rows(chosen_held));
        assert (u_front.chosen_dropped == dropped_held);
        if (u_front.use_union) begin
          assert (u_front.scan_union);
          assert (scan_holds(u_front.scan, union_map, union_map));
        end
      end
      if (model_state == MODEL_WAIT) begin
        assert (fed_held == '0);
      end
      if (model_state == MODEL_FEED || model_state == MODEL_HOLD) begin
        assert ((fed_held & ~chosen_held) == '0);
      end
      if (model_state == MODEL_FEED) begin
        assert (count_rows(rows_left) == pops_left);
        if (pops_left != '0) begin
          assert (chosen_held == scan_map);
          assert (scan_holds(u_front.scan, scan_map, rows_left));
        end
      end
    end
  end

  // Reach a union over three groups, a dropped column, a long start from E, the last row and a
  // fast start of context 1 while context 0 decodes another map
  always_comb begin
    if (rst_n) begin
      cover (go && !start && go_count >= eps_t'(9) && !dropped);
      cover (go && go_dropped && go_count != '0);
      cover (go && start && go_count >= eps_t'(6));
      cover (pop && row == row_index_t'(Rows - 1) && !start && fed_held != '0);
      cover (go && start && job_ctx == 1'b1 && ctx_active[0] && go_count >= eps_t'(3)
             && ctx_erase_map[0] != ctx_erase_map[1]);
    end
  end

endmodule
