// Column decoder testbench, solvers and Chien-Forney chained

module tb;
  import sam_pkg::*;
  import sam_coldec_tb_pkg::*;
  import sam_unit_pkg::*;
  import sam_unit_ctx_pkg::*;

  localparam int NumCores = 2;
  localparam int CycleLimit = 1500000;
  localparam int SolverBudget = 40;
  localparam int PlainCycles = 33;
  localparam int FrontCycles = 3;
  localparam int ChienBudget = 16;
  localparam int PassBudget = 5800;

  typedef struct {
    int slot;
    int ctx;
    int col;
    int row;
    int value;
  } corr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  sam_blkctx_if ctx ();
  sam_coljob_if job ();
  sam_keyeq_if key ();
  sam_corr_if corr_buf ();
  sam_corr_if corr_row ();
  sam_verdict_if verdict ();
  sam_stat_if stat ();

  sam_kes u_kes (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx.sink),
      .job  (job.sink),
      .key  (key.source),
      .stat (stat.solver)
  );

  sam_chf u_chf (
      .clk(clk),
      .rst_n(rst_n),
      .key(key.sink),
      .corr_buf(corr_buf.source),
      .corr_row(corr_row.source),
      .verdict(verdict.source),
      .stat(stat.chien)
  );

  int buf_rate;
  int row_rate;
  bit reset_request;
  int reset_hold;
  int keyed[$];
  corr_t buf_q[$];
  corr_t row_q[$];

  // measurements
  bit core_busy[NumCores];
  int core_col[NumCores];
  int core_cycles[NumCores];
  int core_expect[NumCores];
  bit core_flagged[NumCores];
  bit settled[NUM_CTX];
  int class_max[2];
  longint class_sum[2];
  int class_jobs[2];
  int union_count;
  int dropped_count;
  int dropped_verdicts;
  int solver_max[NumCores];
  longint solver_sum[NumCores];
  int solver_jobs[NumCores];
  bit chien_open;
  int chien_count;
  int chien_max;
  longint chien_sum;
  int chien_columns;
  longint kes_active_cycles;
  longint chf_active_cycles;
  int corr_count;
  int last_verdict_cycle;
  int first_accept_cycle;
  int ok_count;
  int fail_count;
  int ext_corr_count;

  // column jobs, with the sinks' ready rates and their leftovers checked after each drain
  class coldec_feed extends column_feed;
    function new(virtual sam_blkctx_if ctx, virtual sam_coljob_if job);
      super.new(ctx, job, 40000, 4);
    endfunction

    task tick();
      @(posedge clk);
    endtask

    function void set_sink_rate(input int percent);
      buf_rate = percent;
      row_rate = percent;
    endfunction

    function void draw_sink_rates();
      buf_rate = 20 + cd_rand(81);
      row_rate = 20 + cd_rand(81);
    endfunction

    function void drained();
      if (buf_q.size() > 0 || row_q.size() > 0) begin
        fail($sformatf("%0d and %0d corrections never sent", buf_q.size(), row_q.size()));
        buf_q.delete();
        row_q.delete();
      end
    endfunction
  endclass

  coldec_feed feed;

  // A column goes straight to its steps when the decode was already on in the cycle before and
  // its flags add no row to E, and through the three-cycle count otherwise.
  task automatic accept_job();
    int started;
    bit flagged;
    if (!(job.valid && job.ready)) return;
    if (first_accept_cycle < 0) first_accept_cycle = int'(cycle);
    started = -1;
    for (int i = 0; i < NumCores; i++) begin
      if (stat.kes_active[i] && !core_busy[i]) started = i;
    end
    flagged = ctx.flags_en[job.ctx] && (job.flags & ~ctx.erase_map[job.ctx]) != '0;
    if (started < 0) begin
      fail($sformatf("job col %0d accepted but no core became active", job.col));
    end else begin
      core_busy[started] = 1'b1;
      core_col[started] = int'(job.col);
      core_cycles[started] = 0;
      core_flagged[started] = flagged;
      core_expect[started] = (settled[job.ctx] && !flagged) ? PlainCycles :
          PlainCycles + FrontCycles;
    end
  endtask

  task automatic count_activity();
    for (int i = 0; i < NumCores; i++) begin
      if (stat.kes_active[i]) begin
        kes_active_cycles++;
        if (core_busy[i]) begin
          core_cycles[i]++;
        end else begin
          fail($sformatf("core %0d active without a job", i));
        end
      end
    end
    if (stat.chf_active) chf_active_cycles++;
  endtask

  // a key leaving the solvers fixes the order of corrections and verdicts
  task automatic take_key();
    int col;
    column_case_t c;
    if (!(key.valid && key.ready)) return;
    col = int'(key.col);
    if (!feed.in_flight.exists(col)) begin
      fail($sformatf("key for col %0d that is not in flight", col));
      return;
    end
    c = feed.in_flight[col];
    for (int i = 0; i < NumCores; i++) begin
      if (core_busy[i] && core_col[i] == col) begin
        core_busy[i]  = 1'b0;
        solver_max[i] = core_cycles[i] > solver_max[i] ? core_cycles[i] : solver_max[i];
        solver_sum[i] += core_cycles[i];
        solver_jobs[i]++;
        if (core_cycles[i] != core_expect[i]) begin
          fail($sformatf(
               "solver %0d took %0d cycles, expected %0d, %s",
               i,
               core_cycles[i],
               core_expect[i],
               case_text(
                   c
               )
               ));
        end
        if (core_expect[i] == PlainCycles || core_flagged[i]) begin
          class_max[core_flagged[i]] = core_cycles[i] > class_max[core_flagged[i]] ?
              core_cycles[i] : class_max[core_flagged[i]];
          class_sum[core_flagged[i]] += core_cycles[i];
          class_jobs[core_flagged[i]]++;
        end
      end
    end
    if (int'(key.slot) != c.slot || int'(key.ctx) != c.ctx) begin
      fail($sformatf("key slot %0d ctx %0d, expected %0d and %0d, %s", key.slot, key.ctx, c.slot,
                     c.ctx, case_text(c)));
    end
    if (int'(key.eps) != c.eps_c || key.dropped != c.dropped) begin
      fail($sformatf("key eps %0d dropped %0d, expected %s", key.eps, key.dropped, case_text(c)));
    end
    if (c.eps_c != c.eps) union_count++;
    if (c.dropped) dropped_count++;
    for (int i = 0; i < c.ncorr; i++) begin
      buf_q.push_back('{slot: c.slot, ctx: c.ctx, col: c.col, row: c.row[i],
                        value: int'(c.value[i])});
      row_q.push_back('{slot: c.slot, ctx: c.ctx, col: c.col, row: c.row[i],
                        value: int'(c.value[i])});
    end
    keyed.push_back(col);
  endtask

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
    if (int'(row) == EXT_ROW) ext_corr_count++;
  endfunction

  function automatic void check_verdict();
    column_case_t c;
    int col;
    if (keyed.size() == 0) begin
      fail($sformatf("unexpected verdict col %0d", verdict.col));
      return;
    end
    col = keyed.pop_front();
    c   = feed.in_flight[col];
    feed.in_flight.delete(col);
    if (int'(verdict.col) != col || int'(verdict.slot) != c.slot || int'(verdict.ctx) != c.ctx
        || verdict.ok != c.ok || int'(verdict.num_corr) != c.ncorr
        || verdict.dropped != c.dropped) begin
      fail($sformatf(
           "verdict col %0d slot %0d ctx %0d ok %0d num %0d dropped %0d, expected slot %0d ctx %0d %s",
           verdict.col,
           verdict.slot,
           verdict.ctx,
           verdict.ok,
           verdict.num_corr,
           verdict.dropped,
           c.slot,
           c.ctx,
           case_text(
               c
           )
           ));
    end else begin
      passed++;
      if (c.ok) ok_count++;
      else fail_count++;
      if (c.dropped) dropped_verdicts++;
    end
    if ((buf_q.size() > 0 && buf_q[0].col == col) || (row_q.size() > 0 && row_q[0].col == col)) begin
      fail($sformatf("verdict col %0d before its corrections were taken", col));
    end
    last_verdict_cycle = int'(cycle);
  endfunction

  task automatic count_chien();
    if (chien_open && u_chf.u_search.search_busy) chien_count++;
    if (key.valid && key.ready) begin
      if (chien_open) record_chien();
      chien_open  = 1'b1;
      chien_count = 0;
    end else if (chien_open && !u_chf.u_search.search_busy && chien_count > 0) begin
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
      job.valid <= 1'b0;
      corr_buf.ready <= 1'b0;
      corr_row.ready <= 1'b0;
      feed.in_flight.delete();
      keyed.delete();
      buf_q.delete();
      row_q.delete();
      chien_open = 1'b0;
      for (int i = 0; i < NumCores; i++) core_busy[i] = 1'b0;
      settled = '{default: 1'b0};
      if (reset_hold == 0) begin
        // release reset with a job waiting in the first cycle
        reset_request = 1'b0;
        rst_n <= 1'b1;
        if (feed.send_q.size() > 0) feed.present(feed.send_q.pop_front());
      end
    end else if (rst_n) begin
      accept_job();
      count_activity();
      count_chien();
      take_key();
      for (int c = 0; c < NUM_CTX; c++) settled[c] = ctx.active[c];
      ctx.prio <= ctx_t'(cd_rand(2));
      if (corr_buf.valid && corr_buf.ready) begin
        check_corr("corr_buf", buf_q, corr_buf.slot, corr_buf.ctx, corr_buf.row, corr_buf.col,
                   corr_buf.value);
      end
      if (corr_row.valid && corr_row.ready) begin
        check_corr("corr_row", row_q, corr_row.slot, corr_row.ctx, corr_row.row, corr_row.col,
                   corr_row.value);
      end
      if (verdict.valid) check_verdict();
      if (!job.valid || job.ready) begin
        if (feed.send_q.size() > 0 && cd_rand(100) < feed.job_rate) begin
          feed.present(feed.send_q.pop_front());
        end else begin
          job.valid <= 1'b0;
        end
      end
      corr_buf.ready <= cd_rand(100) < buf_rate;
      corr_row.ready <= cd_rand(100) < row_rate;
    end
  end

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      watchdog_expired();
    end
  end

  initial begin
    int pass_cycles;
    longint kes_before;
    longint chf_before;
    unit_start("coldec");
    cd_seed(seed);
    feed = new(ctx, job);
    feed.job_rate = 100;
    buf_rate = 100;
    row_rate = 100;
    reset_request = 1'b0;
    reset_hold = 0;
    chien_open = 1'b0;
    first_accept_cycle = -1;
    job.valid = 1'b0;
    corr_buf.ready = 1'b0;
    corr_row.ready = 1'b0;
    clear_contexts(ctx);
    job.flags = '0;
    job.ctx = '0;
    settled = '{default: 1'b0};
    void'(cd_new_block(BLOCK_NONE, 0));
    feed.queue_columns(4, COL_DECODABLE);

    // reset, with a job waiting in the first cycle after it
    reset_request = 1'b1;
    wait (rst_n === 1'b1);
    feed.drain();
    report("first job after reset");

    // erasure sweep, eps 0..32
    for (int eps = 0; eps <= 32; eps++) begin
      feed.set_block(BLOCK_COUNT, eps);
      feed.job_rate = 100;
      buf_rate = (eps % 4 == 0) ? 100 : 40 + cd_rand(61);
      row_rate = (eps % 4 == 1) ? 100 : 40 + cd_rand(61);
      feed.queue_columns(40, -1);
      feed.drain();
    end
    report("erasure sweep");

    // random blocks with back-pressure, jobs of mixed slots
    feed.slot_mix = 50;
    for (int b = 0; b < 70; b++) begin
      feed.set_block(b % 4 == 0 ? BLOCK_TRACKS : BLOCK_RANDOM, 0);
      feed.job_rate = 20 + cd_rand(81);
      buf_rate = 10 + cd_rand(91);
      row_rate = 10 + cd_rand(91);
      feed.queue_columns(50, -1);
      feed.drain();
    end
    feed.slot_mix = 0;
    report("random blocks");

    // Two blocks in the two contexts with their own erasure sets, their columns interleaved,
    // and the priority context drawn every cycle.
    feed.slot_mix = 30;
    for (int b = 0; b < 10; b++) begin
      feed.queue_two_blocks(b % 3 == 0 ? BLOCK_TRACKS : BLOCK_COUNT, cd_rand(33),
                            b % 3 == 1 ? BLOCK_TRACKS : BLOCK_RANDOM, 0, 25);
      feed.job_rate = 20 + cd_rand(81);
      buf_rate = 10 + cd_rand(91);
      row_rate = 10 + cd_rand(91);
      feed.drain();
    end
    feed.slot_mix = 0;
    report("two contexts");

    // reset in mid-traffic
    for (int r = 0; r < 8; r++) begin
      feed.set_block(BLOCK_RANDOM, 0);
      feed.job_rate = 100;
      buf_rate = 70;
      row_rate = 50;
      feed.queue_columns(40, -1);
      repeat (20 + cd_rand(300)) @(posedge clk);
      reset_request = 1'b1;
      wait (reset_hold > 0);
      wait (rst_n === 1'b1);
      feed.drain();
    end
    report("mid-traffic resets");

    feed.flag_cases();

    // column pass with four dead tracks, 32 corrections per column
    feed.set_block(BLOCK_TRACKS, 0);
    feed.job_rate = 100;
    buf_rate = 100;
    row_rate = 100;
    feed.queue_columns(NUM_COLS, COL_ERASED);
    corr_count = 0;
    first_accept_cycle = -1;
    kes_before = kes_active_cycles;
    chf_before = chf_active_cycles;
    feed.drain();
    pass_cycles = last_verdict_cycle - first_accept_cycle;
    $display("coldec: four-track pass, %0d columns, %0d corrections in %0d cycles", NUM_COLS,
             corr_count / 2, pass_cycles);
    $display("coldec: four-track pass, solver enables %0d cycles, Chien enables %0d cycles",
             kes_active_cycles - kes_before, chf_active_cycles - chf_before);
    if (pass_cycles > PassBudget) fail("four-track pass over budget");

    // light traffic, one error in each of 13 columns as at one flipped bit per 20 rows
    feed.set_block(BLOCK_NONE, 0);
    feed.queue_columns(13, COL_SINGLE);
    kes_before = kes_active_cycles;
    chf_before = chf_active_cycles;
    feed.drain();
    $display(
        "coldec: 13 single-error columns, solver enables %0d cycles, Chien enables %0d cycles, %0.1f%% of a block period",
        kes_active_cycles - kes_before, chf_active_cycles - chf_before,
        100.0 * real'(kes_active_cycles - kes_before + chf_active_cycles - chf_before) / BLOCK_PERIOD);

    // the same light traffic with two flagged rows outside E in every column
    feed.set_block(BLOCK_NONE, 0);
    feed.queue_flagged(13, COL_SINGLE, 2, 0, 1'b0);
    kes_before = kes_active_cycles;
    chf_before = chf_active_cycles;
    feed.drain();
    $display(
        "coldec: 13 single-error columns with flags, solver enables %0d cycles, Chien enables %0d cycles",
        kes_active_cycles - kes_before, chf_active_cycles - chf_before);

    for (int f = 0; f < 2; f++) begin
      $display("coldec: %s, %0d columns, solver cycles per column max %0d mean %0.2f",
               f ? "flags outside E" : "no flags outside E", class_jobs[f], class_max[f],
               class_jobs[f] > 0 ? real'(class_sum[f]) / class_jobs[f] : 0.0);
      if (class_jobs[f] == 0) fail("a column class never ran");
    end
    $display("coldec: %0d columns decoded with their flags, %0d dropped, %0d dropped verdicts",
             union_count, dropped_count, dropped_verdicts);
    if (union_count == 0 || dropped_count == 0) fail("flag rule never took both ways");
    for (int i = 0; i < NumCores; i++) begin
      $display("coldec: solver %0d: %0d columns, cycles per column max %0d mean %0.2f", i,
               solver_jobs[i], solver_max[i],
               solver_jobs[i] > 0 ? real'(solver_sum[i]) / solver_jobs[i] : 0.0);
      if (solver_max[i] > SolverBudget) fail($sformatf("solver %0d over 40 cycles", i));
      if (solver_jobs[i] == 0) fail($sformatf("solver %0d never used", i));
    end
    $display("coldec: Chien cycles per column max %0d mean %0.2f over %0d columns", chien_max,
             chien_columns > 0 ? real'(chien_sum) / chien_columns : 0.0, chien_columns);
    if (chien_max > ChienBudget) fail("Chien search over 16 cycles per column");
    $display("coldec: verdicts %0d ok, %0d failed columns", ok_count, fail_count);
    $display("coldec: %0d columns with row 255 erased, %0d row 255 corrections on the two streams",
             feed.ext_erased_count, ext_corr_count);
    if (feed.ext_erased_count == 0 || ext_corr_count == 0) fail("row 255 never exercised");

    unit_finish();
  end

endmodule
