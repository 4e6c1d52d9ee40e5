// Syndrome accumulator unit testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_WINDOW = 24;
  localparam int READY_BOUND = 2 * ACC_STAGE_ROWS * NUM_SLICES * 2 + 16;
  localparam int IDLE_TIMEOUT = 50_000;

  typedef enum int {
    MODEL_FREE,
    MODEL_USED,
    MODEL_HANDOVER,
    MODEL_DRAIN
  } model_state_e;

  // reference of one block, from the events ingest sent
  typedef struct {
    bit        active;
    bit        enable;
    bit        accumulated;
    bit        waiting;
    bit        closed;
    bit        fallen;
    bit        handed;
    int        acc;
    longint    close_cycle;
    longint    take_cycle;
    row_map_t  accepted;
    int        waiter_rows;
    gf_t       bytes[NUM_ROWS][NUM_COLS];
    bit        flags[NUM_ROWS][NUM_COLS];
    bit        collecting;
    row_t      cur_row;
    int        cur_beats;
    gf_t       cur_bytes[NUM_COLS];
    bit        cur_flags[NUM_COLS];
  } block_t;

  typedef struct {
    model_state_e state;
    int           holder;
    int           waiter;
    longint       drain_end;
  } model_acc_t;

  // one cycle of ingest events
  typedef struct {
    bit        open_valid;
    slot_t     open_slot;
    bit        open_enable;
    bit        beat_valid;
    slot_t     beat_slot;
    row_t      beat_row;
    slice_t    beat_slice;
    word_t     beat_data;
    lane_map_t beat_flags;
    bit        end_valid;
    slot_t     end_slot;
    bit        end_accept;
    bit        end_duplicate;
    bit        close_valid;
    slot_t     close_slot;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  sam_accin_if acc_in ();
  sam_accho_if accho ();
  sam_stat_if stat ();

  sam_csyn_acc dut (
      .clk(clk),
      .rst_n(rst_n),
      .acc_in(acc_in.store),
      .accho(accho.accum),
      .stat(stat.store)
  );

  block_t blk[NUM_SLOTS];
  model_acc_t macc[NUM_ACC];
  int last_closed = 0;
  gf_t locator_power[NUM_ROWS][NUM_CSYN];

  // expectations for the next cycle, -1 where either outcome is allowed
  int exp_disabled = 0;
  int exp_none = 0;
  int exp_dup = 0;
  int exp_ovf = 0;
  int ovf_slot = -1;
  int ovf_allowed = 0;

  // counters
  int blocks_opened = 0;
  int handovers = 0;
  int slices_checked = 0;
  int masks_checked = 0;
  int fallbacks[4] = '{default: 0};
  int waits = 0;
  int unexpected_ovf = 0;
  int ready_latency_max = 0;

  // stimulus controls
  bit delay_start[NUM_SLOTS] = '{default: 1'b0};
  bit hold_finish[NUM_SLOTS] = '{default: 1'b0};
  int read_gap_percent = 20;
  int beat_gap_percent = 0;
  int row_gap_max = 0;
  bit reader_busy = 1'b0;
  item_t item;
  bit item_full = 1'b0;
  row_map_t seen[NUM_SLOTS];

  always @(posedge clk) cycle++;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    watchdog_expired();
  end

  // X_r^j, X_255 = 0 and 0^0 = 1, from the field tables of the testbench package
  function automatic void build_locator_powers();
    for (int row = 0; row < NUM_ROWS; row++) begin
      locator_power[row][0] = 8'h01;
      for (int j = 1; j < NUM_CSYN; j++) begin
        locator_power[row][j] = field_multiply(locator_power[row][j-1], row_locator(row));
      end
    end
  endfunction

  // S_j of one column over the accepted rows of a block
  function automatic csyn_vec_t column_syndromes(input int slot, input int col);
    csyn_vec_t syn = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (blk[slot].accepted[row] && blk[slot].bytes[row][col] != 8'h00) begin
        syn[0] ^= blk[slot].bytes[row][col];
        for (int j = 1; j < NUM_CSYN; j++) begin
          syn[j] ^= field_multiply(blk[slot].bytes[row][col], locator_power[row][j]);
        end
      end
    end
    return syn;
  endfunction

  function automatic logic [FLAG_WORDS-1:0] row_mask(input int slot, input int row);
    logic [FLAG_WORDS-1:0] mask = '0;
    if (blk[slot].accepted[row]) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        if (blk[slot].flags[row][col]) mask[col/(2*SLICE_COLS)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // reference pool
  function automatic void model_reset();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      blk[s].active = 1'b0;
      blk[s].accumulated = 1'b0;
      blk[s].waiting = 1'b0;
      blk[s].collecting = 1'b0;
      blk[s].handed = 1'b0;
    end
    for (int a = 0; a < NUM_ACC; a++) begin
      macc[a].state  = MODEL_FREE;
      macc[a].holder = -1;
      macc[a].waiter = -1;
    end
    last_closed = 0;
    exp_disabled = 0;
    exp_none = 0;
    exp_dup = 0;
    exp_ovf = 0;
    ovf_allowed = 0;
    ovf_slot = -1;
  endfunction

  function automatic bit model_draining();
    for (int a = 0; a < NUM_ACC; a++) begin
      if (macc[a].state == MODEL_DRAIN) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void fall_back(input int slot, input int cause);
    int a = blk[slot].acc;
    fallbacks[cause]++;
    blk[slot].fallen = 1'b1;
    blk[slot].collecting = 1'b0;
    if (blk[slot].waiting) begin
      macc[a].waiter = -1;
    end else begin
      macc[a].state = MODEL_DRAIN;
      macc[a].drain_end = cycle + DRAIN_WINDOW;
    end
    blk[slot].accumulated = 1'b0;
    blk[slot].waiting = 1'b0;
  endfunction

  function automatic void take(input int a, input int slot);
    macc[a].state = MODEL_USED;
    macc[a].holder = slot;
    blk[slot].acc = a;
    blk[slot].waiting = 1'b0;
    blk[slot].take_cycle = cycle;
  endfunction

  // the pool's answer to an open
  function automatic void model_open(input int slot, input bit enable);
    int pick = -1;
    blk[slot] = '{default: '0};
    blk[slot].active = 1'b1;
    blk[slot].enable = enable;
    blk[slot].acc = -1;
    blocks_opened++;
    if (!enable) begin
      exp_disabled = 1;
      fallbacks[0]++;
      return;
    end
    for (int a = NUM_ACC - 1; a >= 0; a--) begin
      if (macc[a].state == MODEL_FREE) pick = a;
    end
    if (pick >= 0) begin
      take(pick, slot);
      blk[slot].accumulated = 1'b1;
      return;
    end
    for (int a = 0; a < NUM_ACC; a++) begin
      if ((macc[a].state == MODEL_USED || macc[a].state == MODEL_HANDOVER) &&
          blk[macc[a].holder].closed && macc[a].waiter < 0) begin
        if (pick < 0 || blk[macc[a].holder].close_cycle < blk[macc[pick].holder].close_cycle) begin
          pick = a;
        end
      end
    end
    if (pick >= 0) begin
      macc[pick].waiter = slot;
      blk[slot].acc = pick;
      blk[slot].accumulated = 1'b1;
      blk[slot].waiting = 1'b1;
      waits++;
      return;
    end
    exp_none = 1;
    fallbacks[1]++;
  endfunction

  // apply the events of one edge in the store's order
  function automatic void model_events();
    int slot;
    // hand-over start and finish
    if (accho.start) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (macc[a].state == MODEL_USED && macc[a].holder == int'(accho.start_slot)) begin
          macc[a].state = MODEL_HANDOVER;
        end
      end
    end
    if (accho.finish) begin
      for (int a = 0; a < NUM_ACC; a++) begin
        if (macc[a].state == MODEL_HANDOVER) begin
          blk[macc[a].holder].handed = 1'b1;
          if (macc[a].waiter >= 0) begin
            take(a, macc[a].waiter);
            macc[a].waiter = -1;
          end else begin
            macc[a].state  = MODEL_FREE;
            macc[a].holder = -1;
          end
        end
      end
    end
    for (int a = 0; a < NUM_ACC; a++) begin
      if (macc[a].state == MODEL_DRAIN && cycle >= macc[a].drain_end) begin
        macc[a].state  = MODEL_FREE;
        macc[a].holder = -1;
      end
    end

    // row end
    if (acc_in.end_valid) begin
      slot = acc_in.end_slot;
      if (blk[slot].collecting) begin
        blk[slot].collecting = 1'b0;
        if (acc_in.end_accept) begin
          blk[slot].accepted[blk[slot].cur_row] = 1'b1;
          for (int col = 0; col < NUM_COLS; col++) begin
            blk[slot].bytes[blk[slot].cur_row][col] = blk[slot].cur_bytes[col];
            blk[slot].flags[blk[slot].cur_row][col] = blk[slot].cur_flags[col];
          end
          if (blk[slot].waiting) blk[slot].waiter_rows++;
        end
      end
      if (acc_in.end_duplicate && blk[slot].accumulated && !blk[slot].closed) begin
        exp_dup = 1;
        fall_back(slot, 2);
      end
    end

    // close
    if (acc_in.close_valid) begin
      slot = acc_in.close_slot;
      blk[slot].closed = 1'b1;
      blk[slot].close_cycle = cycle;
    end

    // open
    if (acc_in.open_valid) model_open(acc_in.open_slot, acc_in.open_enable);

    // beat, where the first beat of a row may find its stage full
    if (acc_in.beat_valid) begin
      slot = acc_in.beat_slot;
      if (!blk[slot].collecting) begin
        blk[slot].collecting = 1'b1;
        blk[slot].cur_row = acc_in.beat_row;
        blk[slot].cur_beats = 0;
        blk[slot].cur_bytes = '{default: 8'h00};
        blk[slot].cur_flags = '{default: 1'b0};
        if (blk[slot].accumulated) begin
          if (blk[slot].waiting && blk[slot].waiter_rows >= ACC_STAGE_ROWS) begin
            exp_ovf = 1;
            ovf_slot = slot;
          end else begin
            exp_ovf = 0;
            ovf_slot = slot;
            ovf_allowed = 1;
          end
        end
      end
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        int col = SLICE_COLS * int'(acc_in.beat_slice) + lane;
        if (col < NUM_COLS) begin
          blk[slot].cur_bytes[col] = acc_in.beat_data[8*lane+:8];
          blk[slot].cur_flags[col] = acc_in.beat_flags[lane];
        end
      end
      blk[slot].cur_beats++;
    end
  endfunction

  // check the outputs that the previous edge decided
  function automatic void model_check();
    check_value(stat.acc_fb_disabled, exp_disabled, "disabled fallback pulse");
    check_value(stat.acc_fb_none, exp_none, "no-accumulator fallback pulse");
    check_value(stat.acc_fb_dup, exp_dup, "duplicate fallback pulse");
    if (exp_ovf == 1) begin
      check_value(stat.acc_fb_ovf, 1, "stage overflow pulse");
      fall_back(ovf_slot, 3);
    end else if (stat.acc_fb_ovf) begin
      // A holder's stage can fill while the other stage has a backlog, because the two share
      // the adder. The pulse is accepted for a row's first beat of an accumulated block.
      check(ovf_allowed == 1, "stage overflow pulse without a first beat of an accumulated block");
      if (ovf_allowed == 1) begin
        if (blk[ovf_slot].waiting) begin
          fall_back(ovf_slot, 3);
        end else begin
          unexpected_ovf++;
          fall_back(ovf_slot, 3);
        end
      end
    end
    exp_disabled = 0;
    exp_none = 0;
    exp_dup = 0;
    exp_ovf = 0;
    ovf_allowed = 0;

    for (int s = 0; s < NUM_SLOTS; s++) begin
      check(!(accho.pending[s] && accho.ready[s]), $sformatf("slot %0d pending and ready", s));
      if (!blk[s].active || !blk[s].accumulated || blk[s].handed) begin
        check(!accho.pending[s] && !accho.ready[s],
              $sformatf("slot %0d pending or ready while not accumulated", s));
      end else if (!blk[s].closed || blk[s].waiting) begin
        check(accho.pending[s], $sformatf("slot %0d not pending while accumulated and open", s));
      end else if (macc[blk[s].acc].state == MODEL_USED) begin
        check(accho.pending[s] || accho.ready[s], $sformatf("slot %0d neither pending nor ready", s));
      end else begin
        check(!accho.pending[s] && !accho.ready[s],
              $sformatf("slot %0d pending or ready during its hand-over", s));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_check();
      model_events();
    end
  end

  // ingest side, one item a cycle
  task automatic flush_item();
    if (!item_full) return;
    acc_in.open_valid = item.open_valid;
    acc_in.open_slot = item.open_slot;
    acc_in.open_enable = item.open_enable;
    acc_in.beat_valid = item.beat_valid;
    acc_in.beat_slot = item.beat_slot;
    acc_in.beat_row = item.beat_row;
    acc_in.beat_slice = item.beat_slice;
    acc_in.beat_data = item.beat_data;
    acc_in.beat_flags = item.beat_flags;
    acc_in.end_valid = item.end_valid;
    acc_in.end_slot = item.end_slot;
    acc_in.end_accept = item.end_accept;
    acc_in.end_duplicate = item.end_duplicate;
    acc_in.close_valid = item.close_valid;
    acc_in.close_slot = item.close_slot;
    @(negedge clk);
    acc_in.open_valid = 1'b0;
    acc_in.beat_valid = 1'b0;
    acc_in.end_valid = 1'b0;
    acc_in.close_valid = 1'b0;
    item = '{default: '0};
    item_full = 1'b0;
  endtask

  task automatic idle(input int cycles);
    flush_item();
    repeat (cycles) @(negedge clk);
  endtask

  // An open waits out a drain, whose exact length the reference does not know.
  task automatic open_block(input int slot, input bit enable);
    if (item.open_valid || item.beat_valid) flush_item();
    while (model_draining()) idle(1);
    seen[slot] = '0;
    item.open_valid = 1'b1;
    item.open_slot = slot_t'(slot);
    item.open_enable = enable;
    item_full = 1'b1;
    if (chance(50)) flush_item();
  endtask

  task automatic close_block(input int slot);
    if (item.close_valid || item.beat_valid || item.open_valid) flush_item();
    item.close_valid = 1'b1;
    item.close_slot = slot_t'(slot);
    item_full = 1'b1;
    flush_item();
  endtask

  // one row, with its end merged into the next cycle's events at random
  task automatic send_row(input int slot, input int row, input int beats, input bit accept,
                          input bit duplicate, input int flag_percent);
    for (int slice = 0; slice < beats; slice++) begin
      word_t data = random_word();
      lane_map_t flags = '0;
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        if (slice * SLICE_COLS + lane >= NUM_COLS) begin
          data[8*lane+:8] = 8'h00;
        end else if (chance(flag_percent)) begin
          flags[lane] = 1'b1;
        end
      end
      if (item.beat_valid) flush_item();
      while (beat_gap_percent > 0 && chance(beat_gap_percent)) idle(1);
      item.beat_valid = 1'b1;
      item.beat_slot = slot_t'(slot);
      item.beat_row = row_t'(row);
      item.beat_slice = slice_t'(slice);
      item.beat_data = data;
      item.beat_flags = flags;
      item_full = 1'b1;
      flush_item();
    end
    item.end_valid = 1'b1;
    item.end_slot = slot_t'(slot);
    item.end_accept = accept;
    item.end_duplicate = duplicate;
    item_full = 1'b1;
    if (chance(50)) flush_item();
    if (row_gap_max > 0) idle($urandom_range(row_gap_max));
    if (duplicate) idle(DRAIN_WINDOW);
  endtask

  // a row by the ingest rules: a new number is accepted unless malformed
  task automatic ingest_row(input int slot, input int row, input int malformed_percent,
                            input int flag_percent);
    bit repeated = seen[slot][row];
    bit bad = chance(malformed_percent);
    int beats = bad ? $urandom_range(1, NUM_SLICES) : NUM_SLICES;
    seen[slot][row] = 1'b1;
    send_row(slot, row, beats, !repeated && !bad, repeated, flag_percent);
  endtask

  // a row number the block has not seen, or at random one it has
  function automatic int fresh_row(input int slot, input int repeat_percent);
    int row = $urandom_range(NUM_ROWS - 1);
    if (chance(repeat_percent)) return row;
    for (int i = 0; i < NUM_ROWS && seen[slot][row]; i++) row = (row + 1) % NUM_ROWS;
    return row;
  endfunction

  // pass side: start, read every slice, compare, finish
  task automatic hand_over(input int slot);
    longint started;
    reader_busy = 1'b1;
    accho.start = 1'b1;
    accho.start_slot = slot_t'(slot);
    @(negedge clk);
    accho.start = 1'b0;
    started = cycle;
    check(blk[slot].accumulated && blk[slot].closed && !blk[slot].waiting,
          $sformatf("slot %0d ready without a closed accumulated block", slot));
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      while (chance(read_gap_percent)) @(negedge clk);
      accho.rd_valid = 1'b1;
      accho.rd_slice = slice_t'(slice);
      @(negedge clk);
      accho.rd_valid = 1'b0;
      for (int lane = 0; lane < SLICE_COLS; lane++) begin
        int col = slice * SLICE_COLS + lane;
        csyn_vec_t expect_syn = (col < NUM_COLS) ? column_syndromes(slot, col) : '0;
        check(accho.rd_data[lane] == expect_syn, $sformatf(
              "slot %0d column %0d syndromes %h, expected %h", slot, col, accho.rd_data[lane],
              expect_syn));
      end
      slices_checked++;
      if (slice == 0 || slice == NUM_SLICES - 1) begin
        for (int row = 0; row < NUM_ROWS; row++) begin
          check(accho.mask[row] == row_mask(slot, row), $sformatf(
                "slot %0d row %0d mask %b, expected %b", slot, row, accho.mask[row],
                row_mask(slot, row)));
        end
        masks_checked++;
      end
    end
    while (hold_finish[slot]) @(negedge clk);
    while (chance(read_gap_percent)) @(negedge clk);
    accho.finish = 1'b1;
    @(negedge clk);
    accho.finish = 1'b0;
    handovers++;
    reader_busy = 1'b0;
  endtask

  initial begin
    accho.start = 1'b0;
    accho.start_slot = '0;
    accho.rd_valid = 1'b0;
    accho.rd_slice = '0;
    accho.finish = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (accho.ready[s] && !delay_start[s] && rst_n) begin
            if (cycle - blk[s].close_cycle > ready_latency_max && blk[s].take_cycle <
                blk[s].close_cycle) begin
              ready_latency_max = int'(cycle - blk[s].close_cycle);
            end
            hand_over(s);
            break;
          end
        end
      end
    end
  end

  // ready must follow the close of an accumulated holder within the drain bound
  always @(negedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (blk[s].active && blk[s].accumulated && blk[s].closed && !blk[s].waiting &&
            !blk[s].handed && accho.pending[s]) begin
          longint since;
          since = cycle - ((blk[s].take_cycle > blk[s].close_cycle) ?
              blk[s].take_cycle : blk[s].close_cycle);
          if (since == READY_BOUND) begin
            fail($sformatf("slot %0d pending %0d cycles after its close", s, since));
          end
        end
      end
    end
  end

  // wait until every accumulated block was handed over
  task automatic settle();
    longint start = cycle;
    bit busy;
    flush_item();
    do begin
      @(negedge clk);
      busy = reader_busy || model_draining();
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy |= accho.pending[s] || accho.ready[s];
      end
      if (cycle - start > IDLE_TIMEOUT) begin
        fail("accumulators never settled");
        busy = 1'b0;
      end
    end while (busy);
    for (int s = 0; s < NUM_SLOTS; s++) blk[s].active = 1'b0;
  endtask

  task automatic full_block(input int slot, input int malformed_percent, input int flag_percent,
                            input int missing_percent);
    int order[NUM_ROWS];
    for (int row = 0; row < NUM_ROWS; row++) order[row] = row;
    order.shuffle();
    for (int i = 0; i < NUM_ROWS; i++) begin
      if (!chance(missing_percent)) ingest_row(slot, order[i], malformed_percent, flag_percent);
    end
  endtask

  // cases
  task automatic case_single();
    case_begin("single block, every row in random order");
    open_block(0, 1'b1);
    full_block(0, 0, 3, 0);
    close_block(0);
    settle();
    case_end();
  endtask

  task automatic case_malformed();
    case_begin("malformed and missing rows, flags");
    open_block(1, 1'b1);
    full_block(1, 10, 10, 10);
    close_block(1);
    settle();
    case_end();
  endtask

  task automatic case_duplicate();
    case_begin("duplicate row falls back");
    open_block(2, 1'b1);
    for (int i = 0; i < 20; i++) ingest_row(2, i, 0, 5);
    ingest_row(2, 7, 0, 5);
    for (int i = 20; i < 30; i++) ingest_row(2, i, 0, 5);
    close_block(2);
    open_block(3, 1'b1);
    for (int i = 0; i < 30; i++) ingest_row(3, 255 - i, 0, 5);
    close_block(3);
    settle();
    case_end();
  endtask

  task automatic case_flush();
    case_begin("flushed blocks and rows cut by the flush");
    open_block(4, 1'b1);
    for (int i = 0; i < 40; i++) ingest_row(4, fresh_row(4, 0), 5, 5);
    send_row(4, 200, 5, 1'b0, 1'b0, 5);
    close_block(4);
    open_block(5, 1'b1);
    close_block(5);
    settle();
    case_end();
  endtask

  task automatic case_interleaved();
    case_begin("two blocks interleaved");
    open_block(0, 1'b1);
    open_block(1, 1'b1);
    for (int i = 0; i < NUM_ROWS; i++) begin
      if (chance(90)) ingest_row(0, i, 3, 3);
      if (chance(90)) ingest_row(1, NUM_ROWS - 1 - i, 3, 3);
    end
    close_block(1);
    close_block(0);
    settle();
    case_end();
  endtask

  // Two closed blocks, one in a held hand-over: the next opens wait, the first on the block
  // that closed first.
  task automatic case_wait();
    case_begin("blocks that wait for a hand-over");
    delay_start[2] = 1'b1;
    delay_start[3] = 1'b1;
    open_block(2, 1'b1);
    open_block(3, 1'b1);
    for (int i = 0; i < 30; i++) begin
      ingest_row(3, i, 0, 5);
      ingest_row(2, i + 100, 0, 5);
    end
    close_block(3);
    close_block(2);
    idle(READY_BOUND);
    hold_finish[3] = 1'b1;
    delay_start[3] = 1'b0;
    idle(5);
    open_block(4, 1'b1);
    for (int i = 0; i < 5; i++) ingest_row(4, i * 3, 0, 5);
    open_block(5, 1'b1);
    for (int i = 0; i < 4; i++) ingest_row(5, i * 5, 0, 5);
    open_block(0, 1'b1);
    idle(20);
    hold_finish[3] = 1'b0;
    delay_start[2] = 1'b0;
    for (int i = 5; i < 40; i++) begin
      ingest_row(4, i * 3, 0, 5);
      ingest_row(5, i * 5 % 256, 0, 5);
    end
    close_block(4);
    close_block(5);
    close_block(0);
    settle();
    case_end();
  endtask

  task automatic case_overflow();
    int overflows = fallbacks[3];
    case_begin("waiting block overflows its stage");
    delay_start[0] = 1'b1;
    delay_start[1] = 1'b1;
    open_block(0, 1'b1);
    open_block(1, 1'b1);
    for (int i = 0; i < 10; i++) begin
      ingest_row(0, i, 0, 5);
      ingest_row(1, i, 0, 5);
    end
    close_block(0);
    close_block(1);
    idle(READY_BOUND);
    open_block(2, 1'b1);
    for (int i = 0; i < ACC_STAGE_ROWS; i++) ingest_row(2, i, 0, 5);
    open_block(3, 1'b1);
    for (int i = 0; i < ACC_STAGE_ROWS + 2; i++) ingest_row(3, i, 0, 5);
    idle(10);
    delay_start[0] = 1'b0;
    delay_start[1] = 1'b0;
    while (blk[2].waiting) idle(1);
    idle(READY_BOUND);
    for (int i = ACC_STAGE_ROWS; i < 20; i++) ingest_row(2, i, 0, 5);
    close_block(2);
    close_block(3);
    settle();
    check_value(fallbacks[3] - overflows, 1, "stage overflows in the case");
    case_end();
  endtask

  // A waiting block falls back at a duplicate end in the cycle in which the next block opens on
  // the same accumulator and sends its first beat.
  task automatic case_waiter_dup();
    word_t data;
    case_begin("a waiting block falls back as the next one opens on its accumulator");
    delay_start[0] = 1'b1;
    delay_start[1] = 1'b1;
    open_block(0, 1'b1);
    open_block(1, 1'b1);
    for (int i = 0; i < 6; i++) begin
      ingest_row(0, i, 0, 5);
      ingest_row(1, i + 50, 0, 5);
    end
    close_block(0);
    close_block(1);
    idle(READY_BOUND);
    open_block(2, 1'b1);
    for (int i = 0; i < 3; i++) ingest_row(2, i + 10, 0, 5);
    flush_item();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      item.beat_valid = 1'b1;
      item.beat_slot = 2;
      item.beat_row = 10;
      item.beat_slice = slice_t'(slice);
      item.beat_data = random_word();
      item_full = 1'b1;
      flush_item();
    end
    seen[3] = '0;
    seen[3][5] = 1'b1;
    data = random_word();
    data[8*15+:8] = 8'h00;
    item.end_valid = 1'b1;
    item.end_slot = 2;
    item.end_accept = 1'b0;
    item.end_duplicate = 1'b1;
    item.open_valid = 1'b1;
    item.open_slot = 3;
    item.open_enable = 1'b1;
    item.beat_valid = 1'b1;
    item.beat_slot = 3;
    item.beat_row = 5;
    item.beat_slice = 0;
    item.beat_data = data;
    item_full = 1'b1;
    flush_item();
    for (int slice = 1; slice < NUM_SLICES; slice++) begin
      data = random_word();
      if (slice == NUM_SLICES - 1) data[8*15+:8] = 8'h00;
      item.beat_valid = 1'b1;
      item.beat_slot = 3;
      item.beat_row = 5;
      item.beat_slice = slice_t'(slice);
      item.beat_data = data;
      item_full = 1'b1;
      flush_item();
    end
    item.end_valid = 1'b1;
    item.end_slot = 3;
    item.end_accept = 1'b1;
    item_full = 1'b1;
    flush_item();
    for (int i = 0; i < 4; i++) ingest_row(3, i + 100, 0, 5);
    idle(DRAIN_WINDOW);
    delay_start[0] = 1'b0;
    delay_start[1] = 1'b0;
    close_block(3);
    close_block(2);
    settle();
    case_end();
  endtask

  task automatic case_none();
    case_begin("no accumulator free, and accumulation disabled");
    open_block(0, 1'b1);
    open_block(1, 1'b1);
    open_block(2, 1'b1);
    open_block(3, 1'b0);
    for (int i = 0; i < 12; i++) begin
      ingest_row(0, i, 0, 5);
      ingest_row(1, i, 0, 5);
      ingest_row(2, i, 0, 5);
      ingest_row(3, i, 0, 5);
    end
    close_block(0);
    close_block(1);
    close_block(2);
    close_block(3);
    settle();
    case_end();
  endtask

  task automatic case_reset();
    case_begin("reset in the middle of a row");
    for (int s = 0; s < NUM_SLOTS; s++) delay_start[s] = 1'b1;
    open_block(0, 1'b1);
    open_block(1, 1'b1);
    for (int i = 0; i < 20; i++) ingest_row(0, i, 0, 5);
    close_block(0);
    for (int i = 0; i < 3; i++) ingest_row(1, i, 0, 5);
    flush_item();
    item.beat_valid = 1'b1;
    item.beat_slot = 1;
    item.beat_row = 77;
    item.beat_slice = 0;
    item.beat_data = random_word();
    item_full = 1'b1;
    flush_item();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      check(!accho.pending[s] && !accho.ready[s], $sformatf("slot %0d held after reset", s));
      delay_start[s] = 1'b0;
    end
    open_block(1, 1'b1);
    for (int i = 0; i < 30; i++) ingest_row(1, i, 0, 5);
    close_block(1);
    settle();
    case_end();
  endtask

  task automatic case_random(input int blocks);
    int open_slots[$];
    int rows_left[NUM_SLOTS];
    case_begin($sformatf("random traffic, %0d blocks", blocks));
    row_gap_max = 12;
    beat_gap_percent = 5;
    for (int b = 0; b < blocks; b++) begin
      int slot = -1;
      // a slot whose block is gone
      while (slot < 0) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          bit used = 1'b0;
          foreach (open_slots[i]) used |= open_slots[i] == s;
          if (!used && !accho.pending[s] && !accho.ready[s] && !(reader_busy &&
              accho.start_slot == slot_t'(s)) && slot < 0 && chance(50)) begin
            slot = s;
          end
        end
        if (slot < 0) idle(1);
      end
      open_block(slot, chance(95));
      open_slots.push_back(slot);
      rows_left[slot] = $urandom_range(1, 80);
      // serve the open blocks until one closes
      while (open_slots.size() > 0 && (open_slots.size() >= 3 || b == blocks - 1 || chance(70))) begin
        int pick = $urandom_range(open_slots.size() - 1);
        int s = open_slots[pick];
        if (rows_left[s] == 0) begin
          close_block(s);
          open_slots.delete(pick);
          if (b != blocks - 1) break;
        end else begin
          ingest_row(s, fresh_row(s, 2), 3, 4);
          rows_left[s]--;
        end
      end
    end
    settle();
    row_gap_max = 0;
    beat_gap_percent = 0;
    case_end();
  endtask

  initial begin
    unit_start("acc");
    void'($urandom(seed));
    build_locator_powers();
    acc_in.open_valid = 1'b0;
    acc_in.beat_valid = 1'b0;
    acc_in.end_valid = 1'b0;
    acc_in.close_valid = 1'b0;
    item = '{default: '0};
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case_single();
    report("single");
    case_malformed();
    case_duplicate();
    case_flush();
    case_interleaved();
    report("interleaved");
    case_wait();
    case_overflow();
    case_waiter_dup();
    case_none();
    case_reset();
    report("reset");
    case_random(40);

    $display("acc: %0d blocks, %0d hand-overs, %0d slices and %0d mask sets checked",
             blocks_opened, handovers, slices_checked, masks_checked);
    $display("acc: fallbacks disabled %0d, none %0d, duplicate %0d, overflow %0d, %0d waits",
             fallbacks[0], fallbacks[1], fallbacks[2], fallbacks[3], waits);
    $display("acc: %0d stage overflows of a holder, longest close to hand-over start %0d cycles",
             unexpected_ovf, ready_latency_max);
    unit_finish();
  end

endmodule
