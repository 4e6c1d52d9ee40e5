// Column syndrome store unit testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;
  import sam_unit_ctx_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int PASS_TAIL = 40;
  localparam int IDLE_TIMEOUT = 20_000;
  localparam int COMBINE_EXTRA = 64;
  localparam int BUSY_SPAN = 16;

  typedef gf_t column_t[NUM_ROWS];
  typedef gf_t block_t[NUM_ROWS][NUM_COLS];
  typedef gf_t syndromes_t[NUM_CSYN];

  typedef struct {
    int    drive_at;
    word_t data;
  } response_t;

  typedef struct {
    col_t      col;
    csyn_vec_t syn;
    row_map_t  flags;
    slot_t     slot;
    ctx_t      ctx;
  } job_expect_t;

  typedef struct {
    row_t row;
    col_t col;
    gf_t  value;
    ctx_t ctx;
  } update_t;

  typedef struct {
    col_t col;
    ctx_t ctx;
  } clear_t;

  typedef struct {
    slice_t slice;
    row_t   row;
    word_t  data;
  } copy_t;

  typedef struct {
    int         drive_at;
    word_t      data;
    flag_word_t flags;
  } stage_response_t;

  typedef struct {
    int         drive_at;
    flag_word_t flags;
  } flag_response_t;

  typedef logic [FLAG_WORDS*FLAG_WORD_W-1:0] padded_flags_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  sam_bufport_if buf_port ();
  sam_bufport_if cmb_port ();
  sam_synpass_if pass ();
  sam_blkctx_if ctx ();
  sam_colreq_if req ();
  sam_coljob_if job ();
  sam_verdict_if verdict ();
  sam_corr_if row_corr ();
  sam_stage_if stage ();
  sam_rstwr_if rst_wr ();
  sam_rflag_if rflag ();
  sam_accin_if acc_in ();
  sam_stat_if stat ();

  sam_csyn dut (
      .clk(clk),
      .rst_n(rst_n),
      .buf_port(buf_port.client),
      .cmb_port(cmb_port.client),
      .pass(pass.store),
      .ctx(ctx.sink),
      .req(req.sink),
      .job(job.source),
      .verdict(verdict.sink),
      .row_corr(row_corr.sink),
      .stage(stage.client),
      .rst_wr(rst_wr.client),
      .rflag(rflag.client),
      .acc_in(acc_in.store),
      .stat(stat.store)
  );

  // no accumulation events, so every block takes a full pass
  initial begin
    acc_in.open_valid = 1'b0;
    acc_in.open_slot = '0;
    acc_in.open_enable = 1'b0;
    acc_in.beat_valid = 1'b0;
    acc_in.beat_slot = '0;
    acc_in.beat_row = '0;
    acc_in.beat_slice = '0;
    acc_in.beat_data = '0;
    acc_in.beat_flags = '0;
    acc_in.end_valid = 1'b0;
    acc_in.end_slot = '0;
    acc_in.end_accept = 1'b0;
    acc_in.end_duplicate = 1'b0;
    acc_in.close_valid = 1'b0;
    acc_in.close_slot = '0;
  end

  // behavioural buffer and the block content behind each syndrome bank
  word_t bufmem[NUM_SLOTS][NUM_SLICES][NUM_ROWS];
  block_t held[NUM_BANKS];
  block_t pass_block;

  // X_r^j, with X_255 = 0 and 0^0 = 1
  gf_t locator_power[NUM_ROWS][NUM_CSYN];

  function automatic void build_locator_powers();
    for (int row = 0; row < NUM_ROWS; row++) begin
      locator_power[row][0] = 8'h01;
      for (int j = 1; j < NUM_CSYN; j++) begin
        locator_power[row][j] = field_multiply(locator_power[row][j-1], row_locator(row));
      end
    end
  endfunction

  // S_j = sum over rows of y[r] * X_r^j
  function automatic csyn_vec_t column_syndromes(input int bank, input int col);
    csyn_vec_t syn = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      gf_t symbol = held[bank][row][col];
      if (symbol != 8'h00) begin
        for (int j = 0; j < NUM_CSYN; j++) begin
          syn[j] ^= field_multiply(symbol, locator_power[row][j]);
        end
      end
    end
    return syn;
  endfunction

  // the content the pass reads: the buffer with copies in place and missing rows zero
  task automatic build_pass_block();
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        pass_block[row][col] = pass_missing[row] ? 8'h00 :
            bufmem[row_source(row)][col/SLICE_COLS][row][8*(col%SLICE_COLS)+:8];
      end
    end
    block_ready = 1'b1;
  endtask

  // Row flag table stand-in. The kept copies are what each row's flags should be; the table is
  // what a read returns, stale or arbitrary for missing rows and for rows ingest still writes.
  row_flags_t flag_kept[NUM_SLOTS][NUM_ROWS];
  row_flags_t flag_table[NUM_SLOTS][NUM_ROWS];
  row_flags_t stage_flags[STAGE_ROWS];
  flag_response_t flag_responses[$];
  logic [NUM_SLOTS-1:0] busy_model = '0;
  int flag_ready_rate = 100;
  int flag_write_rate = 100;
  int flag_reads = 0;
  int flag_read_stalls = 0;
  int flag_writes = 0;
  int flag_write_stalls = 0;
  int pass_flag_reads = 0;
  int flagged_columns = 0;
  logic ingest_writing = 1'b0;

  // flag maps behind each bank and the last count of each slot
  row_map_t held_flags[NUM_BANKS][NUM_COLS];
  flag_count_t slot_count[NUM_SLOTS];
  flag_count_t count_expect;
  row_map_t pass_flags[NUM_COLS];
  row_flags_t replaced_flags[NUM_ROWS];
  row_map_t flag_written;
  logic [FLAG_WORDS-1:0] flag_words_written[NUM_ROWS];
  row_map_t flag_read_rows;

  assign rflag.wr_busy = busy_model;

  // word k of a row holds columns 32k to 32k+31, nothing past column 174
  function automatic flag_word_t flag_word_of(input row_flags_t flags, input int word);
    padded_flags_t padded = padded_flags_t'(flags);
    return padded[FLAG_WORD_W*word+:FLAG_WORD_W];
  endfunction

  function automatic row_flags_t with_flag_word(input row_flags_t flags, input int word,
                                                input flag_word_t value);
    padded_flags_t padded = padded_flags_t'(flags);
    padded[FLAG_WORD_W*word+:FLAG_WORD_W] = value;
    return padded[NUM_COLS-1:0];
  endfunction

  // flags of a row: mostly none, some sparse, a few dense or full
  function automatic row_flags_t random_flags();
    row_flags_t flags = '0;
    int kind = $urandom_range(99);
    if (kind < 60) return flags;
    if (kind < 90) begin
      for (int i = $urandom_range(8, 1); i > 0; i--) flags[$urandom_range(NUM_COLS-1)] = 1'b1;
      return flags;
    end
    if (kind < 98) return row_flags_t'(random_bits(NUM_COLS));
    return '1;
  endfunction

  // a new block's flags in a slot, with the table written
  task automatic fill_flags(input int slot);
    for (int row = 0; row < NUM_ROWS; row++) begin
      flag_kept[slot][row]  = random_flags();
      flag_table[slot][row] = flag_kept[slot][row];
    end
  endtask

  // the maps and count of the content a pass rebuilds
  task automatic build_pass_flags();
    count_expect = '0;
    for (int col = 0; col < NUM_COLS; col++) pass_flags[col] = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (!pass_missing[row]) begin
        count_expect += flag_count_t'($countones(flag_kept[pass_slot][row]));
        for (int col = 0; col < NUM_COLS; col++)
        pass_flags[col][row] = flag_kept[pass_slot][row][col];
      end
    end
  endtask

  response_t responses[$];
  job_expect_t job_expect[$];
  col_t req_queue[$];
  update_t update_queue[$];
  clear_t clear_queue[$];

  int buf_ready_rate = 100;
  int job_ready_rate = 100;
  int req_rate = 0;
  int update_rate = 0;
  int clear_rate = 0;
  int hot_columns = 0;
  logic two_contexts = 1'b0;
  int jobs_of_context[NUM_CTX] = '{0, 0};
  int clear_beside_update = 0;
  int last_update[NUM_BANKS] = '{-100, -100, -100};
  int busy_due = -1;
  int both_busy_cycles = 0;
  int one_busy_cycles = 0;
  int job_beside_update = 0;
  int job_beside_pass = 0;
  col_t hot[3];
  int updates_accepted = 0;
  int clears_sent = 0;
  int jobs_checked = 0;
  int reset_left = 0;
  logic first_cycle = 1'b0;
  logic reset_before = 1'b0;
  col_t first_col;
  update_t first_update;

  // staging store stand-in
  word_t stage_mem[STAGE_ROWS][NUM_SLICES];
  stage_response_t stage_responses[$];
  int stage_ready_rate = 100;
  int back_ready_rate = 100;
  int stage_reads = 0;
  int stage_stalls = 0;
  int backs_taken = 0;
  int back_stalls = 0;

  // combine expectations: the rows taken from the retained slot, its content at the start, and
  // the cmb port, refused at random and whenever the pass requests the same macro
  logic pass_combine = 1'b0;
  slot_t pass_source;
  row_map_t taken_expect;
  row_map_t take_flags_written;
  word_t source_copy[NUM_SLICES][NUM_ROWS];
  logic [NUM_SLICES-1:0] words_taken[NUM_ROWS];
  int cmb_ready_rate = 100;
  logic cmb_grant = 1'b0;
  int cmb_writes = 0;
  int cmb_refusals = 0;
  int combine_flag_writes = 0;

  assign cmb_port.req_ready = rst_n && cmb_grant && !(buf_port.req_valid &&
      buf_port.req_slot == cmb_port.req_slot && buf_port.req_slice == cmb_port.req_slice);
  assign cmb_port.rsp_valid = 1'b0;
  assign cmb_port.rsp_rdata = '0;

  // slot that holds the chosen copy of a row
  function automatic slot_t row_source(input int row);
    return (pass_combine && taken_expect[row]) ? pass_source : pass_slot;
  endfunction

  // re-pass expectations
  logic pass_redo = 1'b0;
  copy_t copy_expect[$];
  row_map_t replaced_expect;
  row_map_t backs_seen;
  logic block_ready = 1'b0;
  int copies_done = 0;
  int redo_cycles = 0;

  // flags watched against the model in every cycle
  logic flag_watch = 1'b0;
  col_map_t flags_before[NUM_BANKS];
  int flag_changes = 0;

  // pass in flight
  logic pass_running = 1'b0;
  slot_t pass_slot;
  bank_t pass_bank;
  row_map_t pass_missing;
  int pass_index = 0;
  int pass_start_cycle = 0;
  int pass_cycles = 0;
  int pass_done_count = 0;

  // first pass taken while a re-pass runs, and served in a yield of it
  logic yield_running = 1'b0;
  logic yield_started = 1'b0;
  slot_t yield_slot;
  bank_t yield_bank;
  row_map_t yield_missing;
  block_t yield_block;
  int yield_index = 0;
  int yield_accept_cycle = 0;
  int yield_accept_index = 0;
  int yield_stop_index = 0;
  int yield_copies_left = 0;
  int yield_hold_from = 0;
  int yield_delay = 0;
  int yield_flag_reads = 0;
  int yield_count = 0;
  int pass_yield_cycles = 0;
  int last_pass_request = 0;
  logic yield_after_end = 1'b0;
  logic yield_accum = 1'b0;

  // Accumulator stand-in on the accumulator side of the hand-over port. It sums the rows that
  // arrived in the slot and records their flag-word masks, and it changes the mask and the
  // read data outside their valid cycles.
  logic pass_accum = 1'b0;
  csyn_vec_t acc_data[SLICE_COLS];
  logic [FLAG_WORDS-1:0] acc_mask[NUM_ROWS];
  logic [FLAG_WORDS-1:0] acc_mask_kept[NUM_ROWS];
  csyn_vec_t acc_syn[NUM_COLS];
  row_map_t acc_missing;
  logic acc_holding = 1'b0;
  slot_t acc_slot;
  int acc_next_slice = 0;
  int acc_last_read = 0;
  int acc_starts = 0;
  int acc_finishes = 0;
  int acc_mask_bits = 0;
  int acc_flag_reads = 0;
  int zero_writes = 0;
  int map_writes = 0;
  logic [NUM_SLICES-1:0] zero_seen[NUM_ROWS];

  // The stand-in overrides the accumulators until the cases of the real ones.
  logic acc_real = 1'b0;

  for (genvar lane = 0; lane < SLICE_COLS; lane++) begin : g_acc_data
    initial begin
      force dut.accho.rd_data[lane] = acc_data[lane];
      wait (acc_real);
      release dut.accho.rd_data[lane];
    end
  end
  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_acc_mask
    initial begin
      force dut.accho.mask[row] = acc_mask[row];
      wait (acc_real);
      release dut.accho.mask[row];
    end
  end

  // a correction of a random row and nonzero value
  function automatic update_t random_update(input col_t col, input int context_index);
    return '{row_t'($urandom_range(255)), col, gf_t'($urandom_range(255, 1)),
             ctx_t'(context_index)};
  endfunction

  // context of a random source, context 1 only while two are mixed
  function automatic ctx_t pick_context();
    return two_contexts ? ctx_t'($urandom_range(NUM_CTX - 1)) : ctx_t'(0);
  endfunction

  function automatic int bank_of(input ctx_t context_index);
    return int'(ctx.bank[context_index]);
  endfunction

  function automatic col_t pick_column();
    if (hot_columns != 0) return hot[$urandom_range(2)];
    return col_t'($urandom_range(NUM_COLS - 1));
  endfunction

  logic buf_fire;
  logic start_fire;
  logic req_fire;
  logic job_fire;
  logic update_fire;

  // per-cycle sampling, checking and driving
  always @(posedge clk) begin
    cycle <= cycle + 1;
    buf_fire = buf_port.req_valid && buf_port.req_ready;
    start_fire = pass.start_valid && pass.start_ready;
    req_fire = req.valid && req.ready;
    job_fire = job.valid && job.ready;
    update_fire = row_corr.valid && row_corr.ready;

    // The requests are formed from registers, so they are low only once the first edge of reset
    // has acted. The correction ready comes from the update stages alone and is high in reset.
    if (!rst_n) begin
      check(!pass.start_ready && !req.ready && !job.valid && !rst_wr.req_valid,
            "a port is active during reset");
      if (reset_before) begin
        check(!buf_port.req_valid && !stage.rd_valid && !rflag.rd_valid && !rflag.wr_valid &&
                !cmb_port.req_valid, "a request is active after the first edge of reset");
      end
      busy_due = -1;
      stage_responses.delete();
      flag_responses.delete();
      responses.delete();
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int col = 0; col < NUM_COLS; col++) held_flags[bank][col] = '0;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) slot_count[slot] = '0;
      job_expect.delete();
      pass_running = 1'b0;
      // the flags clear, so every held syndrome reads as zero
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int row = 0; row < NUM_ROWS; row++) begin
          for (int col = 0; col < NUM_COLS; col++) held[bank][row][col] = 8'h00;
        end
      end
    end else begin
      // The first pass of a yield reads its own slot slice-major. It starts at a slice boundary
      // of the re-pass, no later than the one after the slice in progress when it was taken.
      if (buf_fire && ((yield_running && yield_accum && buf_port.req_slot == yield_slot) ||
                       (pass_running && pass_accum && !yield_running))) begin
        automatic int slice = int'(buf_port.req_slice);
        automatic int row = int'(buf_port.req_row);
        automatic row_map_t zero_rows = yield_running ? yield_missing : pass_missing;
        check(buf_port.req_write && buf_port.req_wdata == '0 && slice < NUM_SLICES &&
              zero_rows[row] && !zero_seen[row][slice], $sformatf(
              "hand-over request to slice %0d row %0d, write %0b, not a first zero write",
              slice, row, buf_port.req_write));
        check(buf_port.req_slot == (yield_running ? yield_slot : pass_slot),
              "zero write to the wrong slot");
        zero_seen[row][slice] = 1'b1;
        bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row] = '0;
        zero_writes++;
      end else if (buf_fire && yield_running && buf_port.req_slot == yield_slot) begin
        automatic int slice = yield_index / NUM_ROWS;
        automatic int row = yield_index % NUM_ROWS;
        if (yield_index == 0) yield_begins();
        check(buf_port.req_slice == slice_t'(slice) && buf_port.req_row == row_t'(row), $sformatf(
              "first pass request %0d went to slice %0d row %0d", yield_index, buf_port.req_slice,
              buf_port.req_row));
        check(buf_port.req_write == yield_missing[row], "first pass read a missing row");
        if (buf_port.req_write) begin
          check(buf_port.req_wdata == '0, "missing row written with nonzero data");
          bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row] = buf_port.req_wdata;
        end else begin
          responses.push_back('{cycle + 1,
                              bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row]});
        end
        yield_index++;
      end else if (buf_fire && copy_expect.size() != 0) begin
        automatic copy_t expected = copy_expect.pop_front();
        check(!(yield_running && yield_started), "copy write during its yield");
        last_pass_request = cycle;
        check(
            buf_port.req_write && buf_port.req_slot == pass_slot &&
              buf_port.req_slice == expected.slice && buf_port.req_row == expected.row &&
              buf_port.req_wdata == expected.data,
            $sformatf(
            "copy write to slice %0d row %0d, expected slice %0d row %0d",
            buf_port.req_slice,
            buf_port.req_row,
            expected.slice,
            expected.row
            ));
        bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row] = buf_port.req_wdata;
        copies_done++;
      end else if (buf_fire) begin
        automatic int slice = pass_index / NUM_ROWS;
        automatic int row = pass_index % NUM_ROWS;
        check(pass_running, "buffer request outside a pass");
        check(!(yield_running && yield_started), "re-pass request during its yield");
        last_pass_request = cycle;
        if (pass_index == 0) build_pass_block();
        check(buf_port.req_slot == row_source(row
              ) && buf_port.req_slice == slice_t'(slice) && buf_port.req_row == row_t'(row),
              $sformatf(
              "pass request %0d went to slot %0d slice %0d row %0d",
              pass_index,
              buf_port.req_slot,
              buf_port.req_slice,
              buf_port.req_row
              ));
        check(buf_port.req_write == pass_missing[row],
              "pass read a missing row or wrote a good one");
        if (buf_port.req_write) begin
          check(buf_port.req_wdata == '0, "missing row written with nonzero data");
          bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row] = buf_port.req_wdata;
        end else begin
          responses.push_back('{cycle + 1,
                              bufmem[buf_port.req_slot][buf_port.req_slice][buf_port.req_row]});
        end
        pass_index++;
      end

      // taken words written into read 2's slot, once each, with the retained copy's data
      if (cmb_port.req_valid && !cmb_port.req_ready) cmb_refusals++;
      if (cmb_port.req_valid && cmb_port.req_ready) begin
        automatic int row = int'(cmb_port.req_row);
        automatic int slice = int'(cmb_port.req_slice);
        check(pass_running && pass_combine && cmb_port.req_write && cmb_port.req_slot == pass_slot,
              "combine write outside a combine or to the wrong slot");
        check(!(yield_running && yield_started), "combine write during its yield");
        check(slice < NUM_SLICES && taken_expect[row] && !words_taken[row][slice], $sformatf(
              "combine write of row %0d slice %0d not taken or written twice", row, slice));
        check(cmb_port.req_wdata == source_copy[slice][row], $sformatf(
              "combine write of row %0d slice %0d carries the wrong data", row, slice));
        words_taken[row][slice] = 1'b1;
        bufmem[cmb_port.req_slot][slice][row] = cmb_port.req_wdata;
        cmb_writes++;
      end

      if (pass.done && yield_running && pass.done_bank == yield_bank) begin
        if (yield_accum) begin
          check(yield_started && acc_finishes == acc_starts, "hand-over done before its finish");
          check_value(zero_writes, NUM_SLICES * $countones(yield_missing),
                      "zero writes of the hand-over");
        end else begin
          check(yield_started && yield_index == BLOCK_WORDS, "first pass done before its reads");
        end
        check(!pass.done_redo && pass.done_taken == '0 && pass.done_replaced == '0,
              "first pass reported re-pass results");
        yield_expect();
        check_value(pass.done_flagged, slot_count[yield_slot], "flagged bytes of the first pass");
        check_value(yield_flag_reads, yield_accum ? acc_mask_bits :
                    NUM_SLICES * (NUM_ROWS - $countones(yield_missing)),
                    "flag reads of the first pass");
        if (pass_running) pass_yield_cycles += cycle + 1 - yield_hold_from;
        yield_running = 1'b0;
        yield_count++;
      end else if (pass.done) begin
        automatic bit empty_redo = pass_redo && !pass_combine && replaced_expect == '0;
        if (pass_accum) begin
          check(pass_running && acc_starts == acc_finishes && acc_starts != 0,
                "hand-over done before its finish");
          check_value(zero_writes, NUM_SLICES * $countones(pass_missing),
                      "zero writes of the hand-over");
        end else begin
          check(pass_running && pass_index == (empty_redo ? 0 : BLOCK_WORDS),
                "done before every word was requested");
        end
        check(copy_expect.size() == 0, "done before every copy was written");
        check(pass.done_bank == pass_bank, "done names the wrong bank");
        check(pass.done_redo == pass_redo, "done_redo wrong");
        check(pass.done_taken == (pass_combine ? taken_expect : '0), $sformatf(
              "taken map has %0d rows, expected %0d",
              $countones(
                  pass.done_taken
              ),
              $countones(
                  taken_expect
              )
              ));
        if (pass_combine) check_combined();
        check(pass.done_replaced == (pass_redo ? replaced_expect : '0), $sformatf(
              "replaced map has %0d rows, expected %0d",
              $countones(
                  pass.done_replaced
              ),
              $countones(
                  replaced_expect
              )
              ));
        if (pass_redo && !empty_redo) begin
          check(backs_seen == '1, $sformatf(
                "done after %0d of 256 row write-backs", $countones(backs_seen)));
        end
        pass_cycles = cycle - pass_start_cycle - pass_yield_cycles;
        if (!empty_redo) begin
          for (int row = 0; row < NUM_ROWS; row++) begin
            for (int col = 0; col < NUM_COLS; col++)
            held[pass_bank][row][col] = pass_block[row][col];
          end
          build_pass_flags();
          for (int col = 0; col < NUM_COLS; col++) held_flags[pass_bank][col] = pass_flags[col];
          slot_count[pass_slot] = count_expect;
          check_value(pass_flag_reads, pass_accum ? acc_mask_bits :
                      NUM_SLICES * (NUM_ROWS - $countones(pass_missing)), "flag reads of the pass");
        end else begin
          count_expect = slot_count[pass_slot];
        end
        check_value(pass.done_flagged, count_expect, "flagged bytes");
        check(flag_written == (pass_redo ? replaced_expect | taken_expect : '0), $sformatf(
              "%0d flag vectors written for %0d replaced rows",
              $countones(
                  flag_written
              ),
              $countones(
                  replaced_expect
              )
              ));
        pass_running = 1'b0;
        pass_done_count++;
      end

      // flag reads of a first pass in a yield
      if (rflag.rd_valid && yield_running && rflag.rd_slot == yield_slot) begin
        check(!yield_missing[rflag.rd_row], $sformatf(
              "first pass flag read of missing row %0d", rflag.rd_row));
        if (yield_accum) accum_flag_read();
        if (rflag.rd_ready) begin
          flag_responses.push_back(
              '{cycle + 1,
              flag_word_of(flag_table[rflag.rd_slot][rflag.rd_row], int'(rflag.rd_word))});
          yield_flag_reads++;
          flag_reads++;
        end
      end else if (rflag.rd_valid) begin
        // flag reads of the pass's slot, only of rows it keeps and never while ingest writes
        check(pass_running && rflag.rd_slot == row_source(rflag.rd_row),
              "flag read outside the slot of the row's copy");
        check(!busy_model[rflag.rd_slot], "flag read while the slot's table is being written");
        check(!pass_missing[rflag.rd_row], $sformatf("flag read of missing row %0d", rflag.rd_row));
        check(int'(rflag.rd_word) < FLAG_WORDS, $sformatf("flag read of word %0d", rflag.rd_word));
        if (pass_accum) accum_flag_read();
        if (rflag.rd_ready) begin
          flag_responses.push_back(
              '{cycle + 1,
              flag_word_of(flag_table[rflag.rd_slot][rflag.rd_row], int'(rflag.rd_word))});
          flag_read_rows[rflag.rd_row] = 1'b1;
          pass_flag_reads++;
          flag_reads++;
        end else begin
          flag_read_stalls++;
        end
      end

      // flag writes of a re-pass, each word of each replaced row once with its staged flags,
      // before the row's reads
      if (rflag.wr_valid) begin
        check(pass_running && pass_redo && rflag.wr_slot == pass_slot,
              "flag write outside a re-pass of the slot");
        check(!(yield_running && yield_started), "flag write during a yield");
        check(!busy_model[rflag.wr_slot], "flag write while the slot's table is being written");
        if (rflag.wr_ready) begin
          automatic int row = int'(rflag.wr_row);
          automatic int word = int'(rflag.wr_word);
          check(word < FLAG_WORDS, $sformatf("flag write of word %0d", word));
          check(!flag_words_written[row][word], $sformatf(
                "row %0d flag word %0d written twice", row, word));
          if (pass_combine && taken_expect[row]) begin
            check(rflag.wr_flags == flag_word_of(flag_table[pass_source][row], word), $sformatf(
                  "taken row %0d flag word %0d written wrong", row, word));
            check(flag_read_rows[row], $sformatf("taken row %0d flags written before a read", row));
            combine_flag_writes++;
          end else begin
            check(replaced_expect[row], $sformatf("flag write of row %0d, not replaced", row));
            check(!flag_read_rows[row], $sformatf("row %0d flags written after a read", row));
            check(rflag.wr_flags == flag_word_of(replaced_flags[row], word), $sformatf(
                  "row %0d flag word %0d written %h, expected %h",
                  row,
                  word,
                  rflag.wr_flags,
                  flag_word_of(
                      replaced_flags[row], word
                  )
                  ));
          end
          flag_words_written[row][word] = 1'b1;
          flag_written[row] = &flag_words_written[row];
          flag_table[rflag.wr_slot][row] =
              with_flag_word(flag_table[rflag.wr_slot][row], word, rflag.wr_flags);
          flag_writes++;
        end else begin
          flag_write_stalls++;
        end
      end

      // staging reads answer two cycles after they are taken
      if (stage.rd_valid) begin
        check(pass_running && pass_redo, "staging read outside a re-pass");
        if (stage.rd_ready) begin
          stage_responses.push_back(
              '{cycle + 1, stage_mem[stage.rd_index][stage.rd_slice],
              flag_word_of(stage_flags[stage.rd_index], int'(stage.rd_slice) / 2)});
          stage_reads++;
        end else begin
          stage_stalls++;
        end
      end

      // row syndrome write-backs, each row once, from the content
      if (rst_wr.req_valid) begin
        check(pass_running && pass_redo && block_ready, "write-back outside a re-pass");
        if (rst_wr.req_ready) begin
          automatic int row = int'(rst_wr.req_row);
          check(rst_wr.req_slot == pass_slot, "write-back to the wrong slot");
          check(!backs_seen[row], $sformatf("row %0d written back twice", row));
          backs_seen[row] = 1'b1;
          if (block_ready) begin
            check_value({rst_wr.req_s2, rst_wr.req_s1}, c1_syndromes(pass_block[row]), $sformatf(
                        "row %0d syndromes", row));
          end
          backs_taken++;
        end else begin
          back_stalls++;
        end
      end

      // with spaced updates, a flag moves only to the state of its column
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (flag_watch && (bank_of(0) == bank || bank_of(1) == bank)) begin
          for (int col = 0; col < NUM_COLS; col++) begin
            if (pass.col_nz[bank][col] != flags_before[bank][col]) begin
              flag_changes++;
              check(pass.col_nz[bank][col] == (column_syndromes(bank, col) != '0), $sformatf(
                    "bank %0d column %0d flag moved to %0b against its syndromes", bank, col,
                    pass.col_nz[bank][col]));
            end
          end
        end
        flags_before[bank] = pass.col_nz[bank];
      end

      if (first_cycle) begin
        check(start_fire && req_fire && update_fire,
              "request refused in the first cycle after reset");
      end

      // column jobs return the syndromes held when the request was taken
      if (job_fire) begin
        if (job_expect.size() == 0) begin
          check(1'b0, "unexpected column job");
        end else begin
          automatic job_expect_t expected = job_expect.pop_front();
          check(job.col == expected.col, "column job out of order");
          check(job.slot == expected.slot, $sformatf(
                "column %0d job slot %0d, expected %0d", job.col, job.slot, expected.slot));
          check(job.ctx == expected.ctx, $sformatf(
                "column %0d job context %0d, expected %0d", job.col, job.ctx, expected.ctx));
          check(job.syn == expected.syn, $sformatf(
                "column %0d syndromes %h, expected %h", job.col, job.syn, expected.syn));
          check(job.flags == expected.flags, $sformatf(
                "column %0d flag map %h, expected %h", job.col, job.flags, expected.flags));
          if (expected.flags != '0) flagged_columns++;
          jobs_checked++;
        end
      end
      if (req_fire) begin
        job_expect.push_back('{req.col, column_syndromes(bank_of(req.ctx), req.col),
                             held_flags[bank_of(req.ctx)][req.col], req.slot, req.ctx});
        jobs_of_context[req.ctx]++;
      end

      // A clear applies before an update taken in the same cycle, each in the bank of its own
      // context.
      if (verdict.valid && verdict.ok) begin
        for (int row = 0; row < NUM_ROWS; row++) begin
          held[bank_of(verdict.ctx)][row][verdict.col] = 8'h00;
        end
        if (update_fire && bank_of(verdict.ctx) != bank_of(row_corr.ctx)) clear_beside_update++;
      end
      if (update_fire) begin
        held[bank_of(row_corr.ctx)][row_corr.row][row_corr.col] ^= row_corr.value;
        updates_accepted++;
      end

      // Update status per bank: set the cycle after an update of the bank is taken, and clear
      // within BUSY_SPAN cycles of the bank's last update.
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank == busy_due) begin
          check(pass.upd_busy[bank], $sformatf("bank %0d not busy after its update", bank));
        end
        if (pass.upd_busy[bank]) begin
          check(cycle - last_update[bank] <= BUSY_SPAN, $sformatf(
                "bank %0d busy %0d cycles after its last update", bank, cycle - last_update[bank]));
        end
      end
      busy_due = update_fire ? bank_of(row_corr.ctx) : -1;
      if (update_fire) last_update[bank_of(row_corr.ctx)] = cycle;
      if (two_contexts && bank_of(0) != bank_of(1)) begin
        if (pass.upd_busy[bank_of(0)] && pass.upd_busy[bank_of(1)]) both_busy_cycles++;
        if (pass.upd_busy[bank_of(0)] != pass.upd_busy[bank_of(1)]) one_busy_cycles++;
        if (req_fire && (dut.pass_write || dut.flag_write) && int'(dut.pass_bank) != bank_of(req.ctx)) begin
          job_beside_pass++;
        end
        if (req_fire && dut.update_op && int'(dut.update_bank) != bank_of(req.ctx)) begin
          job_beside_update++;
        end
      end

      if (start_fire && pass_running) begin
        check(!yield_running && !pass.start_redo, "second pass taken beside a first pass");
        yield_running = 1'b1;
        yield_started = 1'b0;
        yield_slot = pass.start_slot;
        yield_bank = pass.start_bank;
        yield_missing = pass.start_missing;
        yield_accum = pass.start_accum;
        if (yield_accum) accum_starts();
        yield_index = 0;
        yield_flag_reads = 0;
        yield_accept_cycle = cycle;
        yield_accept_index = pass_index;
        for (int row = 0; row < NUM_ROWS; row++) begin
          for (int col = 0; col < NUM_COLS; col++) begin
            yield_block[row][col] = yield_missing[row] ? 8'h00 :
                bufmem[yield_slot][col/SLICE_COLS][row][8*(col%SLICE_COLS)+:8];
          end
        end
      end else if (start_fire) begin
        pass_running = 1'b1;
        pass_yield_cycles = 0;
        last_pass_request = cycle;
        pass_slot = pass.start_slot;
        pass_bank = pass.start_bank;
        pass_missing = pass.start_missing;
        pass_redo = pass.start_redo;
        pass_accum = pass.start_accum && !pass.start_redo;
        pass_combine = pass.start_combine;
        pass_source = pass.start_src_slot;
        taken_expect = '0;
        for (int row = 0; row < NUM_ROWS; row++) words_taken[row] = '0;
        pass_index = 0;
        pass_start_cycle = cycle;
        block_ready = 1'b0;
        backs_seen = '0;
        replaced_expect = '0;
        flag_written = '0;
        for (int row = 0; row < NUM_ROWS; row++) flag_words_written[row] = '0;
        flag_read_rows  = '0;
        pass_flag_reads = 0;
        copy_expect.delete();
        // staged rows of the slot, in entry order, where the stored row was not exact
        if (pass_redo) begin
          for (int e = 0; e < STAGE_ROWS; e++) begin
            if (stage.tag_valid[e] && stage.tag_slot[e] == pass_slot &&
                !pass.start_exact[stage.tag_row[e]]) begin
              replaced_expect[stage.tag_row[e]] = 1'b1;
              replaced_flags[stage.tag_row[e]] = stage_flags[e];
              flag_kept[pass_slot][stage.tag_row[e]] = stage_flags[e];
              for (int k = 0; k < NUM_SLICES; k++) begin
                copy_expect.push_back('{slice_t'(k), stage.tag_row[e], stage_mem[e][k]});
              end
            end
          end
          pass_missing &= ~replaced_expect;
        end
        // rows taken from the retained copy, where no staged row replaces them and not missing
        if (pass_combine) begin
          taken_expect = pass.start_take & ~replaced_expect & ~pass.start_missing;
          for (int row = 0; row < NUM_ROWS; row++) begin
            for (int k = 0; k < NUM_SLICES; k++) source_copy[k][row] = bufmem[pass_source][k][row];
            if (taken_expect[row]) flag_kept[pass_slot][row] = flag_table[pass_source][row];
          end
        end
        if (pass_accum) begin
          accum_starts();
          build_pass_block();
        end
      end
    end

    // buffer responses exactly two cycles after the request
    if (responses.size() != 0 && responses[0].drive_at == cycle) begin
      automatic response_t response = responses.pop_front();
      buf_port.rsp_valid <= 1'b1;
      buf_port.rsp_rdata <= response.data;
    end else begin
      buf_port.rsp_valid <= 1'b0;
      buf_port.rsp_rdata <= 'x;
    end
    buf_port.req_ready <= rst_n && ($urandom_range(99) < buf_ready_rate);
    cmb_grant <= $urandom_range(99) < cmb_ready_rate;
    job.ready <= $urandom_range(99) < job_ready_rate;
    stage.rd_ready <= rst_n && ($urandom_range(99) < stage_ready_rate);
    rst_wr.req_ready <= rst_n && ($urandom_range(99) < back_ready_rate);
    if (stage_responses.size() != 0 && stage_responses[0].drive_at == cycle) begin
      automatic stage_response_t response = stage_responses.pop_front();
      stage.rsp_valid <= 1'b1;
      stage.rsp_data  <= response.data;
      stage.rsp_flags <= response.flags;
    end else begin
      stage.rsp_valid <= 1'b0;
      stage.rsp_data  <= 'x;
      stage.rsp_flags <= 'x;
    end

    // Flag reads answer two cycles after they are taken. Ready drops at random beyond what
    // ingest does, and in the cycle in which ingest writes the table.
    if (flag_responses.size() != 0 && flag_responses[0].drive_at == cycle) begin
      rflag.rsp_valid <= 1'b1;
      rflag.rsp_flags <= flag_responses.pop_front().flags;
    end else begin
      rflag.rsp_valid <= 1'b0;
      rflag.rsp_flags <= 'x;
    end
    rflag.rd_ready <= rst_n && !ingest_writing && ($urandom_range(99) < flag_ready_rate);
    rflag.wr_ready <= rst_n && !ingest_writing && ($urandom_range(99) < flag_write_rate);

    // reset, with a request on each input in the first cycle after it
    first_cycle <= 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= reset_left == 0;
      first_cycle <= reset_left == 0;
      req.valid <= reset_left == 0;
      req.col <= first_col;
      req.slot <= slot_t'($urandom_range(NUM_SLOTS - 1));
      req.ctx <= ctx_t'(0);
      row_corr.valid <= reset_left == 0;
      row_corr.ctx <= ctx_t'(0);
      row_corr.row <= first_update.row;
      row_corr.col <= first_update.col;
      row_corr.value <= first_update.value;
      verdict.valid <= 1'b0;
    end else begin
      drive_requests();
    end
    reset_before = !rst_n;
  end

  task automatic drive_requests();
    ctx_t context_index;

    if (!req.valid || req_fire) begin
      if (req_queue.size() != 0) begin
        req.valid <= 1'b1;
        req.col   <= req_queue.pop_front();
        req.slot  <= slot_t'($urandom_range(NUM_SLOTS - 1));
        req.ctx   <= ctx_t'(0);
      end else if ($urandom_range(99) < req_rate) begin
        req.valid <= 1'b1;
        req.col   <= pick_column();
        req.slot  <= slot_t'($urandom_range(NUM_SLOTS - 1));
        req.ctx   <= pick_context();
      end else begin
        req.valid <= 1'b0;
      end
    end

    if (!row_corr.valid || update_fire) begin
      context_index = pick_context();
      if (update_queue.size() != 0) begin
        automatic update_t update = update_queue.pop_front();
        row_corr.valid <= 1'b1;
        row_corr.row   <= update.row;
        row_corr.col   <= update.col;
        row_corr.value <= update.value;
        context_index = update.ctx;
      end else if ($urandom_range(99) < update_rate) begin
        row_corr.valid <= 1'b1;
        row_corr.row   <= ($urandom_range(15) == 0) ? row_t'(EXT_ROW) : row_t'($urandom_range(255));
        row_corr.col   <= pick_column();
        row_corr.value <= gf_t'($urandom_range(255, 1));
      end else begin
        row_corr.valid <= 1'b0;
      end
      row_corr.ctx  <= context_index;
      row_corr.slot <= ctx.slot[context_index];
    end

    context_index = pick_context();
    if (clear_queue.size() != 0) begin
      automatic clear_t clear = clear_queue.pop_front();
      verdict.valid <= 1'b1;
      verdict.ok <= 1'b1;
      verdict.col <= clear.col;
      context_index = clear.ctx;
      clears_sent++;
    end else if ($urandom_range(99) < clear_rate) begin
      verdict.valid <= 1'b1;
      verdict.ok <= $urandom_range(3) != 0;
      verdict.col <= pick_column();
      clears_sent++;
    end else begin
      verdict.valid <= 1'b0;
    end
    verdict.ctx <= context_index;
    verdict.slot <= ctx.slot[context_index];
    verdict.num_corr <= '0;
  endtask

  // The first pass of a yield starts at a slice boundary of the re-pass, no later than the one
  // after the slice in progress when it was taken.
  task automatic yield_begins();
    yield_started = 1'b1;
    yield_stop_index = pass_index;
    yield_copies_left = copy_expect.size();
    yield_hold_from = last_pass_request + 1;
    yield_delay = cycle - yield_accept_cycle;
    if (pass_running) begin
      check(pass_index % NUM_ROWS == 0, $sformatf(
            "yield after re-pass request %0d, not at a slice boundary", pass_index));
      check(pass_index / NUM_ROWS <= yield_accept_index / NUM_ROWS + 1, $sformatf(
            "yield at re-pass request %0d, taken at %0d", pass_index, yield_accept_index));
    end
    check(pass_running != yield_after_end, pass_running ?
          "first pass yielded to in the last slice" : "first pass waited for the re-pass end");
  endtask

  task automatic accum_starts();
    zero_writes = 0;
    map_writes = 0;
    for (int row = 0; row < NUM_ROWS; row++) zero_seen[row] = '0;
  endtask

  // a flag read of a hand-over's sparse pass names a word of the row's mask
  task automatic accum_flag_read();
    check(acc_mask_kept[rflag.rd_row][rflag.rd_word], $sformatf(
          "sparse pass read flag word %0d of row %0d, not in its mask", rflag.rd_word,
          rflag.rd_row));
    check(!acc_holding || acc_next_slice == NUM_SLICES, "flag read before the hand-over's reads");
    if (rflag.rd_ready) acc_flag_reads++;
  endtask

  // the accumulator's sums and masks of the arrived rows of a slot
  task automatic accumulate(input int slot, input row_map_t missing);
    acc_mask_bits = 0;
    for (int col = 0; col < NUM_COLS; col++) acc_syn[col] = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      acc_mask_kept[row] = '0;
      if (!missing[row]) begin
        for (int col = 0; col < NUM_COLS; col++) begin
          gf_t symbol = bufmem[slot][col/SLICE_COLS][row][8*(col%SLICE_COLS)+:8];
          if (symbol != 8'h00) begin
            for (int j = 0; j < NUM_CSYN; j++) begin
              acc_syn[col][j] ^= field_multiply(symbol, locator_power[row][j]);
            end
          end
        end
        for (int k = 0; k < FLAG_WORDS; k++) begin
          acc_mask_kept[row][k] = flag_word_of(flag_kept[slot][row], k) != '0;
        end
        acc_mask_bits += $countones(acc_mask_kept[row]);
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_holding <= 1'b0;
    end else begin
      if (dut.accho.start) begin
        automatic logic yielded = yield_running && yield_accum;
        check(!acc_holding, "hand-over started while one runs");
        check((yielded || pass_accum) && dut.accho.start_slot == (yielded ? yield_slot : pass_slot),
              "hand-over start outside a hand-over or of the wrong slot");
        acc_slot = dut.accho.start_slot;
        acc_missing = yielded ? yield_missing : pass_missing;
        accumulate(int'(acc_slot), acc_missing);
        if (yielded && !yield_started) yield_begins();
        acc_holding <= 1'b1;
        acc_next_slice = 0;
        acc_starts++;
        for (int row = 0; row < NUM_ROWS; row++) acc_mask[row] <= acc_mask_kept[row];
      end
      if (dut.accho.rd_valid) begin
        check(acc_holding && !dut.accho.start && int'(dut.accho.rd_slice) == acc_next_slice,
              $sformatf("accumulator read of slice %0d, expected %0d", dut.accho.rd_slice,
                        acc_next_slice));
        for (int lane = 0; lane < SLICE_COLS; lane++) begin
          automatic int col = SLICE_COLS * int'(dut.accho.rd_slice) + lane;
          acc_data[lane] <= (col < NUM_COLS) ? acc_syn[col] : '0;
        end
        acc_next_slice++;
        acc_last_read = cycle;
      end else if (acc_holding) begin
        for (int lane = 0; lane < SLICE_COLS; lane++) begin
          acc_data[lane] <= csyn_vec_t'(random_bits($bits(csyn_vec_t)));
        end
      end
      if (dut.flag_write && ((pass_running && pass_accum && !yield_running) ||
                             (yield_running && yield_accum))) begin
        map_writes++;
      end
      if (dut.accho.finish) begin
        check(acc_holding && acc_next_slice == NUM_SLICES && acc_last_read == cycle - 1,
              "hand-over finish before its last read or not right after it");
        acc_holding <= 1'b0;
        acc_finishes++;
        for (int row = 0; row < NUM_ROWS; row++) acc_mask[row] <= FLAG_WORDS'($urandom());
      end
    end
  end

  // source handshakes of the unit
  always @(posedge clk) begin
    if (rst_n && $past(rst_n) && $past(buf_port.req_valid && !buf_port.req_ready)) begin
      check(buf_port.req_valid && buf_port.req_write == $past(buf_port.req_write
            ) && buf_port.req_row == $past(buf_port.req_row) && buf_port.req_slice == $past(
            buf_port.req_slice), "buffer request dropped or changed");
    end
    if (rst_n && $past(rst_n) && $past(stage.rd_valid && !stage.rd_ready)) begin
      check(stage.rd_valid && stage.rd_index == $past(stage.rd_index) && stage.rd_slice == $past(
            stage.rd_slice), "staging read dropped or changed");
    end
    if (rst_n && $past(rst_n) && $past(rst_wr.req_valid && !rst_wr.req_ready)) begin
      check(rst_wr.req_valid && rst_wr.req_row == $past(rst_wr.req_row) && rst_wr.req_slot == $past(
            rst_wr.req_slot) && rst_wr.req_s1 == $past(rst_wr.req_s1) && rst_wr.req_s2 == $past(
            rst_wr.req_s2), "write-back dropped or changed");
    end
    if (rst_n && $past(rst_n) && $past(job.valid && !job.ready)) begin
      check(job.valid && job.col == $past(job.col) && job.syn == $past(job.syn),
            "column job dropped or changed");
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) watchdog_expired();
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // random block in a slot, with rows of zeros and all-zero columns mixed in
  task automatic fill_slot(input int slot, input int sparse);
    fill_flags(slot);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        word_t word = random_word();
        if (sparse != 0) begin
          for (int lane = 0; lane < SLICE_COLS; lane++) begin
            if ($urandom_range(99) < sparse) word[8*lane+:8] = 8'h00;
          end
        end
        if (slice == NUM_SLICES - 1) word[127:120] = 8'h00;
        bufmem[slot][slice][row] = word;
      end
    end
  endtask

  function automatic row_map_t random_missing(input int count);
    row_map_t missing = '0;
    for (int i = 0; i < count; i++) missing[$urandom_range(NUM_ROWS-1)] = 1'b1;
    return missing;
  endfunction

  task automatic run_pass(input int slot, input int bank, input row_map_t missing,
                          input bit redo = 1'b0, input row_map_t exact = '0,
                          input bit combine = 1'b0, input int source = 0,
                          input row_map_t take = '0, input bit accum = 1'b0);
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (missing[row])
        flag_table[slot][row] = random_flags() | (row_flags_t'(1) << (row % NUM_COLS));
    end
    pass.start_valid <= 1'b1;
    pass.start_slot <= slot_t'(slot);
    pass.start_bank <= bank_t'(bank);
    pass.start_missing <= missing;
    pass.start_redo <= redo;
    pass.start_exact <= exact;
    pass.start_combine <= combine;
    pass.start_src_slot <= slot_t'(source);
    pass.start_take <= take;
    pass.start_accum <= accum;
    @(posedge clk);
    while (!(pass.start_valid && pass.start_ready)) @(posedge clk);
    pass.start_valid <= 1'b0;
    pass.start_redo <= $urandom_range(1);
    pass.start_exact <= {8{$urandom()}};
    pass.start_combine <= $urandom_range(1);
    pass.start_src_slot <= slot_t'($urandom_range(7));
    pass.start_take <= {8{$urandom()}};
    pass.start_accum <= !accum;
  endtask

  // The combined slot holds the retained copy's rows where taken, and the retained slot is as it
  // was at the start.
  task automatic check_combined();
    int wrong_taken = 0;
    int wrong_source = 0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (bufmem[pass_source][k][row] != source_copy[k][row]) wrong_source++;
        if (taken_expect[row] && (bufmem[pass_slot][k][row] != source_copy[k][row] ||
                                  !words_taken[row][k]))
          wrong_taken++;
        if (taken_expect[row] && flag_table[pass_slot][row] != flag_table[pass_source][row])
          wrong_taken++;
      end
    end
    check_value(wrong_taken, 0, "taken words or flags not in the combined slot");
    check_value(wrong_source, 0, "retained words changed");
  endtask

  // staged rows: some of the slot, some of other slots, the rest free
  task automatic fill_stage(input int slot, input int own, input int others);
    row_map_t used = '0;
    for (int e = 0; e < STAGE_ROWS; e++) stage.tag_valid[e] = 1'b0;
    for (int i = 0; i < own + others; i++) begin
      int e;
      int row;
      do e = $urandom_range(STAGE_ROWS - 1); while (stage.tag_valid[e]);
      stage.tag_valid[e] = 1'b1;
      if (i < own) begin
        do row = $urandom_range(NUM_ROWS - 1); while (used[row]);
        used[row] = 1'b1;
        stage.tag_slot[e] = slot_t'(slot);
      end else begin
        row = $urandom_range(NUM_ROWS - 1);
        stage.tag_slot[e] = slot_t'((slot + 1 + $urandom_range(NUM_SLOTS - 2)) % NUM_SLOTS);
      end
      stage.tag_row[e] = row_t'(row);
      stage_flags[e]   = random_flags();
      if (i < own && i % 2 == 0) stage_flags[e][$urandom_range(NUM_COLS-1)] = 1'b1;
      for (int k = 0; k < NUM_SLICES; k++) begin
        stage_mem[e][k] = random_word();
        if (k == NUM_SLICES - 1) stage_mem[e][k][127:120] = 8'h00;
      end
    end
  endtask

  // rows of the slot that the staging store holds
  function automatic row_map_t staged_rows(input int slot);
    row_map_t rows = '0;
    for (int e = 0; e < STAGE_ROWS; e++) begin
      if (stage.tag_valid[e] && stage.tag_slot[e] == slot_t'(slot)) rows[stage.tag_row[e]] = 1'b1;
    end
    return rows;
  endfunction

  // replaced rows of the pass whose staged copy has flags
  function automatic int flagged_replaced();
    int rows = 0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (replaced_expect[row] && replaced_flags[row] != '0) rows++;
    end
    return rows;
  endfunction

  // taken rows of the pass whose retained copy has flags
  function automatic int flagged_taken();
    int rows = 0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (taken_expect[row] && flag_kept[pass_slot][row] != '0) rows++;
    end
    return rows;
  endfunction

  // flag reads of a slot in the running pass
  function automatic int flag_reads_of(input int slot);
    return (pass_slot == slot_t'(slot)) ? pass_flag_reads : 0;
  endfunction

  // content, flag maps and count of the first pass of a yield
  task automatic yield_expect();
    flag_count_t count = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      for (int col = 0; col < NUM_COLS; col++) held[yield_bank][row][col] = yield_block[row][col];
    end
    for (int col = 0; col < NUM_COLS; col++) held_flags[yield_bank][col] = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (!yield_missing[row]) begin
        count += flag_count_t'($countones(flag_kept[yield_slot][row]));
        for (int col = 0; col < NUM_COLS; col++)
        held_flags[yield_bank][col][row] = flag_kept[yield_slot][row][col];
      end
    end
    slot_count[yield_slot] = count;
  endtask

  // Offer a first pass once the running pass has made the given number of requests, and wait
  // until both are done.
  task automatic yield_at(input int index, input int slot, input int bank,
                          input row_map_t missing, input bit after_end = 1'b0,
                          input int delay = 0, input bit accum = 1'b0);
    int waited = 0;
    yield_after_end = after_end;
    @(posedge clk);
    while (pass_running && pass_index < index) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * BLOCK_WORDS * 10) $fatal(1, "csyn: pass never reached the yield point");
    end
    wait_cycles(delay);
    check(pass_running, "re-pass ended before the first pass was offered");
    if (!accum) fill_slot(slot, 0);
    run_pass(slot, bank, missing, 1'b0, '0, 1'b0, 0, '0, accum);
    if (after_end) check(!yield_running, "first pass taken in the last slice of a re-pass");
    wait_pass();
    waited = 0;
    while (yield_running) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * BLOCK_WORDS * 10) $fatal(1, "csyn: first pass never finished");
    end
  endtask

  task automatic wait_pass();
    int waited = 0;
    @(posedge clk);
    while (pass_running) begin
      @(posedge clk);
      waited++;
      if (waited > 4 * BLOCK_WORDS * 10) $fatal(1, "csyn: pass never finished");
    end
  endtask

  task automatic wait_updates();
    int waited = 0;
    while (update_queue.size() != 0 || row_corr.valid || pass.upd_busy[0] || pass.upd_busy[1] ||
           pass.upd_busy[2]) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "csyn: updates never finished");
    end
  endtask

  task automatic wait_jobs();
    int waited = 0;
    while (req_queue.size() != 0 || req.valid || job_expect.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "csyn: column jobs never finished");
    end
  endtask

  // read every column of a bank through context 0 and compare its flag
  task automatic sweep_columns(input int bank);
    ctx.bank[0] <= bank_t'(bank);
    @(posedge clk);
    for (int col = 0; col < NUM_COLS; col++) begin
      csyn_vec_t syn = column_syndromes(bank, col);
      check(pass.col_nz[bank][col] == (syn != '0), $sformatf(
            "bank %0d column %0d flag %0b", bank, col, pass.col_nz[bank][col]));
      req_queue.push_back(col_t'(col));
    end
    wait_jobs();
  endtask

  task automatic check_buffer_zeroed(input int slot, input row_map_t missing);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (missing[row]) check(bufmem[slot][slice][row] == '0, "missing row left in the buffer");
      end
    end
  endtask

  // point contexts 0 and 1 at their banks
  task automatic use_banks(input int bank0, input int bank1);
    ctx.bank[0] <= bank_t'(bank0);
    ctx.bank[1] <= bank_t'(bank1);
    @(posedge clk);
  endtask

  // flags of a slot: none, random, or single slices and both slices of some words
  task automatic shape_flags(input int slot, input int shape);
    for (int row = 0; row < NUM_ROWS; row++) begin
      row_flags_t flags = '0;
      if (shape == 1) flags = random_flags();
      if (shape == 2) begin
        if (row % 7 == 0) flags[2*SLICE_COLS+$urandom_range(SLICE_COLS-1)] = 1'b1;
        if (row % 11 == 3) flags[7*SLICE_COLS+$urandom_range(SLICE_COLS-1)] = 1'b1;
        if (row % 13 == 5) begin
          flags[4*SLICE_COLS+$urandom_range(SLICE_COLS-1)] = 1'b1;
          flags[5*SLICE_COLS+$urandom_range(SLICE_COLS-1)] = 1'b1;
        end
        if (row == 200) flags[10*SLICE_COLS+$urandom_range(LAST_BEAT_BYTES-1)] = 1'b1;
      end
      flag_kept[slot][row]  = flags;
      flag_table[slot][row] = flags;
    end
  endtask

  // cycle budget of a hand-over: 200, 11 per missing row, 1 per flag word read and 16 per
  // slice with flags, and the map writes that the flagged slices take
  function automatic int accum_budget(input int slot, input row_map_t missing, output int writes);
    int reads = 0;
    logic [NUM_SLICES-1:0] slices = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (!missing[row]) begin
        padded_flags_t padded = padded_flags_t'(flag_kept[slot][row]);
        for (int k = 0; k < FLAG_WORDS; k++) begin
          if (padded[FLAG_WORD_W*k+:FLAG_WORD_W] != '0) reads++;
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (padded[SLICE_COLS*slice+:SLICE_COLS] != '0) slices[slice] = 1'b1;
        end
      end
    end
    writes = SLICE_COLS * $countones(slices) - (slices[NUM_SLICES-1] ? 1 : 0);
    return 200 + NUM_SLICES * $countones(missing) + reads + SLICE_COLS * $countones(slices);
  endfunction

  // Send a block's arrived rows to the accumulators as ingest does, a row's end in the cycle
  // after its last beat, and wait until its hand-over may start.
  task automatic ingest_block(input int slot, input row_map_t missing);
    int waited = 0;
    acc_in.open_valid  <= 1'b1;
    acc_in.open_slot   <= slot_t'(slot);
    acc_in.open_enable <= 1'b1;
    @(posedge clk);
    acc_in.open_valid <= 1'b0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (!missing[row]) begin
        padded_flags_t padded = padded_flags_t'(flag_kept[slot][row]);
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          acc_in.beat_valid <= 1'b1;
          acc_in.beat_slot  <= slot_t'(slot);
          acc_in.beat_row   <= row_t'(row);
          acc_in.beat_slice <= slice_t'(slice);
          acc_in.beat_data  <= bufmem[slot][slice][row];
          acc_in.beat_flags <= padded[SLICE_COLS*slice+:SLICE_COLS];
          @(posedge clk);
        end
        acc_in.beat_valid    <= 1'b0;
        acc_in.end_valid     <= 1'b1;
        acc_in.end_slot      <= slot_t'(slot);
        acc_in.end_accept    <= 1'b1;
        acc_in.end_duplicate <= 1'b0;
        @(posedge clk);
        acc_in.end_valid <= 1'b0;
      end
    end
    acc_in.close_valid <= 1'b1;
    acc_in.close_slot  <= slot_t'(slot);
    @(posedge clk);
    acc_in.close_valid <= 1'b0;
    while (!pass.accum_ready[slot]) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_TIMEOUT) $fatal(1, "csyn: accumulated block never ready");
    end
  endtask

  // A hand-over of a block, then a full pass of the same content into another bank. Both banks
  // and both counts must match the content.
  task automatic accum_case(input string name, input int slot, input int bank,
                            input int full_bank, input row_map_t missing, input int shape,
                            input bit fill = 1'b1, input bit timed = 1'b1,
                            input int busy_cycles = 0);
    int budget;
    int writes;
    flag_count_t accum_count;
    string note;
    if (fill) fill_slot(slot, 0);
    shape_flags(slot, shape);
    budget = accum_budget(slot, missing, writes);
    note = timed ? "" : ", not applied under back-pressure";
    ingest_block(slot, missing);
    if (busy_cycles != 0) begin
      busy_model[slot] = 1'b1;
      fork
        begin
          wait_cycles(busy_cycles);
          busy_model[slot] <= 1'b0;
        end
      join_none
    end
    run_pass(slot, bank, missing, 1'b0, '0, 1'b0, 0, '0, 1'b1);
    wait_pass();
    accum_count = pass.done_flagged;
    $display("csyn: %s: hand-over took %0d cycles with %0d missing rows, %0d flag reads and %0d map writes (budget %0d%s)",
             name, pass_cycles, $countones(missing), pass_flag_reads, map_writes, budget, note);
    if (timed) check(pass_cycles <= budget, $sformatf("hand-over took %0d cycles", pass_cycles));
    check_value(map_writes, writes, "map writes of the sparse pass");
    check_buffer_zeroed(slot, missing);
    sweep_columns(bank);
    run_pass(slot, full_bank, missing);
    wait_pass();
    check_value(accum_count, pass.done_flagged, "flagged bytes of the hand-over and the full pass");
    check_buffer_zeroed(slot, missing);
    sweep_columns(full_bank);
    report(name);
  endtask

  task automatic stop_random();
    req_rate = 0;
    update_rate = 0;
    clear_rate = 0;
  endtask

  row_map_t missing;
  row_map_t handed_missing;
  row_map_t exact;
  row_map_t take;
  col_map_t flags_snapshot;
  int first_cycle_jobs;
  int flag_checks;
  int yield_points[5] = '{0, 100, 5 * NUM_ROWS + 77, 9 * NUM_ROWS + 200, 10 * NUM_ROWS + 50};

  initial begin
    unit_start("csyn");
    void'($urandom(seed));
    build_locator_powers();
    pass.start_valid = 1'b0;
    pass.start_slot = '0;
    pass.start_bank = '0;
    pass.start_missing = '0;
    pass.start_redo = 1'b0;
    pass.start_exact = '0;
    pass.start_combine = 1'b0;
    pass.start_src_slot = '0;
    pass.start_take = '0;
    pass.start_accum = 1'b0;
    for (int e = 0; e < STAGE_ROWS; e++) begin
      stage.tag_valid[e] = 1'b0;
      stage.tag_slot[e]  = '0;
      stage.tag_row[e]   = '0;
    end
    stage.rd_ready = 1'b0;
    stage.rsp_valid = 1'b0;
    stage.rsp_flags = '0;
    rst_wr.req_ready = 1'b0;
    rflag.rd_ready = 1'b0;
    rflag.rsp_valid = 1'b0;
    rflag.rsp_flags = '0;
    rflag.wr_ready = 1'b0;
    req.valid = 1'b0;
    req.col = '0;
    req.slot = '0;
    job.ready = 1'b0;
    row_corr.valid = 1'b0;
    row_corr.slot = '0;
    row_corr.row = '0;
    row_corr.col = '0;
    row_corr.value = '0;
    verdict.valid = 1'b0;
    verdict.ok = 1'b0;
    verdict.col = '0;
    verdict.num_corr = '0;
    buf_port.req_ready = 1'b0;
    buf_port.rsp_valid = 1'b0;
    req.ctx = '0;
    row_corr.ctx = '0;
    verdict.ctx = '0;
    clear_contexts(ctx);
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx.active[c] = 1'b1;
      ctx.slot[c] = slot_t'(c);
    end
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);

    // full-rate pass, timed
    fill_slot(2, 0);
    missing = random_missing(12);
    missing[0] = 1'b1;
    run_pass(2, 0, missing);
    wait_pass();
    $display(
        "csyn: pass cycles %0d with the buffer and flag table always ready (target %0d plus tail)",
        pass_cycles, BLOCK_WORDS);
    $display("csyn: %0d flagged bytes, %0d flag reads", pass.done_flagged, flag_reads);
    check(pass_cycles <= BLOCK_WORDS + PASS_TAIL, $sformatf("pass took %0d cycles", pass_cycles));
    check_buffer_zeroed(2, missing);
    sweep_columns(0);
    report("full-rate pass");

    // every row arrived, to measure the flag reads of a whole block
    fill_slot(2, 0);
    run_pass(2, 0, '0);
    wait_pass();
    $display("csyn: flag bits read per block pass %0d, %0d reads of %0d bits (at most %0d x %0d)",
             pass_flag_reads * FLAG_RAM_W, pass_flag_reads, FLAG_RAM_W, BLOCK_WORDS, FLAG_RAM_W);
    check(pass_flag_reads * FLAG_RAM_W <= BLOCK_WORDS * FLAG_RAM_W, "flag bits read per pass");
    check(pass_cycles <= BLOCK_WORDS + PASS_TAIL, $sformatf("pass took %0d cycles", pass_cycles));
    check_buffer_zeroed(2, '0);
    sweep_columns(0);
    report("full pass with every row");

    // back-pressure from the buffer and the solvers, extension row missing
    buf_ready_rate  = 60;
    job_ready_rate  = 50;
    flag_ready_rate = 60;
    fill_slot(5, 0);
    missing = random_missing(40);
    missing[EXT_ROW] = 1'b1;
    run_pass(5, 1, missing);
    wait_pass();
    check_buffer_zeroed(5, missing);
    sweep_columns(1);
    $display("csyn: flag table held off %0d reads", flag_read_stalls);
    check(flag_read_stalls > 0, "no back-pressure on the flag reads");
    flag_ready_rate = 100;
    report("pass under back-pressure");

    // sparse block with many zero columns, no missing rows
    buf_ready_rate = 80;
    fill_slot(1, 97);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int row = 0; row < NUM_ROWS; row++) bufmem[1][slice][row][8*3+:8] = 8'h00;
    end
    run_pass(1, 0, '0);
    wait_pass();
    sweep_columns(0);
    report("sparse block");

    // every row missing
    fill_slot(3, 0);
    run_pass(3, 1, '1);
    wait_pass();
    check_buffer_zeroed(3, '1);
    sweep_columns(1);
    report("every row missing");

    // updates and clears in bank 0 while a pass fills bank 1
    fill_slot(2, 0);
    run_pass(2, 0, random_missing(5));
    wait_pass();
    ctx.bank[0] <= bank_t'(0);
    fill_slot(4, 0);
    run_pass(4, 1, random_missing(8));
    update_rate = 60;
    clear_rate = 3;
    req_rate = 30;
    job_ready_rate = 70;
    wait_cycles(3000);
    stop_random();
    wait_updates();
    wait_jobs();
    wait_pass();
    sweep_columns(0);
    sweep_columns(1);
    report("updates beside a pass");

    // hot columns: back-to-back updates, clears and jobs on one column
    ctx.bank[0] <= bank_t'(1);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 3; i++) hot[i] = col_t'($urandom_range(NUM_COLS - 1));
      hot_columns = 1;
      update_rate = 90;
      clear_rate = 10;
      req_rate = 40;
      wait_cycles(500);
      stop_random();
      wait_updates();
      wait_jobs();
      sweep_columns(1);
    end
    hot_columns = 0;
    report("hot columns");

    // a clear in the cycle an update of its column is taken, and clears of pending updates
    ctx.bank[0] <= bank_t'(1);
    @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      automatic col_t col = col_t'($urandom_range(NUM_COLS - 1));
      update_queue.push_back(random_update(col, 0));
      update_queue.push_back(random_update(col, 0));
      wait_cycles($urandom_range(3));
      clear_queue.push_back('{col, ctx_t'(0)});
      wait_cycles($urandom_range(4));
    end
    wait_updates();
    sweep_columns(1);

    // a clear at every offset behind two updates of different columns, so that it meets
    // each stage of the pipeline, the second pending write included
    for (int offset = 0; offset < 14; offset++) begin
      automatic col_t first = col_t'($urandom_range(NUM_COLS - 1));
      automatic col_t second = col_t'((int'(first) + 1 + $urandom_range(NUM_COLS - 2)) % NUM_COLS);
      update_queue.push_back(random_update(first, 0));
      update_queue.push_back(random_update(second, 0));
      wait_cycles(offset);
      clear_queue.push_back('{second, ctx_t'(0)});
      wait_cycles(2);
      wait_updates();
      req_queue.push_back(first);
      req_queue.push_back(second);
      wait_jobs();
    end
    report("clears meeting updates");

    // re-pass: staged rows copied, missing rows zero, row and column syndromes from the content
    stage_ready_rate = 50;
    back_ready_rate  = 30;
    buf_ready_rate   = 70;
    flag_write_rate  = 40;
    flag_ready_rate  = 80;
    fill_slot(3, 0);
    fill_stage(3, 14, 12);
    missing = random_missing(20) | (staged_rows(3) & random_missing(128));
    exact   = ~missing & (random_missing(120) | (staged_rows(3) & random_missing(80)));
    run_pass(3, 1, missing, 1'b1, exact);
    wait_pass();
    check(copies_done == NUM_SLICES * $countones(replaced_expect), "copy count");
    check_buffer_zeroed(3, pass_missing);
    sweep_columns(1);
    $display(
        "csyn: re-pass replaced %0d rows, %0d staged rows of the slot exact, %0d missing left",
        $countones(replaced_expect), $countones(staged_rows(3) & exact), $countones(pass_missing));
    $display("csyn: re-pass held off %0d staging reads and %0d write-backs", stage_stalls,
             back_stalls);
    check(stage_stalls > 0 && back_stalls > 0,
          "no back-pressure on the staging reads or write-backs");
    $display("csyn: re-pass wrote the flag words of %0d rows, %0d of them flagged, %0d held off",
             $countones(flag_written), flagged_replaced(), flag_write_stalls);
    check(flagged_replaced() > 0 && flag_write_stalls > 0,
          "no flagged replaced row or no back-pressure on the flag writes");
    flag_write_rate = 100;
    flag_ready_rate = 100;
    report("re-pass under back-pressure");

    // full-rate re-pass, timed
    stage_ready_rate = 100;
    back_ready_rate  = 100;
    buf_ready_rate   = 100;
    fill_slot(4, 0);
    fill_stage(4, 8, 4);
    run_pass(4, 0, random_missing(6), 1'b1, '0);
    wait_pass();
    sweep_columns(0);
    check(flagged_replaced() > 0, "no flagged replaced row");
    $display("csyn: re-pass cycles %0d with 8 rows copied and every port ready", pass_cycles);
    check(pass_cycles <= BLOCK_WORDS + NUM_SLICES * 8 + STAGE_ROWS + 2 * PASS_TAIL, $sformatf(
          "re-pass took %0d cycles", pass_cycles));
    report("full-rate re-pass");

    // no row to replace: the slot's staged rows were all exact, or none is staged
    fill_stage(2, 6, 10);
    exact = staged_rows(2);
    flags_snapshot = pass.col_nz[1];
    run_pass(2, 1, random_missing(4) & ~exact, 1'b1, exact);
    wait_pass();
    check(pass_cycles < STAGE_ROWS + PASS_TAIL, $sformatf(
          "empty re-pass took %0d cycles", pass_cycles));
    $display("csyn: empty re-pass reported %0d flagged bytes, the slot's first pass %0d",
             pass.done_flagged, slot_count[2]);
    check(pass.col_nz[1] == flags_snapshot, "empty re-pass changed the bank's flags");
    fill_stage(2, 0, 20);
    run_pass(2, 1, '0, 1'b1, '0);
    wait_pass();
    check(pass.col_nz[1] == flags_snapshot, "re-pass with nothing staged changed the bank");
    sweep_columns(1);
    report("re-pass with nothing to replace");

    // a normal pass after re-passes
    fill_slot(5, 0);
    run_pass(5, 1, random_missing(7));
    wait_pass();
    sweep_columns(1);
    report("normal pass after re-passes");

    // combine under back-pressure: taken rows with flags, staged rows over take, take on missing
    // rows, and rows exact at arrival that keep their stored copy against a staged one
    stage_ready_rate = 60;
    back_ready_rate  = 40;
    buf_ready_rate   = 70;
    cmb_ready_rate   = 60;
    flag_write_rate  = 50;
    flag_ready_rate  = 80;
    fill_slot(0, 0);
    fill_slot(3, 0);
    fill_stage(3, 16, 8);
    missing = random_missing(24) | (staged_rows(3) & random_missing(128));
    exact   = ~missing & (random_missing(100) | (staged_rows(3) & random_missing(80)));
    take    = random_missing(160) | staged_rows(3) | (missing & random_missing(128));
    run_pass(3, 1, missing, 1'b1, exact, 1'b1, 0, take);
    wait_pass();
    check_buffer_zeroed(3, pass_missing);
    sweep_columns(1);
    $display("csyn: combine took %0d rows, %0d with flags, staged rows replaced %0d",
             $countones(taken_expect), flagged_taken(), $countones(replaced_expect));
    $display("csyn: combine dropped take on %0d replaced and %0d missing rows",
             $countones(take & replaced_expect),
             $countones(take & pass.start_missing & ~replaced_expect));
    $display("csyn: combine wrote %0d words and %0d flag words, %0d words refused", cmb_writes,
             combine_flag_writes, cmb_refusals);
    check(
        flagged_taken() > 0 && (take & replaced_expect) != '0 &&
          (take & missing & ~replaced_expect) != '0 && (take & exact & staged_rows(
        3)) != '0 && cmb_refusals > 0, "combine case missed a kind of row or the back-pressure");
    stage_ready_rate = 100;
    back_ready_rate  = 100;
    buf_ready_rate   = 100;
    cmb_ready_rate   = 100;
    flag_write_rate  = 100;
    flag_ready_rate  = 100;
    report("combine under back-pressure");

    // Full rate: a re-pass of a slot, then combines of it with take maps of several shapes, each
    // within 64 cycles of the re-pass.
    fill_slot(5, 0);
    fill_slot(2, 0);
    fill_stage(5, 8, 4);
    missing = random_missing(6);
    run_pass(5, 0, missing, 1'b1, '0);
    wait_pass();
    sweep_columns(0);
    redo_cycles = pass_cycles;
    for (int shape = 0; shape < 5; shape++) begin
      case (shape)
        0: take = random_missing(128);
        1: take = '1;
        2: take = '0;
        3: for (int row = 0; row < NUM_ROWS; row++) take[row] = row % 2 == 0;
        default: for (int row = 0; row < NUM_ROWS; row++) take[row] = row % 16 < 5;
      endcase
      run_pass(5, 0, missing, 1'b1, '0, 1'b1, 2, take);
      wait_pass();
      sweep_columns(0);
      $display("csyn: combine of %0d taken rows took %0d cycles, the re-pass %0d (budget %0d)",
               $countones(taken_expect), pass_cycles, redo_cycles, redo_cycles + COMBINE_EXTRA);
      check(pass_cycles <= redo_cycles + COMBINE_EXTRA, $sformatf(
            "combine took %0d cycles", pass_cycles));
    end
    report("full-rate combine");

    // A first pass offered to a full-rate re-pass in its copy, in its first slice, mid-pass and
    // just before its last slice boundary takes the pass unit at the next boundary. One offered
    // in the last slice waits for the re-pass to end.
    for (int point = 0; point < 5; point++) begin
      automatic int index = yield_points[point];
      fill_slot(4, 0);
      fill_stage(4, 8, 4);
      run_pass(4, 0, random_missing(6), 1'b1, '0);
      yield_at(index, 1, 2, random_missing(5), point == 4);
      if (point < 4) begin
        $display("csyn: first pass offered at re-pass request %0d started at %0d, %0d cycles later",
                 index, yield_stop_index, yield_delay);
        check(yield_delay <= NUM_ROWS + PASS_TAIL, $sformatf(
              "first pass waited %0d cycles for the yield", yield_delay));
      end
      $display("csyn: re-pass took %0d cycles less its yield", pass_cycles);
      check(pass_cycles <= BLOCK_WORDS + NUM_SLICES * 8 + STAGE_ROWS + 2 * PASS_TAIL, $sformatf(
            "re-pass took %0d cycles less its yield", pass_cycles));
      sweep_columns(0);
      sweep_columns(2);
    end
    report("re-pass yields");

    // A yield in the copy after its last write but before its end, while the buffer holds back
    // the first pass's requests, keeps the copy from ending inside the yield.
    buf_ready_rate = 60;
    fill_slot(4, 0);
    fill_stage(4, 0, 2);
    for (int e = 0; e < STAGE_ROWS; e++) stage.tag_valid[e] = 1'b0;
    stage.tag_valid[0] = 1'b1;
    stage.tag_slot[0] = slot_t'(4);
    stage.tag_row[0] = row_t'($urandom_range(NUM_ROWS - 1));
    stage_flags[0] = random_flags();
    for (int k = 0; k < NUM_SLICES; k++) begin
      stage_mem[0][k] = random_word();
      if (k == NUM_SLICES - 1) stage_mem[0][k][127:120] = 8'h00;
    end
    run_pass(4, 0, random_missing(6), 1'b1, '0);
    yield_at(0, 1, 2, random_missing(5), 1'b0, 36);
    check(yield_copies_left == 0 && yield_stop_index == 0,
          "copy not finished before the yield, or the yield not in the copy");
    sweep_columns(0);
    sweep_columns(2);
    buf_ready_rate = 100;
    report("re-pass yield after its last copy write");

    // Combines yield the same way and stay within 64 cycles of the re-pass, without the cycles
    // spent yielded.
    fill_slot(5, 0);
    fill_slot(2, 0);
    fill_stage(5, 8, 4);
    missing = random_missing(6);
    run_pass(5, 0, missing, 1'b1, '0);
    wait_pass();
    sweep_columns(0);
    redo_cycles = pass_cycles;
    for (int point = 1; point < 4; point++) begin
      take = random_missing(128);
      run_pass(5, 0, missing, 1'b1, '0, 1'b1, 2, take);
      yield_at(yield_points[point], 0, 1, random_missing(5));
      $display("csyn: combine of %0d taken rows yielded at request %0d after %0d cycles, took %0d cycles less its yield, the re-pass %0d",
               $countones(taken_expect), yield_stop_index, yield_delay, pass_cycles, redo_cycles);
      check(yield_delay <= NUM_ROWS + PASS_TAIL, $sformatf(
            "first pass waited %0d cycles for the yield", yield_delay));
      check(pass_cycles <= redo_cycles + COMBINE_EXTRA, $sformatf(
            "combine took %0d cycles less its yield", pass_cycles));
      sweep_columns(0);
      sweep_columns(1);
    end
    report("combine yields");

    // a combine under back-pressure yields mid-pass and once in its copy
    stage_ready_rate = 60;
    back_ready_rate  = 40;
    buf_ready_rate   = 70;
    cmb_ready_rate   = 60;
    flag_write_rate  = 50;
    flag_ready_rate  = 80;
    for (int point = 0; point < 3; point++) begin
      fill_slot(3, 0);
      fill_slot(1, 0);
      fill_stage(3, 16, 8);
      missing = random_missing(24) | (staged_rows(3) & random_missing(128));
      exact   = ~missing & random_missing(100);
      take    = random_missing(160) | (missing & random_missing(128));
      run_pass(3, 2, missing, 1'b1, exact, 1'b1, 1, take);
      yield_at(yield_points[point], 4, 0, random_missing(9));
      check_buffer_zeroed(3, pass_missing);
      $display("csyn: combine under back-pressure yielded at request %0d after %0d cycles",
               yield_stop_index, yield_delay);
      sweep_columns(2);
      sweep_columns(0);
    end
    stage_ready_rate = 100;
    back_ready_rate  = 100;
    buf_ready_rate   = 100;
    cmb_ready_rate   = 100;
    flag_write_rate  = 100;
    flag_ready_rate  = 100;
    check(yield_count == 11, $sformatf("%0d yields seen, 11 expected", yield_count));
    report("combine yields under back-pressure");

    // Ingest still writes low rows of the slot's table as the pass is requested. Until the slot's
    // busy bit falls the table holds the previous block's flags there, so an early read shows in
    // the maps. The second round also starts on a missing row.
    for (int round = 0; round < 2; round++) begin
      automatic int slot = 1 + 3 * round;
      automatic int bank = round;
      automatic int hold = 3 + 6 * round;
      fill_slot(slot, 0);
      missing = random_missing(6);
      missing[0] = round == 1;
      for (int row = 0; row < 4; row++) begin
        missing[row+1] = 1'b0;
        flag_table[slot][row+1] = ~flag_kept[slot][row+1];
      end
      flag_kept[slot][2] = row_flags_t'(1) << 100;
      busy_model[slot]   = 1'b1;
      run_pass(slot, bank, missing);
      wait_cycles(hold);
      check(flag_reads_of(slot) == 0, "flag read before the slot's table was written");
      ingest_writing <= 1'b1;
      for (int row = 1; row < 5; row++) flag_table[slot][row] = flag_kept[slot][row];
      @(posedge clk);
      busy_model[slot] <= 1'b0;
      ingest_writing   <= 1'b0;
      wait_pass();
      $display("csyn: pass with the table busy for %0d cycles took %0d cycles", hold + 1,
               pass_cycles);
      sweep_columns(bank);
    end
    report("flag table still written at the pass start");

    // every row flagged in every column, the largest count
    fill_slot(0, 0);
    for (int row = 0; row < NUM_ROWS; row++) begin
      flag_kept[0][row]  = '1;
      flag_table[0][row] = '1;
    end
    run_pass(0, 1, '0);
    wait_pass();
    check_value(pass.done_flagged, NUM_ROWS * NUM_COLS, "flagged bytes of a fully flagged block");
    sweep_columns(1);
    report("fully flagged block");

    // Flags follow their syndromes. Each round zeroes one column by a clear and two equal
    // updates, so that the next update of another column comes right after a zero write.
    ctx.bank[0] <= bank_t'(0);
    wait_cycles(2);
    flag_watch  = 1'b1;
    flag_checks = flag_changes;
    for (int round = 0; round < 24; round++) begin
      automatic col_t first = col_t'($urandom_range(NUM_COLS - 1));
      automatic col_t second = col_t'((int'(first) + 1 + $urandom_range(NUM_COLS - 2)) % NUM_COLS);
      automatic update_t update = random_update(first, 0);
      clear_queue.push_back('{first, ctx_t'(0)});
      wait_cycles(12);
      update_queue.push_back(update);
      wait_cycles(12);
      update_queue.push_back(update);
      wait_cycles(12);
      update_queue.push_back(random_update(second, 0));
      wait_cycles(12);
    end
    wait_updates();
    flag_watch = 1'b0;
    $display("csyn: %0d flag changes checked against the syndromes", flag_changes - flag_checks);
    check(flag_changes > flag_checks, "no flag changed while watched");
    sweep_columns(0);
    report("flags after zero writes");

    // reset in the middle of a pass and updates, then requests in the first cycle after it
    fill_slot(0, 0);
    run_pass(0, 0, random_missing(3));
    ctx.bank[0] <= bank_t'(1);
    update_rate = 60;
    req_rate = 30;
    wait_cycles($urandom_range(1500, 300));
    stop_random();
    req_queue.delete();
    update_queue.delete();
    for (int row = 0; row < NUM_ROWS; row++) flag_table[0][row] = flag_kept[0][row];
    pass.start_valid <= 1'b1;
    pass.start_slot <= slot_t'(0);
    pass.start_bank <= bank_t'(0);
    pass.start_missing <= '0;
    pass.start_combine <= 1'b0;
    pass.start_accum <= 1'b0;
    first_col = col_t'(9);
    first_update = '{row_t'(3), col_t'(9), 8'h77, ctx_t'(0)};
    reset_left = 3;
    while (reset_left != 0 || !rst_n) @(posedge clk);
    first_cycle_jobs = jobs_checked;
    pass.start_valid <= 1'b0;
    wait_jobs();
    check(jobs_checked == first_cycle_jobs + 1, "first job after reset lost");
    wait_pass();
    sweep_columns(0);
    sweep_columns(1);
    report("reset in mid-traffic");

    // decode after the reset
    ctx.bank[0] <= bank_t'(0);
    update_rate = 50;
    clear_rate = 2;
    req_rate = 30;
    wait_cycles(2000);
    stop_random();
    wait_updates();
    wait_jobs();
    sweep_columns(0);
    report("updates after reset");

    // two contexts decoding in banks 0 and 2 while a pass fills bank 1
    fill_slot(2, 0);
    run_pass(2, 0, random_missing(4));
    wait_pass();
    fill_slot(4, 0);
    run_pass(4, 2, random_missing(6));
    wait_pass();
    use_banks(0, 2);
    two_contexts = 1'b1;
    fill_slot(5, 0);
    run_pass(5, 1, random_missing(3));
    update_rate = 60;
    clear_rate = 3;
    req_rate = 40;
    job_ready_rate = 70;
    wait_cycles(3000);
    stop_random();
    wait_updates();
    wait_jobs();
    wait_pass();
    two_contexts = 1'b0;
    $display("csyn: %0d and %0d jobs of contexts 0 and 1, %0d jobs taken beside an update",
             jobs_of_context[0], jobs_of_context[1], job_beside_update);
    $display("csyn: both banks updating in %0d cycles, one of them in %0d", both_busy_cycles,
             one_busy_cycles);
    check(jobs_of_context[1] > 0, "no job of context 1");
    check(job_beside_update > 0, "no job read beside an update of the other bank");
    $display("csyn: %0d jobs taken beside a pass write of another bank", job_beside_pass);
    check(job_beside_pass > 0, "no job read beside a pass write of another bank");
    check(both_busy_cycles > 0 && one_busy_cycles > 0, "update status never split by bank");
    sweep_columns(0);
    sweep_columns(1);
    sweep_columns(2);
    report("two contexts interleaved");

    // the same hot columns in both banks
    use_banks(0, 2);
    two_contexts = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 3; i++) hot[i] = col_t'($urandom_range(NUM_COLS - 1));
      hot_columns = 1;
      update_rate = 90;
      clear_rate = 10;
      req_rate = 40;
      wait_cycles(400);
      stop_random();
      wait_updates();
      wait_jobs();
    end
    hot_columns = 0;
    two_contexts = 1'b0;
    sweep_columns(0);
    sweep_columns(2);
    report("hot columns of two contexts");

    // a clear of one context beside an update of the same column of the other
    use_banks(0, 2);
    clear_beside_update = 0;
    for (int i = 0; i < 40; i++) begin
      automatic col_t col = col_t'($urandom_range(NUM_COLS - 1));
      automatic int updated = i % 2;
      update_queue.push_back(random_update(col, updated));
      wait_cycles($urandom_range(4));
      clear_queue.push_back('{col, ctx_t'(1 - updated)});
      wait_cycles($urandom_range(2));
    end
    wait_updates();
    $display("csyn: %0d clears taken in the cycle of an update of the other bank",
             clear_beside_update);
    check(clear_beside_update > 0, "no clear in the cycle of an update of the other bank");
    sweep_columns(0);
    sweep_columns(2);
    report("clear and update of two banks");

    // Hand-overs of accumulated blocks, each against a full pass of the same content
    buf_ready_rate  = 100;
    flag_ready_rate = 100;
    job_ready_rate  = 100;
    accum_case("hand-over only", 1, 0, 1, '0, 0);
    accum_case("hand-over with missing rows", 2, 1, 2, random_missing(10), 0);
    accum_case("hand-over with flags", 3, 2, 0, '0, 1);
    accum_case("hand-over with missing rows and flags", 4, 0, 2, random_missing(8), 1);
    accum_case("hand-over with flags in one and both slices of a word", 5, 1, 0,
               random_missing(3), 2);
    missing = random_missing(4);
    missing[EXT_ROW] = 1'b1;
    accum_case("hand-over with row 255 missing", 0, 2, 1, missing, 1);

    // a bank that held a flagged block, handed over to an unflagged one
    fill_slot(3, 0);
    run_pass(3, 1, random_missing(2));
    wait_pass();
    flag_checks = flagged_columns;
    sweep_columns(1);
    check(flagged_columns > flag_checks, "no flagged column in the bank before the hand-over");
    flag_checks = flagged_columns;
    accum_case("hand-over of an unflagged block into a flagged bank", 2, 1, 0, random_missing(2), 0);

    // back-pressure on the buffer and the flag table, and the table still written at the start
    buf_ready_rate  = 60;
    flag_ready_rate = 60;
    accum_case("hand-over under back-pressure", 4, 0, 2, random_missing(6), 1, 1'b1, 1'b0, 190);
    buf_ready_rate  = 100;
    flag_ready_rate = 100;

    // re-passes and a combine yielding to hand-overs
    yield_count = 0;
    for (int point = 0; point < 4; point++) begin
      fill_slot(1, 0);
      missing = random_missing(5);
      ingest_block(1, missing);
      fill_slot(4, 0);
      fill_stage(4, 8, 4);
      run_pass(4, 0, random_missing(6), 1'b1, '0);
      yield_at(yield_points[point], 1, 2, missing, 1'b0, 0, 1'b1);
      $display("csyn: hand-over offered at re-pass request %0d started at %0d, %0d cycles later",
               yield_points[point], yield_stop_index, yield_delay);
      check(yield_delay <= NUM_ROWS + PASS_TAIL, $sformatf(
            "hand-over waited %0d cycles for the yield", yield_delay));
      $display("csyn: re-pass took %0d cycles less its yield", pass_cycles);
      check(pass_cycles <= BLOCK_WORDS + NUM_SLICES * 8 + STAGE_ROWS + 2 * PASS_TAIL, $sformatf(
            "re-pass took %0d cycles less its yield", pass_cycles));
      sweep_columns(0);
      sweep_columns(2);
    end
    fill_slot(5, 0);
    fill_slot(2, 0);
    fill_stage(5, 8, 4);
    missing = random_missing(6);
    run_pass(5, 0, missing, 1'b1, '0);
    wait_pass();
    redo_cycles = pass_cycles;
    handed_missing = random_missing(5);
    take = random_missing(128);
    fill_slot(3, 0);
    ingest_block(3, handed_missing);
    run_pass(5, 0, missing, 1'b1, '0, 1'b1, 2, take);
    yield_at(yield_points[2], 3, 1, handed_missing, 1'b0, 0, 1'b1);
    $display("csyn: combine of %0d taken rows yielded to a hand-over at request %0d, took %0d cycles less its yield, the re-pass %0d",
             $countones(taken_expect), yield_stop_index, pass_cycles, redo_cycles);
    check(pass_cycles <= redo_cycles + COMBINE_EXTRA, $sformatf(
          "combine took %0d cycles less its yield", pass_cycles));
    sweep_columns(0);
    sweep_columns(1);
    check(yield_count == 5, $sformatf("%0d yields to a hand-over seen, 5 expected", yield_count));
    check(acc_starts == acc_finishes && acc_starts == 13, $sformatf(
          "%0d hand-overs started, %0d finished, 13 expected", acc_starts, acc_finishes));
    report("re-pass and combine yields to hand-overs");

    // The same hand-overs from the accumulators alone. The cases above fed them too, so that they
    // held the block, but the stand-in's sums and masks overrode theirs.
    acc_real = 1'b1;
    accum_case("accumulated block alone", 1, 0, 1, '0, 0);
    accum_case("accumulated block with missing rows and flags", 4, 2, 0, random_missing(8), 1);
    accum_case("accumulated block with flags in one and both slices of a word", 5, 1, 2,
               random_missing(3), 2);
    missing = random_missing(4);
    missing[EXT_ROW] = 1'b1;
    accum_case("accumulated block with row 255 missing", 0, 0, 1, missing, 1);
    check(acc_starts == acc_finishes && acc_starts == 17, $sformatf(
          "%0d hand-overs started, %0d finished, 17 expected", acc_starts, acc_finishes));

    $display("csyn: %0d passes, %0d updates, %0d verdicts, %0d jobs checked", pass_done_count,
             updates_accepted, clears_sent, jobs_checked);
    $display("csyn: %0d staging reads, %0d copy writes, %0d row write-backs", stage_reads,
             copies_done, backs_taken);
    $display("csyn: %0d flag reads, %0d flag writes, %0d flagged column maps checked", flag_reads,
             flag_writes, flagged_columns);
    check(flagged_columns > 0, "no flagged column map reached a job");
    unit_finish();
  end

endmodule
