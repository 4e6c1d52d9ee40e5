// Row unit testbench

module tb;
  import sam_pkg::*;
  import sam_unit_pkg::*;
  import sam_unit_ctx_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    int row;
    bit failing;
    bit located;
    int col;
    bit applied;
    int num;
    int cols[2];
    int values[2];
    int slot;
    int ctx;
  } expect_t;

  typedef struct {
    int row;
    int col;
    int value;
    int slot;
    int ctx;
  } corr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  sam_blkctx_if ctx ();
  sam_rstrd_if rst_rd ();
  sam_rowjob_if job ();
  sam_rowres_if res ();
  sam_corr_if col_corr ();
  sam_corr_if corr_buf ();
  sam_corr_if corr_syn ();

  sam_row dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx.sink),
      .rst_rd(rst_rd.client),
      .job(job.sink),
      .res(res.source),
      .col_corr(col_corr.sink),
      .corr_buf(corr_buf.source),
      .corr_syn(corr_syn.source)
  );

  bind sam_row sam_row_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_slot(ctx.slot),
      .rd_req_valid(rst_rd.req_valid),
      .rd_req_ready(rst_rd.req_ready),
      .rd_req_slot(rst_rd.req_slot),
      .rd_rsp_valid(rst_rd.rsp_valid),
      .job_valid(job.valid),
      .job_ready(job.ready),
      .job_row(job.row),
      .job_slot(job.slot),
      .job_ctx(job.ctx),
      .job_mode(job.mode),
      .job_stall_num(job.stall_num),
      .job_stall_col0(job.stall_col0),
      .job_stall_col1(job.stall_col1),
      .job_anchor(job.anchor),
      .job_judged(job.judged),
      .job_load_start(job.load_start),
      .job_load_done(job.load_done),
      .job_load_ctx(job.load_ctx),
      .job_load_slot(job.load_slot),
      .res_valid(res.valid),
      .res_row(res.row),
      .res_slot(res.slot),
      .res_ctx(res.ctx),
      .col_valid(col_corr.valid),
      .col_ready(col_corr.ready),
      .col_slot(col_corr.slot),
      .col_ctx(col_corr.ctx),
      .col_col(col_corr.col),
      .buf_valid(corr_buf.valid),
      .buf_ready(corr_buf.ready),
      .buf_slot(corr_buf.slot),
      .buf_ctx(corr_buf.ctx),
      .buf_row(corr_buf.row),
      .buf_col(corr_buf.col),
      .buf_value(corr_buf.value),
      .syn_valid(corr_syn.valid),
      .syn_ready(corr_syn.ready),
      .syn_slot(corr_syn.slot),
      .syn_ctx(corr_syn.ctx),
      .syn_row(corr_syn.row),
      .syn_col(corr_syn.col),
      .syn_value(corr_syn.value)
  );

  // scoreboard state
  int server_s1[NUM_SLOTS][NUM_ROWS];
  int server_s2[NUM_SLOTS][NUM_ROWS];
  int ref_s1[NUM_CTX][NUM_ROWS];
  int ref_s2[NUM_CTX][NUM_ROWS];
  int built_col[NUM_CTX][NUM_ROWS];
  int built_value[NUM_CTX][NUM_ROWS];
  int stage_col[NUM_SLOTS][NUM_ROWS];
  int stage_value[NUM_SLOTS][NUM_ROWS];

  expect_t expect_q[$];
  corr_t buf_q[$];
  corr_t syn_q[$];

  int buf_ready_pct = 100;
  int syn_ready_pct = 100;
  int server_ready_pct = 70;
  bit abort = 1'b0;
  int slot_mix = 0;
  int ctx_mix = 0;
  int held_cycles = 0;

  // pass fields of each context, placed on the job input with each of its jobs
  row_mode_e pass_mode[NUM_CTX];
  col_map_t pass_anchor[NUM_CTX];
  col_map_t pass_judged[NUM_CTX];
  int pass_stall_num[NUM_CTX];
  int pass_stall_col0[NUM_CTX];
  int pass_stall_col1[NUM_CTX];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) watchdog_expired();
  end

  // row status server with random stalls and a fixed read latency
  logic [RST_RD_LAT-1:0] server_valid;
  int server_slot[RST_RD_LAT];
  int server_row[RST_RD_LAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      server_valid <= '0;
      rst_rd.req_ready <= 1'b0;
      rst_rd.rsp_valid <= 1'b0;
    end else begin
      rst_rd.req_ready <= ($urandom_range(99) < server_ready_pct);
      server_valid[0] <= rst_rd.req_valid && rst_rd.req_ready;
      server_slot[0] <= int'(rst_rd.req_slot);
      server_row[0] <= int'(rst_rd.req_row);
      for (int i = 1; i < RST_RD_LAT - 1; i++) begin
        server_valid[i] <= server_valid[i-1];
        server_slot[i]  <= server_slot[i-1];
        server_row[i]   <= server_row[i-1];
      end
      rst_rd.rsp_valid <= server_valid[RST_RD_LAT-2];
      if (server_valid[RST_RD_LAT-2]) begin
        rst_rd.rsp_s1 <= 8'(server_s1[server_slot[RST_RD_LAT-2]][server_row[RST_RD_LAT-2]]);
        rst_rd.rsp_s2 <= 8'(server_s2[server_slot[RST_RD_LAT-2]][server_row[RST_RD_LAT-2]]);
      end else begin
        rst_rd.rsp_s1 <= 8'($urandom);
        rst_rd.rsp_s2 <= 8'($urandom);
      end
    end
  end

  // correction sinks with random back-pressure
  always @(posedge clk) begin
    corr_buf.ready <= ($urandom_range(99) < buf_ready_pct);
    corr_syn.ready <= ($urandom_range(99) < syn_ready_pct);
  end

  // result and correction monitors, sampled mid-cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (res.valid) begin
        if (expect_q.size() == 0) begin
          fail($sformatf("unexpected result for row %0d", res.row));
        end else begin
          expect_t e;
          e = expect_q.pop_front();
          if (int'(res.row) != e.row || int'(res.slot) != e.slot || int'(res.ctx) != e.ctx
              || res.failing != e.failing
              || res.located != e.located
              || res.applied != e.applied || (e.located && int'(res.col) != e.col)) begin
            fail($sformatf(
                 "result row %0d slot %0d ctx %0d fail %0d loc %0d col %0d app %0d, expected row %0d slot %0d ctx %0d fail %0d loc %0d col %0d app %0d",
                 res.row,
                 res.slot,
                 res.ctx,
                 res.failing,
                 res.located,
                 res.col,
                 res.applied,
                 e.row,
                 e.slot,
                 e.ctx,
                 e.failing,
                 e.located,
                 e.col,
                 e.applied
                 ));
          end
        end
      end
      if (corr_buf.valid && corr_buf.ready)
        check_corr("buffer", buf_q, corr_buf.slot, corr_buf.ctx, corr_buf.row, corr_buf.col,
                   corr_buf.value);
      if (corr_syn.valid && corr_syn.ready)
        check_corr("syndrome", syn_q, corr_syn.slot, corr_syn.ctx, corr_syn.row, corr_syn.col,
                   corr_syn.value);
    end
  end

  task automatic check_corr(string stream, ref corr_t queue[$], input slot_t slot,
                            input ctx_t tag, input row_t row, input col_t col, input gf_t value);
    corr_t c;
    if (queue.size() == 0) begin
      fail($sformatf("unexpected %s correction row %0d col %0d", stream, row, col));
      return;
    end
    c = queue.pop_front();
    if (int'(slot) != c.slot || int'(tag) != c.ctx || int'(row) != c.row || int'(col) != c.col
        || int'(value) != c.value) begin
      fail($sformatf(
           "%s correction slot %0d ctx %0d row %0d col %0d value %02x, expected slot %0d ctx %0d row %0d col %0d value %02x",
           stream,
           slot,
           tag,
           row,
           col,
           value,
           c.slot,
           c.ctx,
           c.row,
           c.col,
           c.value
           ));
    end
  endtask

  // reference row solve with the pass fields of the job's context
  function automatic expect_t model_job(int c, int row);
    expect_t e;
    int s1;
    int s2;
    int k;
    int value;
    bit excluded;
    row_mode_e mode;

    mode = pass_mode[c];
    s1 = ref_s1[c][row];
    s2 = ref_s2[c][row];
    excluded = ctx.four_track[c] && ctx.erase_map[c][row];
    e.row = row;
    e.ctx = c;
    e.failing = (s1 != 0) || (s2 != 0);
    e.located = 1'b0;
    e.col = 0;
    e.applied = 1'b0;
    e.num = 0;
    value = 0;
    if (s1 != 0 && s2 != 0 && !excluded) begin
      k = (field_logarithm(s2) - field_logarithm(s1) + 255) % 255;
      if (k <= 174) begin
        e.located = 1'b1;
        e.col = 174 - k;
        value = field_divide(field_multiply(s1, s1), s2);
      end
    end

    case (mode)
      ROW_SOLVE: begin
        if (e.located && !pass_anchor[c][e.col] && bit_weight(value) <= 2) begin
          e.cols[0] = e.col;
          e.values[0] = value;
          e.num = 1;
        end
      end
      ROW_FORCE: begin
        if (e.located && pass_judged[c][e.col]) begin
          e.cols[0] = e.col;
          e.values[0] = value;
          e.num = 1;
        end
      end
      ROW_STALL: begin
        int x1;
        int x2;
        int e1;
        int e2;
        x1 = column_locator(pass_stall_col0[c]);
        x2 = column_locator(pass_stall_col1[c]);
        if (!excluded && pass_stall_num[c] == 2) begin
          e1 = field_divide(s2 ^ field_multiply(s1, x2), field_multiply(x1, x1 ^ x2));
          e2 = field_divide(s2 ^ field_multiply(s1, x1), field_multiply(x2, x1 ^ x2));
          if (e1 != 0) begin
            e.cols[e.num]   = pass_stall_col0[c];
            e.values[e.num] = e1;
            e.num++;
          end
          if (e2 != 0) begin
            e.cols[e.num]   = pass_stall_col1[c];
            e.values[e.num] = e2;
            e.num++;
          end
        end else if (!excluded && pass_stall_num[c] == 1) begin
          e1 = field_divide(s1, x1);
          if (e1 != 0 && s2 == field_multiply(e1, field_multiply(x1, x1))) begin
            e.cols[0] = pass_stall_col0[c];
            e.values[0] = e1;
            e.num = 1;
          end
        end
      end
      default: ;
    endcase
    e.applied = (e.num != 0);
    return e;
  endfunction

  // row contents by construction
  // Built errors are staged by slot row and move to a context's table with the load.
  task automatic build_single(int slot, int row, int col, int value);
    server_s1[slot][row] = field_multiply(value, column_locator(col));
    server_s2[slot][row] =
        field_multiply(value, field_multiply(column_locator(col), column_locator(col)));
    stage_col[slot][row] = col;
    stage_value[slot][row] = value;
  endtask

  task automatic build_double(int slot, int row, int col0, int value0, int col1, int value1);
    int x0;
    int x1;
    x0 = column_locator(col0);
    x1 = column_locator(col1);
    server_s1[slot][row] = field_multiply(value0, x0) ^ field_multiply(value1, x1);
    server_s2[slot][row] = field_multiply(value0, field_multiply(x0, x0)) ^
        field_multiply(value1, field_multiply(x1, x1));
    stage_col[slot][row] = -1;
  endtask

  function automatic int random_value(bit low_weight);
    int value;
    if (low_weight) begin
      value = (1 << $urandom_range(7));
      if ($urandom_range(1)) value |= (1 << $urandom_range(7));
      return value;
    end
    return $urandom_range(255, 1);
  endfunction

  // fill a slot: zero, single-error, two-error and random rows
  task automatic fill_slot(int slot, int zero_pct, int single_pct, int double_pct);
    for (int r = 0; r < NUM_ROWS; r++) begin
      int pick;
      pick = $urandom_range(99);
      stage_col[slot][r] = -1;
      if (pick < zero_pct) begin
        server_s1[slot][r] = 0;
        server_s2[slot][r] = 0;
      end else if (pick < zero_pct + single_pct) begin
        build_single(slot, r, $urandom_range(174), random_value($urandom_range(3) != 0));
      end else if (pick < zero_pct + single_pct + double_pct) begin
        int c0;
        int c1;
        c0 = $urandom_range(174);
        c1 = (c0 + $urandom_range(174, 1)) % 175;
        build_double(slot, r, c0, random_value(1'b0), c1, random_value(1'b0));
      end else begin
        server_s1[slot][r] = $urandom_range(255);
        server_s2[slot][r] = $urandom_range(255);
      end
    end
  endtask

  task automatic set_context(int c, int slot, int missing_pct, bit four_track);
    row_map_t missing;
    row_map_t erase;
    missing = '0;
    erase   = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      missing[r] = ($urandom_range(99) < missing_pct);
    end
    if (four_track) begin
      for (int t = 0; t < 4; t++) begin
        int track;
        track = (t * 8 + $urandom_range(7)) % 32;
        for (int r = track; r < NUM_ROWS; r += 32) erase[r] = 1'b1;
      end
    end else begin
      erase = missing;
    end
    ctx.active[c] = 1'b1;
    ctx.slot[c] = slot_t'(slot);
    ctx.bank[c] = bank_t'(c);
    ctx.eps[c] = '0;
    ctx.erase_row[c] = '0;
    ctx.missing_map[c] = missing;
    ctx.erase_map[c] = erase | missing;
    ctx.four_track[c] = four_track;
    @(negedge clk);
  endtask

  // check the live map, and the table itself against the reference
  function automatic gf_t table_s1(int c, int r);
    return (c == 0) ? dut.g_table[0].u_table.s1[r] : dut.g_table[1].u_table.s1[r];
  endfunction

  function automatic gf_t table_s2(int c, int r);
    return (c == 0) ? dut.g_table[0].u_table.s2[r] : dut.g_table[1].u_table.s2[r];
  endfunction

  task automatic check_table(int c, string where);
    int bad;
    bad = 0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      bit nz;
      nz = (ref_s1[c][r] != 0) || (ref_s2[c][r] != 0);
      if (res.row_nz[c][r] != nz) begin
        if (bad < 4)
          fail($sformatf("%s: ctx %0d row_nz[%0d] = %0d, expected %0d", where, c, r,
                         res.row_nz[c][r], nz));
        bad++;
      end
      if (int'(table_s1(c, r)) != ref_s1[c][r] || int'(table_s2(c, r)) != ref_s2[c][r]) begin
        if (bad < 4)
          fail($sformatf(
               "%s: ctx %0d row %0d holds %02x %02x, expected %02x %02x",
               where,
               c,
               r,
               table_s1(c, r),
               table_s2(c, r),
               ref_s1[c][r],
               ref_s2[c][r]
               ));
        bad++;
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // load a slot through the row-status server
  task automatic load_slot(int c, int slot, bit in_first_cycle = 1'b0);
    int start;
    if (!in_first_cycle) begin
      job.load_start = 1'b1;
      job.load_ctx = ctx_t'(c);
      job.load_slot = slot_t'(slot);
      @(negedge clk);
    end
    // Scramble the load fields, which the row unit must have captured with load_start.
    job.load_start = 1'b0;
    job.load_ctx = ctx_t'($urandom);
    job.load_slot = slot_t'($urandom);
    start = cycle;
    while (!job.load_done) begin
      @(negedge clk);
      if (cycle - start > 5000) begin
        fail("load_done never came");
        return;
      end
    end
    for (int r = 0; r < NUM_ROWS; r++) begin
      ref_s1[c][r] = ctx.missing_map[c][r] ? 0 : server_s1[slot][r];
      ref_s2[c][r] = ctx.missing_map[c][r] ? 0 : server_s2[slot][r];
      built_col[c][r] = ctx.missing_map[c][r] ? -1 : stage_col[slot][r];
      built_value[c][r] = stage_value[slot][r];
    end
    $display("[%0d] loaded slot %0d into ctx %0d in %0d cycles", cycle, slot, c, cycle - start);
    check_table(c, "after load");
  endtask

  task automatic wait_results();
    int start;
    start = cycle;
    while (expect_q.size() != 0 || buf_q.size() != 0 || syn_q.size() != 0) begin
      @(negedge clk);
      if (abort) return;
      if (cycle - start > 20000) begin
        fail($sformatf(
             "results missing: %0d results, %0d and %0d corrections",
             expect_q.size(),
             buf_q.size(),
             syn_q.size()
             ));
        expect_q.delete();
        buf_q.delete();
        syn_q.delete();
        return;
      end
    end
    @(negedge clk);
  endtask

  // Put a job's pass fields on the input, or random ones between jobs, which the row unit must
  // not use.
  task automatic drive_fields(int c, bit scramble);
    if (scramble) begin
      col_map_t anchor;
      col_map_t judged;
      for (int i = 0; i < NUM_COLS; i++) begin
        anchor[i] = 1'($urandom);
        judged[i] = 1'($urandom);
      end
      job.mode = row_mode_e'($urandom_range(3));
      job.anchor = anchor;
      job.judged = judged;
      job.stall_num = 2'($urandom);
      job.stall_col0 = col_t'($urandom);
      job.stall_col1 = col_t'($urandom);
    end else begin
      job.mode = pass_mode[c];
      job.anchor = pass_anchor[c];
      job.judged = pass_judged[c];
      job.stall_num = 2'(pass_stall_num[c]);
      job.stall_col0 = col_t'(pass_stall_col0[c]);
      job.stall_col1 = col_t'(pass_stall_col1[c]);
    end
  endtask

  // run a pass over a list of rows
  // Jobs of context c, and with ctx_mix percent of them of the other context drawn from
  // others, interleaved in one stream as the sequencer issues two row passes. The other
  // context's pass runs in other_mode, by default the same mode.
  task automatic run_pass(int c, row_mode_e mode, int rows[$], int gap_pct,
                          int min_applied = -1, int others[$] = {}, int other_mode = -1);
    int applied;
    int located_single;
    int jobs[$];
    int job_ctx[$];
    int other_count;
    applied = 0;
    located_single = 0;
    other_count = others.size();
    pass_mode[c] = mode;
    pass_mode[1-c] = (other_mode < 0) ? mode : row_mode_e'(other_mode);
    foreach (rows[i]) begin
      while (others.size() != 0 && $urandom_range(99) < ctx_mix) begin
        jobs.push_back(others.pop_front());
        job_ctx.push_back(1 - c);
      end
      jobs.push_back(rows[i]);
      job_ctx.push_back(c);
    end
    foreach (others[i]) begin
      jobs.push_back(others[i]);
      job_ctx.push_back(1 - c);
    end

    foreach (jobs[i]) begin
      expect_t e;
      int row;
      int jc;
      if (abort) return;
      row = jobs[i];
      jc  = job_ctx[i];
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      e = model_job(jc, row);
      e.slot = ($urandom_range(99) < slot_mix) ? $urandom_range(NUM_SLOTS - 1) : int'(ctx.slot[jc]);

      // the model must find every row built with a single error
      if (built_col[jc][row] >= 0 && !(ctx.four_track[jc] && ctx.erase_map[jc][row])) begin
        int value;
        value = field_divide(field_multiply(ref_s1[jc][row], ref_s1[jc][row]), ref_s2[jc][row]);
        if (!e.located || e.col != built_col[jc][row] || value != built_value[jc][row]) begin
          fail($sformatf("model misses built row %0d col %0d of ctx %0d", row, built_col[jc][row],
                         jc));
        end
        located_single++;
      end

      expect_q.push_back(e);
      for (int n = 0; n < e.num; n++) begin
        buf_q.push_back('{row, e.cols[n], e.values[n], e.slot, jc});
        syn_q.push_back('{row, e.cols[n], e.values[n], e.slot, jc});
      end
      if (e.applied) begin
        built_col[jc][row] = -1;
        ref_s1[jc][row] = 0;
        ref_s2[jc][row] = 0;
        applied++;
      end
      job.valid = 1'b1;
      job.row   = row_t'(row);
      job.slot  = slot_t'(e.slot);
      job.ctx   = ctx_t'(jc);
      drive_fields(jc, 1'b0);
      // Sample ready at the clock edge, because it follows job.ctx set just above.
      forever begin
        bit accepted;
        @(posedge clk);
        accepted = job.ready;
        @(negedge clk);
        if (accepted || abort) break;
        held_cycles++;
      end
      job.valid = 1'b0;
      job.ctx   = ctx_t'($urandom);
      drive_fields(jc, 1'b1);
      if (abort) return;
    end
    wait_results();
    if (abort) return;
    check_table(c, $sformatf("after %s pass", mode.name()));
    if (other_count != 0) check_table(1 - c, $sformatf("after %s pass", mode.name()));
    $display("[%0d] %s pass of ctx %0d over %0d rows, %0d of the other ctx in %s: %0d applied, %0d built single errors",
             cycle, mode.name(), c, rows.size(), other_count, pass_mode[1-c].name(), applied,
             located_single);
    if (min_applied >= 0 && applied < min_applied) begin
      fail($sformatf(
           "only %0d corrections applied, test expected at least %0d", applied, min_applied));
    end
  endtask

  function automatic void all_rows(ref int rows[$], input bit shuffle);
    rows.delete();
    for (int r = 0; r < NUM_ROWS; r++) rows.push_back(r);
    if (shuffle) rows.shuffle();
  endfunction

  function automatic void some_rows(ref int rows[$], input int pct);
    rows.delete();
    for (int r = 0; r < NUM_ROWS; r++) begin
      if ($urandom_range(99) < pct) rows.push_back(r);
    end
    rows.shuffle();
  endfunction

  // column corrections, one per cycle
  task automatic send_col(int c, int row, int col, int value);
    int x;
    x = column_locator(col);
    ref_s1[c][row] ^= field_multiply(value, x);
    ref_s2[c][row] ^= field_multiply(value, field_multiply(x, x));
    built_col[c][row] = -1;
    col_corr.valid = 1'b1;
    col_corr.slot  = ctx.slot[c];
    col_corr.ctx   = ctx_t'(c);
    col_corr.row   = row_t'(row);
    col_corr.col   = col_t'(col);
    col_corr.value = gf_t'(value);
    forever begin
      bit accepted;
      accepted = col_corr.ready;
      @(negedge clk);
      if (accepted) break;
    end
    col_corr.valid = 1'b0;
  endtask

  // anchor and judged maps drawn for each context on its own
  task automatic random_maps(int anchor_pct, int judged_pct);
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int i = 0; i < NUM_COLS; i++) begin
        pass_anchor[c][i] = ($urandom_range(99) < anchor_pct);
        pass_judged[c][i] = ($urandom_range(99) < judged_pct);
      end
    end
    @(negedge clk);
  endtask

  task automatic set_stall(int num, int col0, int col1, int only_ctx = -1);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (only_ctx >= 0 && c != only_ctx) continue;
      pass_stall_num[c]  = num;
      pass_stall_col0[c] = col0;
      pass_stall_col1[c] = col1;
    end
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    job.valid = 1'b0;
    job.load_start = 1'b0;
    job.load_ctx = '0;
    job.load_slot = '0;
    job.row = '0;
    job.slot = '0;
    job.ctx = '0;
    job.mode = ROW_SOLVE;
    job.anchor = '0;
    job.judged = '0;
    job.stall_num = '0;
    job.stall_col0 = '0;
    job.stall_col1 = '0;
    col_corr.valid = 1'b0;
    col_corr.slot = '0;
    col_corr.ctx = '0;
    col_corr.row = '0;
    col_corr.col = '0;
    col_corr.value = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      pass_mode[c] = ROW_SOLVE;
      pass_anchor[c] = '0;
      pass_judged[c] = '0;
      pass_stall_num[c] = 0;
      pass_stall_col0[c] = 0;
      pass_stall_col1[c] = 0;
    end
  endtask

  int rows[$];

  initial begin
    unit_start("row");
    void'($urandom(seed));

    idle_inputs();
    clear_contexts(ctx);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    // load and vote over a mixed table
    case_begin("load and vote");
    fill_slot(2, 0, 0, 0);
    fill_slot(3, 20, 40, 20);
    set_context(0, 3, 10, 1'b0);
    load_slot(0, 3);
    random_maps(0, 0);
    all_rows(rows, 1'b1);
    run_pass(0, ROW_VOTE, rows, 10);
    case_end();

    // single errors with anchors and the two-bit filter, the later ones with jobs of mixed slots
    for (int iteration = 0; iteration < 4; iteration++) begin
      int c;
      c = iteration % NUM_CTX;
      slot_mix = 30 * iteration;
      case_begin($sformatf("solve %0d", iteration));
      buf_ready_pct = 100 - 20 * iteration;
      syn_ready_pct = 100 - 25 * iteration;
      fill_slot(iteration, 15, 60, 10);
      set_context(c, iteration, 5, 1'b0);
      load_slot(c, iteration);
      random_maps(30, 0);
      all_rows(rows, 1'b1);
      run_pass(c, ROW_SOLVE, rows, 20 * (iteration % 2), 40);
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;
    slot_mix = 0;

    // column updates, then a vote pass reads back
    case_begin("column updates");
    fill_slot(4, 50, 30, 0);
    set_context(1, 4, 0, 1'b0);
    load_slot(1, 4);
    for (int n = 0; n < 600; n++) begin
      send_col(1, $urandom_range(255), $urandom_range(174), $urandom_range(255, 1));
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    // back-to-back updates of one row
    for (int n = 0; n < 12; n++) send_col(1, 77, $urandom_range(174), $urandom_range(255, 1));
    for (int n = 0; n < 6; n++) begin
      send_col(1, 78, 10, n + 1);
      send_col(1, 79, 100 + n, 3);
    end
    // a job right after the last update must see it
    random_maps(0, 0);
    all_rows(rows, 1'b1);
    rows = rows.find(r) with (r != 79);
    rows.push_front(79);
    send_col(1, 79, 44, 1);
    run_pass(1, ROW_VOTE, rows, 0);
    case_end();

    // updates on zero rows give exact single errors
    case_begin("updates then solve");
    for (int r = 0; r < NUM_ROWS; r++) begin
      server_s1[5][r] = 0;
      server_s2[5][r] = 0;
      stage_col[5][r] = -1;
    end
    set_context(0, 5, 0, 1'b0);
    load_slot(0, 5);
    for (int r = 0; r < NUM_ROWS; r += 2) begin
      int col;
      int value;
      col   = $urandom_range(174);
      value = random_value(1'b1);
      send_col(0, r, col, value);
      built_col[0][r]   = col;
      built_value[0][r] = value;
      built_col[0][r+1] = -1;
    end
    random_maps(0, 0);
    all_rows(rows, 1'b1);
    run_pass(0, ROW_SOLVE, rows, 0, 128);
    case_end();

    // judged columns forced without filter or anchor
    for (int iteration = 0; iteration < 2; iteration++) begin
      case_begin($sformatf("force %0d", iteration));
      fill_slot(1, 10, 70, 10);
      set_context(iteration, 1, 5, 1'b0);
      load_slot(iteration, 1);
      random_maps(50, 40);
      all_rows(rows, 1'b1);
      buf_ready_pct = 60;
      syn_ready_pct = 90 - 60 * iteration;
      run_pass(iteration, ROW_VOTE, rows, 0);
      run_pass(iteration, ROW_FORCE, rows, 10, 20);
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;

    // two-column stall, rows built at the stall columns
    for (int iteration = 0; iteration < 3; iteration++) begin
      int col0;
      int col1;
      case_begin($sformatf("stall two %0d", iteration));
      col0 = $urandom_range(174);
      col1 = (col0 + $urandom_range(174, 1)) % 175;
      fill_slot(2, 30, 0, 0);
      for (int r = 0; r < NUM_ROWS; r++) begin
        if ($urandom_range(99) < 50) begin
          int pick;
          pick = $urandom_range(2);
          build_double(2, r, col0, (pick == 1) ? 0 : random_value(1'b0), col1,
                       (pick == 2) ? 0 : random_value(1'b0));
        end
      end
      set_context(iteration % NUM_CTX, 2, 5, 1'b0);
      load_slot(iteration % NUM_CTX, 2);
      set_stall(2, col0, col1);
      buf_ready_pct = 100 - 30 * iteration;
      syn_ready_pct = 40 + 30 * iteration;
      all_rows(rows, 1'b1);
      run_pass(iteration % NUM_CTX, ROW_STALL, rows, 0, 60);
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;

    // one-column stall, only rows that match S2 = e1 X1^2
    for (int iteration = 0; iteration < 2; iteration++) begin
      int col0;
      case_begin($sformatf("stall one %0d", iteration));
      col0 = (iteration == 0) ? 174 : $urandom_range(173);
      fill_slot(0, 30, 0, 0);
      for (int r = 0; r < NUM_ROWS; r++) begin
        if ($urandom_range(99) < 40) build_single(0, r, col0, random_value(1'b0));
      end
      set_context(1 - iteration, 0, 5, 1'b0);
      load_slot(1 - iteration, 0);
      set_stall(1, col0, 0);
      all_rows(rows, 1'b1);
      run_pass(1 - iteration, ROW_STALL, rows, 5, 40);
      case_end();
    end

    // four dead tracks, rows of E excluded in every mode
    case_begin("four track");
    fill_slot(3, 10, 60, 10);
    set_context(1, 3, 0, 1'b1);
    load_slot(1, 3);
    random_maps(0, 100);
    all_rows(rows, 1'b1);
    run_pass(1, ROW_VOTE, rows, 0);
    run_pass(1, ROW_FORCE, rows, 0);
    set_stall(2, 5, 120);
    run_pass(1, ROW_STALL, rows, 0);
    fill_slot(3, 10, 60, 10);
    load_slot(1, 3);
    random_maps(20, 0);
    run_pass(1, ROW_SOLVE, rows, 0);
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ctx.erase_map[1][r] && (ref_s1[1][r] == 0) && (server_s1[3][r] != 0)) begin
        fail($sformatf("erased row %0d was corrected", r));
      end
    end
    case_end();

    // sustained rate, one job per cycle with free outputs
    case_begin("job rate");
    fill_slot(4, 20, 60, 0);
    set_context(0, 4, 0, 1'b0);
    load_slot(0, 4);
    random_maps(0, 0);
    all_rows(rows, 1'b0);
    held_cycles = 0;
    run_pass(0, ROW_SOLVE, rows, 0);
    $display("[%0d] 256 jobs with %0d stalled cycles", cycle, held_cycles);
    if (held_cycles > 2) fail($sformatf("%0d stalled cycles at full rate", held_cycles));
    case_end();

    // A load of context 1 runs beside a full-rate pass of context 0, whose jobs must not wait.
    case_begin("load beside jobs");
    fill_slot(5, 20, 60, 0);
    set_context(1, 5, 15, 1'b0);
    random_maps(0, 0);
    all_rows(rows, 1'b1);
    held_cycles = 0;
    fork
      load_slot(1, 5);
      run_pass(0, ROW_SOLVE, rows, 0);
    join
    $display("[%0d] 256 jobs beside a load with %0d stalled cycles", cycle, held_cycles);
    if (held_cycles > 2) fail($sformatf("%0d stalled cycles beside the load", held_cycles));
    case_end();

    // jobs of both contexts interleaved in one stream, each context with its own tables and
    // erasure map
    for (int iteration = 0; iteration < 3; iteration++) begin
      int others[$];
      int c;
      c = iteration % NUM_CTX;
      case_begin($sformatf("two tables %0d", iteration));
      fill_slot(2 * iteration, 15, 60, 10);
      set_context(c, 2 * iteration, 5, iteration == 2);
      load_slot(c, 2 * iteration);
      fill_slot(2 * iteration + 1, 15, 60, 10);
      set_context(1 - c, 2 * iteration + 1, 10, 1'b0);
      load_slot(1 - c, 2 * iteration + 1);
      random_maps(30, 30);
      buf_ready_pct = 100 - 30 * iteration;
      syn_ready_pct = 40 + 30 * iteration;
      slot_mix = 20 * iteration;
      ctx_mix = 50;
      all_rows(rows, 1'b1);
      all_rows(others, 1'b1);
      run_pass(c, (iteration == 1) ? ROW_FORCE : ROW_SOLVE, rows, 10 * iteration, 20, others);
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;
    slot_mix = 0;
    ctx_mix = 0;

    // passes of the two contexts in different modes and with their own maps, interleaved job by
    // job, with random pass fields on the input between jobs
    for (int iteration = 0; iteration < 3; iteration++) begin
      int others[$];
      int c;
      row_mode_e mode;
      row_mode_e other_mode;
      c = iteration % NUM_CTX;
      case (iteration)
        0: begin
          mode = ROW_SOLVE;
          other_mode = ROW_FORCE;
        end
        1: begin
          mode = ROW_FORCE;
          other_mode = ROW_SOLVE;
        end
        default: begin
          mode = ROW_STALL;
          other_mode = ROW_SOLVE;
        end
      endcase
      case_begin($sformatf("pass fields per context %0d", iteration));
      fill_slot(2 * iteration, 15, 60, 10);
      set_context(c, 2 * iteration, 5, 1'b0);
      load_slot(c, 2 * iteration);
      fill_slot(2 * iteration + 1, 15, 60, 10);
      set_context(1 - c, 2 * iteration + 1, 5, 1'b0);
      load_slot(1 - c, 2 * iteration + 1);
      random_maps(40, 50);
      set_stall(2, 9, 140, c);
      set_stall(1, 60, 0, 1 - c);
      buf_ready_pct = 100 - 25 * iteration;
      syn_ready_pct = 60 + 20 * iteration;
      ctx_mix = 60;
      all_rows(rows, 1'b1);
      all_rows(others, 1'b1);
      run_pass(c, mode, rows, 10 * iteration, 20, others, int'(other_mode));
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;
    ctx_mix = 0;

    // column updates of one context while the other context's row pass runs, in both directions
    for (int iteration = 0; iteration < 2; iteration++) begin
      int c;
      c = iteration;
      case_begin($sformatf("updates beside jobs %0d", iteration));
      fill_slot(3, 20, 50, 0);
      set_context(c, 3, 5, 1'b0);
      load_slot(c, 3);
      random_maps(20, 0);
      all_rows(rows, 1'b1);
      buf_ready_pct = 70;
      fork
        run_pass(c, ROW_SOLVE, rows, 10);
        for (int n = 0; n < 300; n++) begin
          send_col(1 - c, $urandom_range(255), $urandom_range(174), $urandom_range(255, 1));
        end
      join
      check_table(1 - c, "after the updates");
      all_rows(rows, 1'b1);
      run_pass(1 - c, ROW_VOTE, rows, 0);
      case_end();
    end
    buf_ready_pct = 100;

    // random passes of every mode with random back-pressure, half of them with both contexts
    for (int iteration = 0; iteration < 4; iteration++) begin
      row_mode_e mode;
      int c;
      int others[$];
      c = iteration % NUM_CTX;
      case_begin($sformatf("random %0d", iteration));
      fill_slot(iteration % NUM_SLOTS, 20, 50, 15);
      set_context(c, iteration % NUM_SLOTS, 10, iteration % 3 == 2);
      load_slot(c, iteration % NUM_SLOTS);
      buf_ready_pct = $urandom_range(100, 30);
      syn_ready_pct = $urandom_range(100, 30);
      ctx_mix = (iteration >= 2) ? 40 : 0;
      for (int pass = 0; pass < 4; pass++) begin
        mode = row_mode_e'($urandom_range(3));
        random_maps(30, 30);
        set_stall($urandom_range(2, 1), 7, 150);
        some_rows(rows, 70);
        if (ctx_mix != 0) some_rows(others, 40);
        else others.delete();
        run_pass(c, mode, rows, 20, -1, others);
        for (int n = 0; n < 20; n++)
        send_col($urandom_range(1), $urandom_range(255), $urandom_range(174),
                 $urandom_range(255, 1));
      end
      case_end();
    end
    buf_ready_pct = 100;
    syn_ready_pct = 100;
    ctx_mix = 0;

    // reset in mid-pass, then a load in the first cycle after reset
    case_begin("reset in traffic");
    fill_slot(5, 0, 100, 0);
    set_context(0, 5, 0, 1'b0);
    load_slot(0, 5);
    random_maps(0, 0);
    buf_ready_pct = 30;
    syn_ready_pct = 30;
    all_rows(rows, 1'b1);
    fork
      run_pass(0, ROW_SOLVE, rows, 0);
    join_none
    wait_cycles(40);
    abort = 1'b1;
    rst_n = 1'b0;
    idle_inputs();
    wait_cycles(3);
    expect_q.delete();
    buf_q.delete();
    syn_q.delete();
    abort = 1'b0;
    buf_ready_pct = 100;
    syn_ready_pct = 100;
    fill_slot(1, 20, 60, 0);
    set_context(1, 1, 10, 1'b0);
    if (corr_buf.valid || corr_syn.valid || res.valid || job.load_done || rst_rd.req_valid) begin
      fail("outputs active in reset");
    end
    rst_n = 1'b1;
    job.load_start = 1'b1;
    job.load_ctx = 1'b1;
    job.load_slot = slot_t'(1);
    @(negedge clk);
    if (!rst_rd.req_valid) fail("no row-status read right after reset");
    load_slot(1, 1, 1'b1);
    random_maps(10, 0);
    all_rows(rows, 1'b1);
    run_pass(1, ROW_SOLVE, rows, 0, 40);
    case_end();

    wait_cycles(10);
    unit_finish();
  end

endmodule
