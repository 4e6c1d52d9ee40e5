// Written block table

module sam_fmt_table
  import sam_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [DEADLINE_W-1:0] cfg_deadline,
    input  logic        [DEADLINE_W-1:0] cfg_vfy_timeout,
    input  retry_t                       cfg_retry_limit,
    // verify rows
    input  logic                         end_valid,
    input  row_t                         end_row,
    input  blk_t                         end_block,
    input  logic                         end_exact,
    // distributor events
    input  logic                         alloc,
    input  slot_t                        alloc_slot,
    input  blk_t                         alloc_block,
    input  logic                         last_valid,
    input  slot_t                        last_slot,
    input  host_flags_t                  last_flags,
    input  logic                         sent_valid,
    input  slot_t                        sent_slot,
    input  row_t                         sent_row,
    input  logic                         sent_rewrite,
    input  logic                         pop,
    input  slot_t                        pop_slot,
    input  row_t                         pop_row,
    input  retry_t                       pop_count,
    output logic                         pop_allow,
    input  logic        [ NUM_SLOTS-1:0] reading,
    output logic        [ NUM_SLOTS-1:0] free_map,
    // rewrite queue
    output logic                         push,
    output slot_t                        push_slot,
    output blk_t                         push_block,
    output row_t                         push_row,
    output retry_t                       push_count,
    input  logic                         rwq_full,
    output logic        [ NUM_SLOTS-1:0] purge,
    // descriptors and events
    output logic                         desc_valid,
    input  logic                         desc_ready,
    output slot_t                        desc_slot,
    output desc_t                        desc_data,
    output logic                         wrec_valid,
    output logic        [         127:0] wrec,
    output logic                         vfy_bad,
    output logic                         rwq_ovf,
    output logic                         full_rewrite,
    output logic                         vfy_discard,
    output logic                         walk_busy
);

  // A slot number can name an entry past the sixth, so clamp it before it indexes a slot table.
  // The slot range assertion of the checker shows that the clamp never acts.
  function automatic slot_t slot_index(input slot_t slot);
    return (slot < slot_t'(NUM_SLOTS)) ? slot : slot_t'(0);
  endfunction

  // Held blocks started within six of each other, so four bits tell ahead from behind.
  localparam int START_W = 4;
  localparam int VCOUNT_W = $clog2(NUM_ROWS + 1);
  localparam int RETRY_ADDR_W = $clog2(2048);
  localparam int ORDER_W = $clog2(NUM_SLOTS);

  typedef logic [DEADLINE_W-1:0] timer_t;
  typedef logic [VCOUNT_W-1:0] vcount_t;
  typedef logic [START_W-1:0] start_t;

  typedef struct packed {
    logic overflow;
    logic retry;
    logic deadline;
  } reason_t;

  // per-slot state
  logic        [   NUM_SLOTS-1:0] held;
  blk_t                           block_of         [NUM_SLOTS];
  logic        [   NUM_SLOTS-1:0] done;
  logic        [   NUM_SLOTS-1:0] flagged;
  logic        [   NUM_SLOTS-1:0] closed;
  logic        [   NUM_SLOTS-1:0] ended;
  logic        [   NUM_SLOTS-1:0] stream_close;
  logic        [   NUM_SLOTS-1:0] purged;
  reason_t                        reason           [NUM_SLOTS];
  host_flags_t                    host_flags       [NUM_SLOTS];
  logic        [   NUM_SLOTS-1:0] all_sent;
  logic        [   NUM_SLOTS-1:0] stream_closed;
  logic        [   NUM_SLOTS-1:0] timeout_close;
  logic        [   NUM_SLOTS-1:0] close_now;
  row_map_t                       close_rows       [NUM_SLOTS];
  row_map_t                       judged;
  start_t                         start_of         [NUM_SLOTS];
  start_t                         start_next;
  logic        [   NUM_SLOTS-1:0] deadline_run;
  timer_t                         deadline_count   [NUM_SLOTS];
  logic        [   NUM_SLOTS-1:0] timeout_armed;
  timer_t                         timeout_count    [NUM_SLOTS];
  wcount_t                        rewrites         [NUM_SLOTS];
  wcount_t                        bad_rows         [NUM_SLOTS];
  vcount_t                        verified_rows    [NUM_SLOTS];

  // per-row maps
  row_map_t                       verified         [NUM_SLOTS];
  row_map_t                       queued           [NUM_SLOTS];
  row_map_t                       rewritten        [NUM_SLOTS];

  // verify lookup
  logic                           look_valid;
  logic                           look_hit;
  slot_t                          look_slot;
  row_t                           look_row;
  logic                           look_exact;
  start_t                         look_start;
  logic                           hit_now;
  slot_t                          hit_slot;

  // rows of closed windows on their way to the queue
  logic                           walk_take;
  slot_t                          walk_slot;
  row_t                           walk_row;
  logic        [   NUM_SLOTS-1:0] close_busy;

  // request stage
  logic                           req_vfy;
  slot_t                          req_slot;
  row_t                           req_row;
  logic                           req_held;
  logic                           req_verified;
  logic                           req_queued;
  logic                           req_ended;
  logic                           set_verified;
  logic                           req_bad;
  logic                           req_queue;
  logic                           mark_queued;
  logic                           done_set;

  // retry count read and queue decision
  logic                           s1_valid;
  slot_t                          s1_slot;
  row_t                           s1_row;
  blk_t                           s1_block;
  logic                           s2_valid;
  slot_t                          s2_slot;
  logic        [   NUM_SLOTS-1:0] s2_open;
  row_t                           s2_row;
  blk_t                           s2_block;
  logic                           s2_forward;
  retry_t                         s2_forward_count;
  logic                           s2_rewritten;
  retry_t                         s2_count;
  logic                           s2_live;
  logic                           s2_retry;
  logic                           s2_overflow;
  logic                           pend_valid;
  slot_t                          pend_slot;
  row_t                           pend_row;
  retry_t                         pend_count;
  logic                           pend_commit;
  logic                           ram_ce;
  logic                           ram_we;
  logic        [RETRY_ADDR_W-1:0] ram_addr;
  retry_t                         ram_wdata;
  retry_t                         ram_rdata;

  // flags of this cycle
  logic        [   NUM_SLOTS-1:0] expired;
  slot_t                          expired_slot;
  logic                           expired_any;
  logic                           flag_now;
  slot_t                          flag_slot;
  reason_t                        flag_reason;

  // hand-off order
  slot_t                          order            [NUM_SLOTS];
  logic        [     ORDER_W-1:0] order_write;
  logic        [     ORDER_W-1:0] order_read;
  logic        [       ORDER_W:0] order_count;
  slot_t                          order_head;
  logic                           head_ready;
  logic                           desc_fire;

  assign free_map = ~held;
  assign closed = done | flagged;
  assign purge = closed;

  // stream close, a verify row of a held block started two or more blocks later
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      start_t ahead;
      ahead = look_start - start_of[slot];
      stream_close[slot] = look_valid && req_held && held[slot] && all_sent[slot] &&
          !stream_closed[slot] && !closed[slot] && ahead >= start_t'(2) && !ahead[START_W-1];
    end
  end

  // timeout close
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      timeout_close[slot] = timeout_armed[slot] && !closed[slot] &&
          timeout_count[slot] >= cfg_vfy_timeout;
    end
  end

  // A verify row judged in the close cycle keeps its own outcome, so the close leaves its row out.
  always_comb begin
    judged = '0;
    judged[look_row] = look_valid && look_hit;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      close_now[slot] = stream_close[slot] || timeout_close[slot];
      close_rows[slot] = ~(verified[slot] | queued[slot] |
                           (look_slot == slot_t'(slot) ? judged : '0));
    end
  end

  // find the held block of a verify row
  always_comb begin
    hit_now  = 1'b0;
    hit_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (held[slot] && block_of[slot] == end_block) begin
        hit_now  = 1'b1;
        hit_slot = slot_t'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
    end else begin
      look_valid <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    look_hit   <= hit_now;
    look_slot  <= hit_slot;
    look_row   <= end_row;
    look_exact <= end_exact;
    look_start <= start_of[slot_index(hit_slot)];
  end

  // rows of closed windows, one per cycle in which no verify row is judged
  sam_fmt_close #(
      .START_W(START_W)
  ) u_close (
      .clk(clk),
      .rst_n(rst_n),
      .close(close_now),
      .select(close_rows),
      .alloc(alloc),
      .alloc_slot(alloc_slot),
      .start_of(start_of),
      .start_next(start_next),
      .yield(look_valid),
      .take(walk_take),
      .take_slot(walk_slot),
      .take_row(walk_row),
      .busy(close_busy),
      .active(walk_busy)
  );

  // request stage: a verify row, or a row of a closed window
  assign req_vfy = look_valid;
  assign req_slot = look_valid ? look_slot : walk_slot;
  assign req_row = look_valid ? look_row : walk_row;
  assign req_held = look_valid ? (look_hit && held[slot_index(
      look_slot
  )]) : held[slot_index(
      walk_slot
  )];

  // Read and write the verify row's own bits by its registered slot and row. Only verify rows use
  // them, and the choice of the request would otherwise sit in front of the 256-row select.
  assign req_verified = verified[slot_index(look_slot)][look_row];
  assign req_queued = queued[slot_index(look_slot)][look_row];
  assign req_ended = closed[slot_index(req_slot)];

  // The rows of a close were marked queued in the close cycle. Each is counted and pushed here,
  // even when its exact copy or the block end came in between.
  assign vfy_discard = look_valid && !req_held;
  assign set_verified = req_vfy && req_held && !req_verified && look_exact && !req_ended;
  assign req_bad = req_vfy ? (req_held && !req_verified && !look_exact) : walk_take;
  assign req_queue = req_vfy ? (req_bad && !req_queued && !req_ended) : (walk_take && !req_ended);

  // Mark the row without looking at its own queued bit. A row already marked stays marked, and
  // the 256-row select of that bit stays off the path into the map.
  assign mark_queued = req_bad && !req_ended;
  assign done_set = set_verified && verified_rows[slot_index(look_slot)] == vcount_t'(NUM_ROWS - 1);
  assign vfy_bad = req_bad;

  // retry count of the row, read while its queue decision waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= req_queue;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_slot <= req_slot;
    s1_row <= req_row;
    s1_block <= block_of[slot_index(req_slot)];
    s2_slot <= s1_slot;
    s2_row <= s1_row;
    s2_block <= s1_block;
    s2_forward <= pend_valid && pend_slot == s1_slot && pend_row == s1_row;
    s2_forward_count <= pend_count;
    s2_rewritten <= rewritten[slot_index(s1_slot)][s1_row];
  end

  // The count of a sent rewrite is written when no decision reads the RAM.
  assign pend_commit = pend_valid && !s1_valid;
  assign pop_allow = !pend_valid;
  assign ram_ce = s1_valid || pend_commit;
  assign ram_we = !s1_valid;
  assign ram_addr = s1_valid ? {s1_slot, s1_row} : {pend_slot, pend_row};
  assign ram_wdata = pend_count;

  sam_ram_sp #(
      .DEPTH(2048),
      .WIDTH(RETRY_W)
  ) u_retry (
      .clk(clk),
      .ce(ram_ce),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (pop) begin
      pend_valid <= 1'b1;
    end else if (pend_commit || (alloc && alloc_slot == pend_slot)) begin
      pend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      pend_slot  <= pop_slot;
      pend_row   <= pop_row;
      pend_count <= (pop_count == '1) ? pop_count : pop_count + 1'b1;
    end
  end

  assign s2_count = s2_forward ? s2_forward_count : (s2_rewritten ? ram_rdata : '0);

  // Judge every slot against the row's block first, so that its slot only selects the outcome.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      s2_open[slot] = held[slot] && block_of[slot] == s2_block && !closed[slot];
    end
  end

  assign s2_live = s2_valid && s2_open[slot_index(s2_slot)];
  assign s2_retry = s2_live && s2_count >= cfg_retry_limit;
  assign s2_overflow = s2_live && !s2_retry && rwq_full;

  assign push = s2_live && !s2_retry && !rwq_full;
  assign push_slot = s2_slot;
  assign push_block = s2_block;
  assign push_row = s2_row;
  assign push_count = s2_count;
  assign rwq_ovf = s2_overflow;

  // slot deadlines
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      expired[slot] = deadline_run[slot] && !closed[slot] && cfg_deadline != '0 &&
          deadline_count[slot] >= cfg_deadline;
    end
    expired_any  = expired != '0;
    expired_slot = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (expired[slot]) begin
        expired_slot = slot_t'(slot);
      end
    end
  end

  // One block is flagged per cycle. A deadline of another block waits for the next cycle.
  always_comb begin
    flag_now = 1'b0;
    flag_slot = '0;
    flag_reason = '0;
    if (s2_retry || s2_overflow) begin
      flag_now = 1'b1;
      flag_slot = s2_slot;
      flag_reason.retry = s2_retry;
      flag_reason.overflow = s2_overflow;
      flag_reason.deadline = expired_any && expired[slot_index(s2_slot)];
    end else if (expired_any) begin
      flag_now = 1'b1;
      flag_slot = expired_slot;
      flag_reason.deadline = 1'b1;
    end
    if (done_set && look_slot == flag_slot) begin
      flag_now = 1'b0;
    end
  end

  assign full_rewrite = flag_now;

  // per-slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      done <= '0;
      flagged <= '0;
      ended <= '0;
      purged <= '0;
      all_sent <= '0;
      stream_closed <= '0;
      deadline_run <= '0;
      start_next <= '0;
      timeout_armed <= '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        block_of[slot] <= '0;
        start_of[slot] <= '0;
        reason[slot] <= '0;
        host_flags[slot] <= '0;
        deadline_count[slot] <= '0;
        timeout_count[slot] <= '0;
        rewrites[slot] <= '0;
        bad_rows[slot] <= '0;
        verified_rows[slot] <= '0;
        verified[slot] <= '0;
        queued[slot] <= '0;
        rewritten[slot] <= '0;
      end
    end else begin
      ended  <= closed;
      purged <= ended;
      if (alloc) begin
        start_next <= start_next + 1'b1;
      end

      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        // timers
        if (deadline_run[slot] && !closed[slot] && deadline_count[slot] != '1) begin
          deadline_count[slot] <= deadline_count[slot] + 1'b1;
        end
        if (timeout_armed[slot]) begin
          if (closed[slot]) begin
            timeout_armed[slot] <= 1'b0;
          end else if (timeout_close[slot]) begin
            timeout_armed[slot] <= 1'b0;
          end else begin
            timeout_count[slot] <= timeout_count[slot] + 1'b1;
          end
        end

        if (stream_close[slot]) begin
          stream_closed[slot] <= 1'b1;
        end
        if (close_now[slot]) begin
          queued[slot] <= queued[slot] | close_rows[slot];
        end

        // rows sent on the write channel
        if (sent_valid && sent_slot == slot_t'(slot) && held[slot]) begin
          if (!sent_rewrite && sent_row == row_t'(EXT_ROW)) begin
            all_sent[slot] <= 1'b1;
            deadline_run[slot] <= 1'b1;
            deadline_count[slot] <= '0;
          end
          if ((all_sent[slot] || sent_row == row_t'(EXT_ROW)) && !closed[slot]) begin
            timeout_armed[slot] <= 1'b1;
            timeout_count[slot] <= '0;
          end
        end

        if (last_valid && last_slot == slot_t'(slot)) begin
          host_flags[slot] <= last_flags;
        end

        // block start
        if (alloc && alloc_slot == slot_t'(slot)) begin
          held[slot] <= 1'b1;
          block_of[slot] <= alloc_block;
          start_of[slot] <= start_next;
          done[slot] <= 1'b0;
          flagged[slot] <= 1'b0;
          ended[slot] <= 1'b0;
          purged[slot] <= 1'b0;
          reason[slot] <= '0;
          host_flags[slot] <= '0;
          all_sent[slot] <= 1'b0;
          stream_closed[slot] <= 1'b0;
          deadline_run[slot] <= 1'b0;
          timeout_armed[slot] <= 1'b0;
          rewrites[slot] <= '0;
          bad_rows[slot] <= '0;
          verified_rows[slot] <= '0;
          verified[slot] <= '0;
          queued[slot] <= '0;
          rewritten[slot] <= '0;
        end
      end

      // verify outcome and window rows
      if (set_verified) begin
        verified[slot_index(look_slot)][look_row] <= 1'b1;
        verified_rows[slot_index(look_slot)] <= verified_rows[slot_index(look_slot)] + 1'b1;
      end
      if (done_set) begin
        done[slot_index(look_slot)] <= 1'b1;
      end
      if (req_bad && (!req_vfy || !req_ended) && bad_rows[slot_index(req_slot)] != '1) begin
        bad_rows[slot_index(req_slot)] <= bad_rows[slot_index(req_slot)] + 1'b1;
      end
      if (mark_queued) begin
        queued[slot_index(req_slot)][req_row] <= 1'b1;
      end

      // rewrite sent from the queue head
      if (pop) begin
        queued[slot_index(pop_slot)][pop_row] <= 1'b0;
        rewritten[slot_index(pop_slot)][pop_row] <= 1'b1;
        if (!closed[slot_index(pop_slot)] && rewrites[slot_index(pop_slot)] != '1) begin
          rewrites[slot_index(pop_slot)] <= rewrites[slot_index(pop_slot)] + 1'b1;
        end
      end

      // full rewrite, the first reason or both of one cycle
      if (flag_now) begin
        flagged[slot_index(flag_slot)] <= 1'b1;
        reason[slot_index(flag_slot)]  <= flag_reason;
      end

      // slot freed at hand-off
      if (desc_fire) begin
        held[slot_index(desc_slot)] <= 1'b0;
      end
    end
  end

  // hand-off in block order
  assign order_head = order[slot_index(slot_t'(order_read))];
  assign head_ready = order_count != '0 && held[slot_index(
      order_head
  )] && purged[slot_index(
      order_head
  )] && all_sent[slot_index(
      order_head
  )] && !reading[slot_index(
      order_head
  )] && !(s1_valid && s1_slot == order_head) && !(s2_valid && s2_slot == order_head) &&
      !close_busy[slot_index(
      order_head
  )];
  assign desc_fire = desc_valid && desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_write <= '0;
      order_read  <= '0;
      order_count <= '0;
      desc_valid  <= 1'b0;
      desc_slot   <= '0;
    end else begin
      if (alloc) begin
        order_write <= (order_write == ORDER_W'(NUM_SLOTS - 1)) ? '0 : order_write + 1'b1;
      end
      if (desc_fire) begin
        order_read <= (order_read == ORDER_W'(NUM_SLOTS - 1)) ? '0 : order_read + 1'b1;
      end
      order_count <= order_count + (ORDER_W + 1)'(alloc) - (ORDER_W + 1)'(desc_fire);
      if (desc_fire) begin
        desc_valid <= 1'b0;
      end else if (!desc_valid && head_ready) begin
        desc_valid <= 1'b1;
        desc_slot  <= order_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      order[order_write] <= alloc_slot;
    end
  end

  // descriptor of the block being handed, its state is frozen since it ended
  always_comb begin
    desc_data = '0;
    desc_data[DB_BLOCK_LSB+:16] = block_of[slot_index(desc_slot)];
    desc_data[WB_DONE] = done[slot_index(desc_slot)];
    desc_data[WB_FULL_REWRITE] = flagged[slot_index(desc_slot)];
    desc_data[WB_OVERFLOW] = reason[slot_index(desc_slot)].overflow;
    desc_data[WB_RETRY] = reason[slot_index(desc_slot)].retry;
    desc_data[WB_DEADLINE] = reason[slot_index(desc_slot)].deadline;
    desc_data[WB_HOST_SHORT] = host_flags[slot_index(desc_slot)].short_block;
    desc_data[WB_HOST_LONG] = host_flags[slot_index(desc_slot)].long_block;
    desc_data[WB_HOST_KEEP] = host_flags[slot_index(desc_slot)].keep;
    desc_data[DB_WRITE] = 1'b1;
    desc_data[WB_REWRITES_LSB+:WCOUNT_W] = rewrites[slot_index(desc_slot)];
    desc_data[WB_VFY_BAD_LSB+:WCOUNT_W] = bad_rows[slot_index(desc_slot)];
    desc_data[WB_VERIFIED_LSB+:NUM_ROWS] = verified[slot_index(desc_slot)];
  end

  // block-status record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrec_valid <= 1'b0;
      wrec <= '0;
    end else begin
      wrec_valid <= desc_fire;
      if (desc_fire) begin
        wrec <= desc_data[127:0];
      end
    end
  end

endmodule
