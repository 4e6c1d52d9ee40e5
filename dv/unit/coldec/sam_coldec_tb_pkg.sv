// Column decoder test cases from the C reference

package sam_coldec_tb_pkg;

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

endpackage
