// Chien search and Forney evaluator testbench

module tb;
  import sam_pkg::*;
  import sam_coldec_tb_pkg::*;
  import sam_unit_pkg::*;

  localparam int CycleLimit = 600000;
  localparam int ChienBudget = 16;
  localparam int PassBudget = 5800;

  typedef struct {
    int slot;
    int ctx;
    int col;
    int row;
    int value;
  } corr_t;

  typedef struct {
    int slot;
    int ctx;
    int col;
    bit ok;
    int num;
    bit dropped;
    string text;
  } verdict_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  sam_keyeq_if key ();
  sam_corr_if corr_buf ();
  sam_corr_if corr_row ();
  sam_verdict_if verdict ();
  sam_stat_if stat ();

  sam_chf u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .key(key.sink),
      .corr_buf(corr_buf.source),
      .corr_row(corr_row.source),
      .verdict(verdict.source),
      .stat(stat.chien)
  );

  int next_col;
  int key_rate;
  int buf_rate;
  int row_rate;
  bit reset_request;
  int reset_hold;
  column_case_t send_q[$];
  corr_t buf_q[$];
  corr_t row_q[$];
  verdict_t verdict_q[$];
  int slot_value;
  int slot_mix;
  int presented_slot;
  int ctx_mix;
  int presented_ctx;
  column_case_t presented;

  // measurements
  bit chien_open;
  int chien_count;
  int chien_max;
  longint chien_sum;
  int chien_columns;
  int verdict_count;
  int corr_count;
  int last_verdict_cycle;

  // Draw the key's slot and context. With slot_mix or ctx_mix set, keys of other slots or of
  // context 1 are mixed in to show that every correction keeps the tags of its own key.
  task automatic present(input column_case_t c);
    presented = c;
    presented_slot = (cd_rand(100) < slot_mix) ? cd_rand(NUM_SLOTS) : slot_value;
    presented_ctx = (ctx_mix != 0 && cd_rand(100) < ctx_mix) ? 1 : 0;
    key.valid <= 1'b1;
    key.slot <= slot_t'(presented_slot);
    key.ctx <= ctx_t'(presented_ctx);
    key.col   <= col_t'(c.col);
    for (int k = 0; k <= 32; k++) key.lambda[k] <= c.key_lambda[k];
    for (int k = 0; k < 32; k++) key.omega[k] <= c.key_omega[k];
    key.len <= len_t'(c.len);
    key.s0 <= c.syn[0];
    key.eps <= eps_t'(c.eps_c);
    key.dropped <= c.dropped;
  endtask

  // expected output of an accepted key
  function automatic void expect_column(input column_case_t c, input int slot, input int tag);
    verdict_t v;
    for (int i = 0; i < c.ncorr; i++) begin
      buf_q.push_back('{slot: slot, ctx: tag, col: c.col, row: c.row[i], value: int'(c.value[i])});
      row_q.push_back('{slot: slot, ctx: tag, col: c.col, row: c.row[i], value: int'(c.value[i])});
    end
    v.slot = slot;
    v.ctx = tag;
    v.col = c.col;
    v.ok = c.ok;
    v.num = c.ncorr;
    v.dropped = c.dropped;
    v.text = case_text(c);
    verdict_q.push_back(v);
  endfunction

  function automatic void check_corr(input string name, ref corr_t queue[$], input logic [2:0] slot,
                                     input logic tag, input logic [7:0] row,
                                     input logic [7:0] col, input logic [7:0] value);
    corr_t expected;
    if (queue.size() == 0) begin
      fail($sformatf("%s: unexpected correction col %0d row %0d", name, col, row));
      return;
    end
    expected = queue.pop_front();
    if (int'(slot) != expected.slot || int'(tag) != expected.ctx || int'(row) != expected.row
        || int'(col) != expected.col || int'(value) != expected.value) begin
      fail($sformatf(
           "%s: got slot %0d ctx %0d col %0d row %0d value %02h, expected slot %0d ctx %0d col %0d row %0d value %02h",
           name,
           slot,
           tag,
           col,
           row,
           value,
           expected.slot,
           expected.ctx,
           expected.col,
           expected.row,
           expected.value
           ));
    end
    corr_count++;
  endfunction

  task automatic check_verdict();
    verdict_t expected;
    if (verdict_q.size() == 0) begin
      fail($sformatf("unexpected verdict col %0d", verdict.col));
      return;
    end
    expected = verdict_q.pop_front();
    if (int'(verdict.slot) != expected.slot || int'(verdict.ctx) != expected.ctx
        || int'(verdict.col) != expected.col
        || verdict.ok != expected.ok
        || int'(verdict.num_corr) != expected.num || verdict.dropped != expected.dropped) begin
      fail($sformatf(
           "verdict slot %0d ctx %0d col %0d ok %0d num %0d dropped %0d, expected slot %0d ctx %0d %s",
           verdict.slot,
           verdict.ctx,
           verdict.col,
           verdict.ok,
           verdict.num_corr,
           verdict.dropped,
           expected.slot,
           expected.ctx,
           expected.text
           ));
    end else begin
      passed++;
    end
    // every correction of the column must have been taken on both streams
    if ((buf_q.size() > 0 && buf_q[0].col == expected.col)
        || (row_q.size() > 0 && row_q[0].col == expected.col)) begin
      fail($sformatf("verdict col %0d before its corrections were taken", expected.col));
    end
    verdict_count++;
    last_verdict_cycle = int'(cycle);
  endtask

  // Chien cycles of each column, from its start to the next start or the end of the search
  task automatic count_chien();
    if (chien_open && u_dut.u_search.search_busy) chien_count++;
    if (key.valid && key.ready) begin
      if (chien_open) record_chien();
      chien_open  = 1'b1;
      chien_count = 0;
    end else if (chien_open && !u_dut.u_search.search_busy && chien_count > 0) begin
      record_chien();
    end
  endtask

  task automatic record_chien();
    chien_open = 1'b0;
    chien_max  = chien_count > chien_max ? chien_count : chien_max;
    chien_sum += chien_count;
    chien_columns++;
  endtask

  // driver, sinks and checks in one process so their order is fixed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_request && reset_hold == 0) begin
      reset_hold = 3 + cd_rand(4);
    end
    if (reset_hold > 0) begin
      reset_hold = reset_hold - 1;
      rst_n <= 1'b0;
      key.valid <= 1'b0;
      corr_buf.ready <= 1'b0;
      corr_row.ready <= 1'b0;
      buf_q.delete();
      row_q.delete();
      verdict_q.delete();
      chien_open = 1'b0;
      if (reset_hold == 0) begin
        // release reset with a key waiting in the first cycle
        reset_request = 1'b0;
        rst_n <= 1'b1;
        if (send_q.size() > 0) present(send_q.pop_front());
      end
    end else if (rst_n) begin
      count_chien();
      if (key.valid && key.ready) begin
        expect_column(presented, presented_slot, presented_ctx);
      end
      if (corr_buf.valid && corr_buf.ready) begin
        check_corr("corr_buf", buf_q, corr_buf.slot, corr_buf.ctx, corr_buf.row, corr_buf.col,
                   corr_buf.value);
      end
      if (corr_row.valid && corr_row.ready) begin
        check_corr("corr_row", row_q, corr_row.slot, corr_row.ctx, corr_row.row, corr_row.col,
                   corr_row.value);
      end
      if (verdict.valid) begin
        check_verdict();
      end
      if (!key.valid || key.ready) begin
        if (send_q.size() > 0 && cd_rand(100) < key_rate) begin
          present(send_q.pop_front());
        end else begin
          key.valid <= 1'b0;
        end
      end
      corr_buf.ready <= cd_rand(100) < buf_rate;
      corr_row.ready <= cd_rand(100) < row_rate;
    end
  end

  task automatic set_block(input int mode, input int arg, input bit flags_en = 1'b1,
                           input int flag_limit = FLAG_LIMIT_DEFAULT);
    void'(cd_new_block(mode, arg));
    cd_set_flag_rule(int'(flags_en), flag_limit);
    @(posedge clk);
    slot_value = cd_rand(NUM_SLOTS);
    @(posedge clk);
  endtask

  task automatic queue_columns(input int count, input int kind);
    bit mismatch;
    column_case_t c;
    for (int n = 0; n < count; n++) begin
      c = make_case(next_col, kind < 0 ? draw_kind() : kind, mismatch);
      if (mismatch)
        fail($sformatf("reference decoder disagrees with the injected pattern, %s", case_text(c)));
      next_col = (next_col + 1) % NUM_COLS;
      send_q.push_back(c);
    end
  endtask

  // columns with flags: union_size rows in E and F together, erased_flags rows of E flagged too
  task automatic queue_flagged(input int count, input int kind, input int union_size,
                               input int erased_flags, input bit ext);
    bit mismatch;
    column_case_t c;
    for (int n = 0; n < count; n++) begin
      c = make_flag_case(next_col, kind < 0 ? draw_flag_kind() : kind, union_size, erased_flags,
                         ext, mismatch);
      if (mismatch)
        fail($sformatf("reference decoder disagrees with the injected pattern, %s", case_text(c)));
      next_col = (next_col + 1) % NUM_COLS;
      send_q.push_back(c);
    end
  endtask

  task automatic drain();
    int start;
    start = int'(cycle);
    while (send_q.size() > 0 || verdict_q.size() > 0 || key.valid) begin
      @(posedge clk);
      if (int'(cycle) - start > 40000) begin
        fail("drain timeout");
        send_q.delete();
        verdict_q.delete();
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (buf_q.size() > 0 || row_q.size() > 0) begin
      fail($sformatf("%0d and %0d corrections never sent", buf_q.size(), row_q.size()));
      buf_q.delete();
      row_q.delete();
    end
  endtask

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      watchdog_expired();
    end
  end

  initial begin
    int start;
    int pass_cycles;
    unit_start("chf");
    cd_seed(seed);
    next_col = 0;
    key_rate = 100;
    buf_rate = 100;
    row_rate = 100;
    reset_request = 1'b0;
    reset_hold = 0;
    chien_open = 1'b0;
    chien_max = 0;
    chien_sum = 0;
    chien_columns = 0;
    key.valid = 1'b0;
    corr_buf.ready = 1'b0;
    corr_row.ready = 1'b0;
    key.eps = '0;
    key.dropped = 1'b0;
    key.slot = '0;
    key.ctx = '0;
    slot_value = 0;
    slot_mix = 0;
    presented_slot = 0;
    ctx_mix = 0;
    presented_ctx = 0;
    void'(cd_new_block(BLOCK_NONE, 0));
    queue_columns(4, COL_DECODABLE);

    // reset, with a key waiting in the first cycle after it
    reset_request = 1'b1;
    wait (rst_n === 1'b1);
    drain();
    report("first key after reset");

    // erasure sweep
    for (int eps = 0; eps <= 32; eps++) begin
      set_block(BLOCK_COUNT, eps);
      key_rate = 100;
      buf_rate = (eps % 4 == 0) ? 100 : 40 + cd_rand(61);
      row_rate = (eps % 4 == 1) ? 100 : 40 + cd_rand(61);
      queue_columns(20, -1);
      drain();
    end
    report("erasure sweep");

    // Columns whose own eps differs from the block's, so that the fits check and the dropped bit
    // follow the key. The context keeps the eps of E alone.
    for (int b = 0; b < 12; b++) begin
      int eps;
      int limit;
      eps   = b < 4 ? 4 * b : cd_rand(24);
      limit = b == 0 ? 31 : 8 + cd_rand(24);
      set_block(BLOCK_COUNT, eps, b != 1, limit);
      key_rate = 100;
      buf_rate = 50 + cd_rand(51);
      row_rate = 50 + cd_rand(51);
      queue_flagged(8, COL_CAPACITY, limit, cd_rand(eps + 1), b % 3 == 0);
      queue_flagged(8, COL_BEYOND, limit, cd_rand(eps + 1), 1'b0);
      queue_flagged(6, -1, limit + 1 + cd_rand(4), cd_rand(eps + 1), b % 3 == 1);
      queue_flagged(6, -1, eps + cd_rand(limit + 2 - eps), cd_rand(eps + 1), 1'b0);
      drain();
    end
    report("column eps from the key");

    // random blocks, independent back-pressure on the two streams
    for (int b = 0; b < 50; b++) begin
      set_block(b % 5 == 0 ? BLOCK_TRACKS : BLOCK_RANDOM, 0);
      key_rate = 20 + cd_rand(81);
      buf_rate = 10 + cd_rand(91);
      row_rate = 10 + cd_rand(91);
      queue_columns(40, -1);
      drain();
    end
    report("random blocks");

    // keys of mixed slots and contexts back to back, as when a block's columns trail into the
    // next block's or two blocks decode together
    for (int b = 0; b < 10; b++) begin
      set_block(BLOCK_RANDOM, 0);
      slot_mix = 50;
      ctx_mix = 50;
      key_rate = 100;
      buf_rate = 30 + cd_rand(71);
      row_rate = 30 + cd_rand(71);
      queue_columns(30, -1);
      drain();
    end
    slot_mix = 0;
    ctx_mix = 0;
    report("mixed slots and contexts");

    // reset in mid-traffic
    for (int r = 0; r < 6; r++) begin
      set_block(BLOCK_RANDOM, 0);
      key_rate = 100;
      buf_rate = 60;
      row_rate = 60;
      queue_columns(30, -1);
      repeat (20 + cd_rand(200)) @(posedge clk);
      reset_request = 1'b1;
      wait (reset_hold > 0);
      wait (rst_n === 1'b1);
      drain();
    end
    report("mid-traffic resets");

    // column pass with four dead tracks, 32 corrections per column
    set_block(BLOCK_TRACKS, 0);
    key_rate = 100;
    buf_rate = 100;
    row_rate = 100;
    queue_columns(NUM_COLS, COL_ERASED);
    corr_count = 0;
    start = int'(cycle);
    drain();
    pass_cycles = last_verdict_cycle - start;
    $display("chf: four-track pass, %0d columns, %0d corrections in %0d cycles", NUM_COLS,
             corr_count / 2, pass_cycles);
    if (pass_cycles > PassBudget) fail("four-track pass over budget");

    // clean stream, search back to back
    set_block(BLOCK_NONE, 0);
    queue_columns(64, COL_CLEAN);
    start = int'(cycle);
    drain();
    $display("chf: 64 columns without corrections in %0d cycles", last_verdict_cycle - start);

    $display("chf: Chien cycles per column max %0d mean %0.2f over %0d columns", chien_max,
             chien_columns > 0 ? real'(chien_sum) / chien_columns : 0.0, chien_columns);
    if (chien_max > ChienBudget) fail("Chien search over 16 cycles per column");

    unit_finish();
  end

endmodule
