// Column decoder test cases from the C reference

package sam_coldec_tb_pkg;
  import sam_pkg::*;
  import sam_unit_pkg::*;

  import "DPI-C" function void cd_seed(input int seed);
  import "DPI-C" function int cd_rand(input int n);
  import "DPI-C" function int cd_new_block(
    input int mode,
    input int arg
  );
  import "DPI-C" function int cd_eps();
  import "DPI-C" function int cd_erase_row(input int k);
  import "DPI-C" function void cd_set_flag_rule(
    input int flags_en,
    input int flag_limit
  );
  import "DPI-C" function int cd_new_column(input int kind);
  import "DPI-C" function int cd_flag_column(
    input int kind,
    input int union_size,
    input int erased_flags,
    input int ext
  );
  import "DPI-C" function int cd_col_eps();
  import "DPI-C" function int cd_col_dropped();
  import "DPI-C" function int cd_col_flag(input int row);
  import "DPI-C" function int cd_col_erase_row(input int k);
  import "DPI-C" function void cd_random_syndromes();
  import "DPI-C" function int cd_syn(input int j);
  import "DPI-C" function int cd_decodable();
  import "DPI-C" function int cd_nerr();
  import "DPI-C" function int cd_error(input int row);
  import "DPI-C" function int cd_ref_len();
  import "DPI-C" function int cd_ref_deg();
  import "DPI-C" function int cd_ref_lambda(input int k);
  import "DPI-C" function int cd_ref_omega(input int k);
  import "DPI-C" function int cd_ref_ok();
  import "DPI-C" function int cd_ref_reason();
  import "DPI-C" function int cd_ref_ncorr();
  import "DPI-C" function int cd_ref_row(input int i);
  import "DPI-C" function int cd_ref_val(input int i);
  import "DPI-C" function void cd_key_new_scale();
  import "DPI-C" function int cd_key_lambda(input int k);
  import "DPI-C" function int cd_key_omega(input int k);

  // block erasure modes of cd_new_block
  localparam int BLOCK_NONE = 0;
  localparam int BLOCK_RANDOM = 1;
  localparam int BLOCK_TRACKS = 2;
  localparam int BLOCK_COUNT = 3;

  // column kinds of cd_new_column
  localparam int COL_DECODABLE = 0;
  localparam int COL_CAPACITY = 1;
  localparam int COL_BEYOND = 2;
  localparam int COL_FAR = 3;
  localparam int COL_CLEAN = 4;
  localparam int COL_ERASED = 5;
  localparam int COL_RANDOM_SYN = 6;
  localparam int COL_SINGLE = 7;

  typedef struct {
    int           col;
    int           slot;
    int           ctx;
    int           kind;
    int           eps;
    int           eps_c;
    bit           dropped;
    bit           ext_erased;
    bit [255:0]   flags;
    bit           flags_outside;
    bit           decodable;
    int           nerr;
    byte unsigned syn[32];
    int           len;
    byte unsigned lambda[33];
    byte unsigned omega[32];
    byte unsigned key_lambda[33];
    byte unsigned key_omega[32];
    bit           ok;
    int           reason;
    int           ncorr;
    int           row[40];
    byte unsigned value[40];
  } column_case_t;

  // new column of the current block; the expected result is the injected pattern when decodable
  function automatic column_case_t make_case(input int col, input int kind,
                                             output bit ref_mismatch);
    if (kind == COL_RANDOM_SYN) begin
      cd_random_syndromes();
    end else begin
      void'(cd_new_column(kind));
    end
    return collect_case(col, kind, ref_mismatch);
  endfunction

  // new column with byte flags: union_size rows in E and the flags together, erased_flags rows of E
  // flagged too, and row 255 flagged when ext is set
  function automatic column_case_t make_flag_case(input int col, input int kind,
                                                  input int union_size, input int erased_flags,
                                                  input bit ext, output bit ref_mismatch);
    void'(cd_flag_column(kind, union_size, erased_flags, int'(ext)));
    return collect_case(col, kind, ref_mismatch);
  endfunction

  // read the column drawn last from the reference
  function automatic column_case_t collect_case(input int col, input int kind,
                                                output bit ref_mismatch);
    column_case_t c;
    ref_mismatch = 1'b0;
    c.col = col;
    c.kind = kind;
    c.eps = cd_eps();
    c.eps_c = cd_col_eps();
    c.dropped = cd_col_dropped() != 0;
    c.ext_erased = c.eps_c > 0 && cd_col_erase_row(c.eps_c - 1) == 255;
    c.flags_outside = 1'b0;
    for (int r = 0; r < 256; r++) begin
      c.flags[r] = cd_col_flag(r) != 0;
      if (c.flags[r] && !erased_in_block(r)) c.flags_outside = 1'b1;
    end
    c.decodable = cd_decodable() != 0;
    c.nerr = cd_nerr();
    for (int j = 0; j < 32; j++) c.syn[j] = 8'(cd_syn(j));
    c.len = cd_ref_len();
    cd_key_new_scale();
    for (int k = 0; k <= 32; k++) begin
      c.lambda[k] = 8'(cd_ref_lambda(k));
      c.key_lambda[k] = 8'(cd_key_lambda(k));
    end
    for (int k = 0; k < 32; k++) begin
      c.omega[k] = 8'(cd_ref_omega(k));
      c.key_omega[k] = 8'(cd_key_omega(k));
    end
    c.reason = cd_ref_reason();
    if (c.decodable) begin
      c.ok = 1'b1;
      c.ncorr = 0;
      for (int r = 0; r < 256; r++) begin
        if (cd_error(r) != 0) begin
          c.row[c.ncorr]   = r;
          c.value[c.ncorr] = 8'(cd_error(r));
          c.ncorr++;
        end
      end
      // the reference decoder must agree with the injected pattern
      if (cd_ref_ok() == 0 || cd_ref_ncorr() != c.ncorr) begin
        ref_mismatch = 1'b1;
      end else begin
        for (int i = 0; i < c.ncorr; i++) begin
          if (cd_ref_row(i) != c.row[i] || cd_ref_val(i) != int'(c.value[i])) ref_mismatch = 1'b1;
        end
      end
    end else begin
      c.ok = cd_ref_ok() != 0;
      c.ncorr = cd_ref_ncorr();
      for (int i = 0; i < c.ncorr; i++) begin
        c.row[i]   = cd_ref_row(i);
        c.value[i] = 8'(cd_ref_val(i));
      end
    end
    return c;
  endfunction

  // row of the block's erasure set
  function automatic bit erased_in_block(input int row);
    for (int k = 0; k < cd_eps(); k++) begin
      if (cd_erase_row(k) == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  // erasure map of the block
  function automatic bit [255:0] block_erase_map();
    bit [255:0] map;
    map = '0;
    for (int k = 0; k < cd_eps(); k++) map[cd_erase_row(k)] = 1'b1;
    return map;
  endfunction

  // column kind drawn from a mix weighted towards decodable columns
  function automatic int draw_kind();
    int pick;
    pick = cd_rand(100);
    if (pick < 35) return COL_DECODABLE;
    if (pick < 50) return COL_CAPACITY;
    if (pick < 65) return COL_BEYOND;
    if (pick < 75) return COL_FAR;
    if (pick < 80) return COL_CLEAN;
    if (pick < 92) return COL_ERASED;
    return COL_RANDOM_SYN;
  endfunction

  // column kind of a flagged column, where raw random syndromes take the far kind
  function automatic int draw_flag_kind();
    int kind;
    kind = draw_kind();
    return kind == COL_RANDOM_SYN ? COL_FAR : kind;
  endfunction

  function automatic string case_text(input column_case_t c);
    return $sformatf(
        "col %0d kind %0d eps %0d eps_c %0d dropped %0d nerr %0d len %0d ok %0d ncorr %0d reason %0d",
        c.col,
        c.kind,
        c.eps,
        c.eps_c,
        c.dropped,
        c.nerr,
        c.len,
        c.ok,
        c.ncorr,
        c.reason
    );
  endfunction

  // Column jobs of a solver testbench: the block context, the queue of columns and its drain. Each
  // testbench extends it with its clock and the ready rates of its own sinks.
  virtual class column_feed;
    virtual sam_blkctx_if ctx;
    virtual sam_coljob_if job;
    column_case_t send_q[$];
    column_case_t in_flight[int];
    int next_col;
    int ctx_value;
    int slot_value[NUM_CTX];
    int slot_mix;
    int job_rate;
    int ext_erased_count;
    int drain_limit;
    int drain_tail;

    function new(virtual sam_blkctx_if ctx, virtual sam_coljob_if job, int drain_limit,
                 int drain_tail);
      this.ctx = ctx;
      this.job = job;
      this.drain_limit = drain_limit;
      this.drain_tail = drain_tail;
      next_col = 0;
      ctx_value = 0;
      slot_value = '{default: 0};
      slot_mix = 0;
      job_rate = 100;
      ext_erased_count = 0;
    endfunction

    // wait for the next rising clock edge
    pure virtual task tick();

    // set the ready rates of the result sinks, or draw them
    pure virtual function void set_sink_rate(input int percent);
    pure virtual function void draw_sink_rates();

    // check the sinks once the jobs have drained
    virtual function void drained();
    endfunction

    // Give the job its block's slot, or with slot_mix percent another one, so that results of
    // several slots are in flight together.
    task present(input column_case_t c);
      c.slot = (cd_rand(100) < slot_mix) ? cd_rand(NUM_SLOTS) : slot_value[c.ctx];
      job.valid <= 1'b1;
      job.col   <= col_t'(c.col);
      job.slot  <= slot_t'(c.slot);
      job.ctx   <= ctx_t'(c.ctx);
      job.flags <= c.flags;
      for (int j = 0; j < 32; j++) job.syn[j] <= c.syn[j];
      in_flight[c.col] = c;
    endtask

    // erasure set and flag rule of the block in context ctx_value, whose jobs must have drained
    task set_block(input int mode, input int arg, input bit flags_en = 1'b1,
                   input int flag_limit = FLAG_LIMIT_DEFAULT);
      erase_list_t rows;
      int c;
      c = ctx_value;
      void'(cd_new_block(mode, arg));
      cd_set_flag_rule(int'(flags_en), flag_limit);
      for (int k = 0; k < 32; k++) rows[k] = row_t'(cd_erase_row(k));
      ctx.active[c] <= 1'b0;
      tick();
      slot_value[c] = cd_rand(NUM_SLOTS);
      ctx.eps[c] <= eps_t'(cd_eps());
      ctx.erase_row[c] <= rows;
      ctx.erase_map[c] <= block_erase_map();
      ctx.flags_en[c] <= flags_en;
      ctx.flag_limit[c] <= flag_limit_t'(flag_limit);
      ctx.slot[c] <= slot_t'(slot_value[c]);
      ctx.active[c] <= 1'b1;
      tick();
    endtask

    // Queue count columns of a new block in each context, the second context's block with its
    // own erasure set, and interleave the two streams at random.
    task queue_two_blocks(input int mode0, input int arg0, input int mode1, input int arg1,
                          input int count, input int kind = -1, input int flag_union = -1);
      column_case_t first_q[$];
      column_case_t merged_q[$];
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_value = c;
        set_block(c == 0 ? mode0 : mode1, c == 0 ? arg0 : arg1);
        if (flag_union >= 0) begin
          queue_flagged(count, kind, cd_eps() + flag_union, cd_rand(cd_eps() + 1), 1'b0);
        end else begin
          queue_columns(count, kind);
        end
        if (c == 0) begin
          first_q = send_q;
          send_q.delete();
        end
      end
      while (first_q.size() > 0 || send_q.size() > 0) begin
        if (send_q.size() == 0 || (first_q.size() > 0 && cd_rand(2) == 0)) begin
          merged_q.push_back(first_q.pop_front());
        end else begin
          merged_q.push_back(send_q.pop_front());
        end
      end
      send_q = merged_q;
      ctx_value = 0;
    endtask

    function void push(input column_case_t c, input bit mismatch);
      if (mismatch)
        fail($sformatf("reference decoder disagrees with the injected pattern, %s", case_text(c)));
      c.ctx = ctx_value;
      next_col = (next_col + 1) % NUM_COLS;
      if (c.ext_erased) ext_erased_count++;
      send_q.push_back(c);
    endfunction

    function void queue_columns(input int count, input int kind);
      bit mismatch;
      column_case_t c;
      for (int n = 0; n < count; n++) begin
        c = make_case(next_col, kind < 0 ? draw_kind() : kind, mismatch);
        push(c, mismatch);
      end
    endfunction

    // columns with flags: union_size rows in E and F together, erased_flags rows of E flagged too
    function void queue_flagged(input int count, input int kind, input int union_size,
                                input int erased_flags, input bit ext);
      bit mismatch;
      column_case_t c;
      for (int n = 0; n < count; n++) begin
        c = make_flag_case(next_col, kind < 0 ? draw_flag_kind() : kind, union_size, erased_flags,
                           ext, mismatch);
        push(c, mismatch);
      end
    endfunction

    task drain();
      int start;
      start = int'(cycle);
      while (send_q.size() > 0 || in_flight.size() > 0 || job.valid) begin
        tick();
        if (int'(cycle) - start > drain_limit) begin
          fail($sformatf("drain timeout, %0d columns outstanding", in_flight.size()));
          send_q.delete();
          in_flight.delete();
          break;
        end
      end
      repeat (drain_tail) tick();
      drained();
    endtask

    // flag rule cases, one block each
    task flag_cases();
      int eps;
      int limit;
      job_rate = 100;
      set_sink_rate(70);

      // union below, at and above the limit, with six erased rows
      set_block(BLOCK_COUNT, 6, 1'b1, 20);
      queue_flagged(12, -1, 12, 2, 1'b0);
      queue_flagged(12, -1, 20, 3, 1'b0);
      queue_flagged(12, -1, 21, 3, 1'b0);
      queue_flagged(6, -1, 60, 6, 1'b0);
      drain();
      report("flags below, at and above the limit");

      // flags inside E only
      set_block(BLOCK_COUNT, 12, 1'b1, 20);
      queue_flagged(12, -1, 12, 5, 1'b0);
      queue_flagged(6, -1, 12, 12, 1'b0);
      drain();
      report("flags inside E");

      // row 255 flagged, outside and inside E
      set_block(BLOCK_COUNT, 4, 1'b1, 30);
      queue_flagged(12, -1, 10, 0, 1'b1);
      queue_flagged(6, -1, 31, 1, 1'b1);
      queue_flagged(6, -1, 32, 1, 1'b1);
      drain();
      set_block(BLOCK_COUNT, 0, 1'b1, 30);
      queue_flagged(8, -1, 1, 0, 1'b1);
      drain();
      report("row 255 flagged");

      // limits 0 and 31
      set_block(BLOCK_COUNT, 0, 1'b1, 0);
      queue_flagged(6, -1, 0, 0, 1'b0);
      queue_flagged(6, -1, 1, 0, 1'b0);
      queue_flagged(6, -1, 5, 0, 1'b0);
      drain();
      set_block(BLOCK_COUNT, 3, 1'b1, 0);
      queue_flagged(6, -1, 3, 2, 1'b0);
      queue_flagged(6, -1, 8, 2, 1'b0);
      drain();
      set_block(BLOCK_COUNT, 10, 1'b1, 31);
      queue_flagged(8, -1, 31, 4, 1'b0);
      queue_flagged(8, -1, 32, 4, 1'b0);
      drain();
      report("limits 0 and 31");

      // flags with byte flags disabled
      set_block(BLOCK_COUNT, 8, 1'b0, 30);
      queue_flagged(12, -1, 14, 3, 1'b0);
      queue_flagged(6, -1, 14, 3, 1'b1);
      drain();
      report("byte flags disabled");

      // eps_c = 31, with erasure errors only, at capacity and beyond
      set_block(BLOCK_COUNT, 20, 1'b1, 31);
      queue_flagged(8, COL_ERASED, 31, 5, 1'b0);
      queue_flagged(8, COL_CAPACITY, 31, 5, 1'b0);
      queue_flagged(8, COL_BEYOND, 31, 5, 1'b0);
      queue_flagged(4, COL_FAR, 31, 5, 1'b0);
      drain();
      report("eps_c of 31");

      // four dead tracks, flags never fit
      set_block(BLOCK_TRACKS, 0, 1'b1, 31);
      queue_flagged(10, -1, 34, 3, 1'b0);
      queue_flagged(6, -1, 32, 8, 1'b0);
      drain();
      report("four dead tracks with flags");

      // random maps and rules
      for (int b = 0; b < 24; b++) begin
        eps   = cd_rand(4) == 0 ? cd_rand(33) : cd_rand(16);
        limit = cd_rand(4) == 0 ? 31 : cd_rand(32);
        set_block(BLOCK_COUNT, eps, cd_rand(5) != 0, limit);
        job_rate = 30 + cd_rand(71);
        draw_sink_rates();
        for (int n = 0; n < 20; n++) begin
          queue_flagged(1, -1, eps + cd_rand(limit + 4 > eps ? limit + 4 - eps : 4), cd_rand(eps + 1),
                        cd_rand(8) == 0);
        end
        drain();
      end
      report("random flag maps");
    endtask
  endclass

endpackage
