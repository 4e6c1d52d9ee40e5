// Reference model bindings through DPI

module tb;
  import sam_model_pkg::*;
  import sam_unit_pkg::*;

  // encode and check every codeword through the syndrome helpers
  task automatic test_encoder(input int block_no);
    byte unsigned row_bytes[175];
    byte unsigned col_bytes[256];
    byte unsigned row_syn[2];
    byte unsigned col_syn[32];
    int handle;
    int bad;
    handle = sm_block_new(block_no);
    check(handle >= 0 && sm_encode(handle) == 1, "encode");
    bad = 0;
    for (int row = 0; row < 256; row++) begin
      for (int col = 0; col < 175; col++) row_bytes[col] = 8'(sm_sent_byte(handle, row, col));
      sm_syndromes_row(row_bytes, row_syn);
      if (row_syn[0] != 0 || row_syn[1] != 0) bad++;
    end
    for (int col = 0; col < 175; col++) begin
      for (int row = 0; row < 256; row++) col_bytes[row] = 8'(sm_sent_byte(handle, row, col));
      sm_syndromes_col(col_bytes, col_syn);
      foreach (col_syn[j]) if (col_syn[j] != 0) bad++;
    end
    check(bad == 0, "codewords through DPI arrays");
    sm_block_free(handle);
  endtask

  // column decoder arrays: errors, erasures and the extension row
  task automatic test_column(input int trials);
    byte unsigned column[256];
    byte unsigned syn[32];
    byte unsigned erase_rows[32];
    byte unsigned err[256];
    byte unsigned lambda[33];
    byte unsigned omega[32];
    int bad;
    bad = 0;
    for (int trial = 0; trial < trials; trial++) begin
      int eps;
      int errors;
      int row;
      int length;
      bit used[256];
      eps = $urandom_range(0, 32);
      errors = $urandom_range(0, (32 - eps) / 2);
      foreach (column[r]) column[r] = 0;
      foreach (used[r]) used[r] = 0;
      foreach (erase_rows[k]) erase_rows[k] = 0;

      // ascending erasures with random fill
      for (int k = 0; k < eps; k++) begin
        do row = $urandom_range(0, 255); while (used[row]);
        used[row] = 1;
      end
      row = 0;
      for (int r = 0; r < 256; r++) begin
        if (used[r]) begin
          erase_rows[row] = 8'(r);
          column[r] = 8'($urandom);
          row++;
        end
      end
      for (int k = 0; k < errors; k++) begin
        bit [7:0] place;
        do place = 8'($urandom_range(0, 255)); while (used[place]);
        used[place] = 1;
        column[place] = 8'($urandom_range(1, 255));
      end
      sm_syndromes_col(column, syn);
      if (sm_col_decode(syn, eps, erase_rows, err) != 1) bad++;
      else foreach (column[r]) if ((column[r] ^ err[r]) != 0) bad++;
      length = sm_col_kes(syn, eps, erase_rows, lambda, omega);
      if (lambda[0] != 1 || length < eps || length > 32) bad++;
      for (int k = length; k < 32; k++) if (k >= 0 && omega[k] != 0) bad++;
    end
    check(bad == 0, "column decode through DPI arrays");
  endtask

  // erase maps, decode flags and the bit-map getters
  task automatic test_decode();
    bit [255:0] erase_map;
    bit [255:0] row_map;
    bit [174:0] col_map;
    int handle;
    int eps;
    int col;
    int value;
    handle = sm_block_new(40);
    void'(sm_ch_dead_track(handle, 3, 0));
    sm_ch_row_state(handle, 100, SM_ROW_MISSING);
    sm_ch_row_state(handle, 101, SM_ROW_MALFORMED);
    void'(sm_ch_bsc(handle, 1.0, -1, 0, 255));
    eps = sm_erase_rows(handle, 32'h8, erase_map);
    check(eps == 10 && erase_map[3] && erase_map[35] && erase_map[227] && erase_map[100] && erase_map[101] &&
          !erase_map[4] && sm_row_state(handle, 4) == SM_ROW_OK, "erase map bit order");
    void'(sm_decode(handle, erase_map, 350, 33, 0));
    check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0 && sm_eps(handle) == 10, "decode");
    check(sm_col_anchor_map(handle, col_map) == 175 && &col_map, "anchor map");
    check(sm_row_fail_map(handle, row_map) == 0 && row_map == '0, "row failing map");
    check(sm_col_fail_map(handle, col_map) == 0 && col_map == '0, "column failing map");
    void'(sm_row_exact_map(handle, row_map));
    check(!row_map[100] && !row_map[3] && int'(row_map[4]) == sm_row_exact(handle, 4), "row exact map");
    check(sm_out_user(handle, 1000) == sm_user_byte(handle, 1000), "user byte");

    // row solver outputs
    check(sm_row_solve(sm_gf_mul(5, sm_gf_exp(4)), sm_gf_mul(5, sm_gf_exp(8)), col, value) == 1 &&
          col == 170 && value == 5, "row solve outputs");
    sm_block_free(handle);
  endtask

  // dead-track detector through the row map
  task automatic test_detector();
    bit [255:0] row_map;
    row_map = '0;
    for (int row = 7; row < 256; row += 32) row_map[row] = 1;
    sm_dtd_reset(8, 0, 4);
    sm_dtd_close_missing(row_map);
    check(sm_dtd_mask() == 32'h80 && sm_dtd_seen(7) == 0, "detector through the row map");
  endtask

  initial begin
    unit_start("model");
    void'($urandom(seed));
    sm_init(seed);
    test_encoder(1);
    test_encoder(2);
    report("encoder");
    test_column(2000);
    report("column decoder");
    test_decode();
    report("block decode");
    test_detector();
    report("dead-track detector");
    unit_finish();
  end
endmodule
