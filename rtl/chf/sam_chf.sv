// Chien search and Forney evaluator

module sam_chf
  import sam_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sam_keyeq_if.sink     key,
          sam_corr_if.source    corr_buf,
          sam_corr_if.source    corr_row,
          sam_verdict_if.source verdict,
          sam_stat_if.chien     stat
);

  localparam int Lanes = 16;
  localparam int LaneCountW = $clog2(Lanes) + 1;
  localparam int NumPages = 2;
  localparam int ListDepth = NUM_CSYN;
  localparam int ListW = $clog2(ListDepth);

  typedef logic [5:0] count_t;
  typedef logic [ListW-1:0] list_index_t;
  typedef logic [LaneCountW-1:0] lane_count_t;

  typedef enum logic [1:0] {
    PAGE_FREE  = 2'd0,
    PAGE_FILL  = 2'd1,
    PAGE_CLOSE = 2'd2,
    PAGE_READY = 2'd3
  } page_state_e;

  typedef struct packed {
    row_t row;
    gf_t  value;
  } entry_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
  } rotate_item_t;

  // find the locator degree
  function automatic len_t poly_degree(input lambda_t poly);
    len_t degree;
    degree = '0;
    for (int k = 1; k <= NUM_CSYN; k++) begin
      if (poly[k] != 8'h00) begin
        degree = len_t'(k);
      end
    end
    return degree;
  endfunction

  // column pages
  page_state_e  page_state       [ NumPages];
  col_t         page_col         [ NumPages];
  slot_t        page_slot        [ NumPages];
  ctx_t         page_ctx         [ NumPages];
  len_t         page_len         [ NumPages];
  eps_t         page_eps         [ NumPages];
  logic         page_dropped     [ NumPages];
  len_t         page_degree      [ NumPages];
  gf_t          page_s0          [ NumPages];
  count_t       page_fill        [ NumPages];
  count_t       page_roots       [ NumPages];
  gf_t          page_sum         [ NumPages];
  entry_t       page_list        [ NumPages] [ListDepth];
  logic         page_ok          [ NumPages];
  gf_t          page_ext         [ NumPages];
  count_t       page_items       [ NumPages];

  logic         fill_page;
  logic         release_page;
  count_t       release_index;

  // search results
  logic         key_accept;
  logic         search_can_start;
  logic         search_active;
  logic         found_valid;
  logic         found_tag;
  logic         found_last;
  lane_count_t  found_count;
  lane_count_t  found_roots;
  gf_t          found_sum;
  row_t         found_row        [    Lanes];
  gf_t          found_value      [    Lanes];

  // page verdicts
  logic         close_any;
  logic         page_closing     [ NumPages];
  logic         close_ok         [ NumPages];
  gf_t          close_ext        [ NumPages];
  count_t       close_items      [ NumPages];

  // release
  logic         buf_valid;
  logic         row_valid;
  row_t         out_row;
  gf_t          out_value;
  col_t         out_col;
  slot_t        out_slot;
  ctx_t         out_ctx;
  logic         out_free;
  logic         current_ready;
  logic         current_done;
  logic         next_page;
  logic         finish;
  logic         load_current;
  logic         load_next;
  logic         load_page;
  count_t       load_index;
  entry_t       load_entry;
  logic         verdict_valid;
  col_t         verdict_col;
  slot_t        verdict_slot;
  ctx_t         verdict_ctx;
  logic         verdict_ok;
  count_t       verdict_num;
  logic         verdict_dropped;

  rotate_item_t rotated          [ListDepth];

  // accept keys
  assign key.ready  = rst_n && page_state[fill_page] == PAGE_FREE && search_can_start;
  assign key_accept = key.valid && key.ready;

  sam_chf_search #(
      .Lanes(Lanes)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .start(key_accept),
      .start_tag(fill_page),
      .start_lambda(key.lambda),
      .start_omega(key.omega),
      .can_start(search_can_start),
      .active(search_active),
      .found_valid(found_valid),
      .found_tag(found_tag),
      .found_last(found_last),
      .found_count(found_count),
      .found_roots(found_roots),
      .found_sum(found_sum),
      .found_row(found_row),
      .found_value(found_value)
  );

  // rotate a group to its page position
  always_comb begin
    rotate_item_t stage[ListDepth];
    list_index_t  base;
    base = page_fill[found_tag][ListW-1:0];
    for (int i = 0; i < ListDepth; i++) begin
      rotated[i] = '0;
      if (i < Lanes) begin
        rotated[i].valid = lane_count_t'(i) < found_count;
        rotated[i].entry = '{row: found_row[i], value: found_value[i]};
      end
    end
    for (int b = 0; b < ListW; b++) begin
      for (int i = 0; i < ListDepth; i++) begin
        stage[i] = base[b] ? rotated[(i+ListDepth-(1<<b))%ListDepth] : rotated[i];
      end
      rotated = stage;
    end
  end

  // write the page lists
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPages; p++) begin
      if (found_valid && found_tag == 1'(p)) begin
        for (int i = 0; i < ListDepth; i++) begin
          if (rotated[i].valid) begin
            page_list[p][i] <= rotated[i].entry;
          end
        end
      end
    end
  end

  // judge the closing page
  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      logic fits;
      logic exact;
      logic extended;
      gf_t  ext_value;
      fits = {1'b0, page_len[p], 1'b0} <= 8'(NUM_CSYN) + 8'(page_eps[p]);
      exact = page_len[p] == page_degree[p];
      extended = page_len[p] == page_degree[p] + len_t'(1);
      ext_value = page_s0[p] ^ page_sum[p];
      page_closing[p] = page_state[p] == PAGE_CLOSE;
      close_ok[p] = fits && (exact || extended) && page_roots[p] == count_t'(page_degree[p])
          && !(exact && ext_value != 8'h00);
      close_ext[p] = ext_value;
      if (!close_ok[p]) begin
        close_items[p] = '0;
      end else if (extended && ext_value != 8'h00) begin
        close_items[p] = page_fill[p] + count_t'(1);
      end else begin
        close_items[p] = page_fill[p];
      end
    end
    close_any = page_closing[0] || page_closing[1];
  end

  // count and close the pages
  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPages; p++) begin
      if (key_accept && fill_page == 1'(p)) begin
        page_col[p] <= key.col;
        page_slot[p] <= key.slot;
        page_ctx[p] <= key.ctx;
        page_len[p] <= key.len;
        page_eps[p] <= key.eps;
        page_dropped[p] <= key.dropped;
        page_degree[p] <= poly_degree(key.lambda);
        page_s0[p] <= key.s0;
        page_fill[p] <= '0;
        page_roots[p] <= '0;
        page_sum[p] <= '0;
      end else if (found_valid && found_tag == 1'(p)) begin
        page_fill[p]  <= page_fill[p] + count_t'(found_count);
        page_roots[p] <= page_roots[p] + count_t'(found_roots);
        page_sum[p]   <= page_sum[p] ^ found_sum;
      end
      if (page_closing[p]) begin
        page_ok[p] <= close_ok[p];
        page_ext[p] <= close_ext[p];
        page_items[p] <= close_items[p];
      end
    end
  end

  // release corrections in page order
  // The next page loads its first correction in the cycle the current page ends, so back-to-back
  // columns release one correction per cycle with no gap for the verdict.
  assign next_page = !release_page;
  assign out_free = (!buf_valid || corr_buf.ready) && (!row_valid || corr_row.ready);
  assign current_ready = page_state[release_page] == PAGE_READY;
  assign current_done = release_index == page_items[release_page];
  assign finish = current_ready && current_done && out_free;
  assign load_current = current_ready && !current_done && out_free;
  assign load_next = finish && page_state[next_page] == PAGE_READY && page_items[next_page] != '0;
  // Select the entry by the page state alone and let out_free only enable the load, which keeps
  // the ready of the buffer and the row unit off the list select.
  assign load_page = (current_ready && current_done) ? next_page : release_page;
  assign load_index = (current_ready && current_done) ? '0 : release_index;

  always_comb begin
    if (load_index < page_fill[load_page]) begin
      load_entry = page_list[load_page][load_index[ListW-1:0]];
    end else begin
      load_entry = '{row: row_t'(EXT_ROW), value: page_ext[load_page]};
    end
  end

  // load the output registers
  always_ff @(posedge clk) begin
    if (load_current || load_next) begin
      out_row   <= load_entry.row;
      out_value <= load_entry.value;
      out_col   <= page_col[load_page];
      out_slot  <= page_slot[load_page];
      out_ctx   <= page_ctx[load_page];
    end
    if (finish) begin
      verdict_col <= page_col[release_page];
      verdict_slot <= page_slot[release_page];
      verdict_ctx <= page_ctx[release_page];
      verdict_ok <= page_ok[release_page];
      verdict_num <= page_items[release_page];
      verdict_dropped <= page_dropped[release_page];
    end
  end

  // step the control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPages; p++) begin
        page_state[p] <= PAGE_FREE;
      end
      fill_page <= 1'b0;
      release_page <= 1'b0;
      release_index <= '0;
      buf_valid <= 1'b0;
      row_valid <= 1'b0;
      verdict_valid <= 1'b0;
    end else begin
      if (key_accept) begin
        page_state[fill_page] <= PAGE_FILL;
        fill_page <= !fill_page;
      end
      if (found_valid && found_last) begin
        page_state[found_tag] <= PAGE_CLOSE;
      end
      for (int p = 0; p < NumPages; p++) begin
        if (page_closing[p]) begin
          page_state[p] <= PAGE_READY;
        end
      end
      if (finish) begin
        page_state[release_page] <= PAGE_FREE;
        release_page <= next_page;
      end

      if (load_next) begin
        release_index <= count_t'(1);
      end else if (finish) begin
        release_index <= '0;
      end else if (load_current) begin
        release_index <= release_index + count_t'(1);
      end

      if (load_current || load_next) begin
        buf_valid <= 1'b1;
        row_valid <= 1'b1;
      end else begin
        if (corr_buf.ready) begin
          buf_valid <= 1'b0;
        end
        if (corr_row.ready) begin
          row_valid <= 1'b0;
        end
      end
      verdict_valid <= finish;
    end
  end

  // drive the outputs
  assign corr_buf.valid = buf_valid;
  assign corr_buf.slot = out_slot;
  assign corr_buf.ctx = out_ctx;
  assign corr_buf.row = out_row;
  assign corr_buf.col = out_col;
  assign corr_buf.value = out_value;
  assign corr_row.valid = row_valid;
  assign corr_row.slot = out_slot;
  assign corr_row.ctx = out_ctx;
  assign corr_row.row = out_row;
  assign corr_row.col = out_col;
  assign corr_row.value = out_value;

  assign verdict.valid = verdict_valid;
  assign verdict.col = verdict_col;
  assign verdict.ok = verdict_ok;
  assign verdict.num_corr = verdict_num;
  assign verdict.dropped = verdict_dropped;
  assign verdict.slot = verdict_slot;
  assign verdict.ctx = verdict_ctx;

  // report activity
  assign stat.chf_active = search_active || found_valid || close_any || load_current || load_next
      || finish;

endmodule
