// Reference model self-test
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sam_model.h"

static int passed = 0;
static int failed = 0;

static void check(int condition, const char *name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL: %s\n", name);
  }
}

static int track_bits(int first, int count) {
  unsigned int mask = 0;
  int k;
  for (k = 0; k < count; k++) {
    mask |= 1U << ((first + 7 * k) % 32);
  }
  return (int)mask;
}

static int column_is_zero(const unsigned char *syn) {
  int j;
  for (j = 0; j < 32; j++) {
    if (syn[j] != 0) {
      return 0;
    }
  }
  return 1;
}

// Check the field and the row solvers against direct arithmetic.
static void test_field(void) {
  int a;
  int bad = 0;

  printf("selftest: field and row solvers\n");
  for (a = 1; a < 256; a++) {
    if (sm_gf_mul(a, sm_gf_inv(a)) != 1 || sm_gf_exp(sm_gf_log(a)) != a) {
      bad++;
    }
  }
  check(bad == 0, "field inverse and log");
  check(sm_gf_exp(8) == 0x1d && sm_gf_exp(255) == 1 && sm_gf_exp(-1) == sm_gf_inv(2), "field exp");

  for (a = 0; a < 2000; a++) {
    int col_a = rand() % 175;
    int col_b = (col_a + 1 + rand() % 174) % 175;
    int value_a = 1 + rand() % 255;
    int value_b = 1 + rand() % 255;
    int x_a = sm_gf_exp(174 - col_a);
    int x_b = sm_gf_exp(174 - col_b);
    int s1 = sm_gf_mul(value_a, x_a);
    int s2 = sm_gf_mul(value_a, sm_gf_mul(x_a, x_a));
    int col;
    int value;
    int got_a;
    int got_b;
    if (!sm_row_solve(s1, s2, &col, &value) || col != col_a || value != value_a) {
      bad++;
    }
    if (!sm_row_solve1(s1, s2, col_a, &value) || value != value_a) {
      bad++;
    }
    s1 ^= sm_gf_mul(value_b, x_b);
    s2 ^= sm_gf_mul(value_b, sm_gf_mul(x_b, x_b));
    sm_row_solve2(s1, s2, col_a, col_b, &got_a, &got_b);
    if (got_a != value_a || got_b != value_b) {
      bad++;
    }
  }
  check(bad == 0, "row solves");
  check(sm_weight_ok(0x81) && !sm_weight_ok(0x83) && sm_weight_ok(0), "two-bit filter");
}

// Encode blocks and check every codeword.
static void test_encoder(void) {
  int handle;
  int k;
  int row;
  int col;
  int bad = 0;

  printf("selftest: encoder\n");
  handle = sm_block_new(7);
  check(handle >= 0, "block handle");
  check(sm_encode(handle) == 1, "random block encodes to codewords");
  for (k = 0; k < 38752; k++) {
    sm_set_user(handle, k, k & 0xff);
  }
  check(sm_encode(handle) == 1, "counting block encodes to codewords");
  check(sm_user_byte(handle, 38751) == (38751 & 0xff), "user byte order");
  for (col = 0; col < 175; col++) {
    int extension = 0;
    for (row = 0; row < 255; row++) {
      extension ^= sm_sent_byte(handle, row, col);
    }
    bad += extension != sm_sent_byte(handle, 255, col);
  }
  check(bad == 0, "extension row");
  sm_block_free(handle);
}

// Random errors and erasures within and beyond the column capacity.
static void test_column_decoder(void) {
  unsigned char column[256];
  unsigned char truth[256];
  unsigned char syn[32];
  unsigned char err[256];
  unsigned char erase_rows[32];
  int trial;
  int bad_inside = 0;
  int bad_outside = 0;
  int outside_ok = 0;

  printf("selftest: column decoder\n");
  for (trial = 0; trial < 20000; trial++) {
    int eps = rand() % 33;
    int errors = (32 - eps) / 2;
    int beyond = trial % 4 == 3;
    int used[256];
    int count = 0;
    int k;
    int row;

    if (errors > 0) {
      errors = rand() % (errors + 1);
    }
    if (beyond) {
      errors = (32 - eps) / 2 + 1 + rand() % 4;
    }

    // a codeword: zero is enough since the decoder is linear
    memset(truth, 0, sizeof(truth));
    memset(column, 0, sizeof(column));
    memset(used, 0, sizeof(used));

    // erasures, ascending, row 255 included sometimes
    while (count < eps) {
      row = rand() % 4 == 0 ? 255 : rand() % 256;
      if (!used[row]) {
        used[row] = 1;
        count++;
      }
    }
    count = 0;
    for (row = 0; row < 256; row++) {
      if (used[row]) {
        erase_rows[count++] = (unsigned char)row;
        column[row] = (unsigned char)(rand() % 256);
      }
    }
    for (k = 0; k < errors; k++) {
      do {
        row = rand() % 8 == 0 ? 255 : rand() % 256;
      } while (used[row]);
      used[row] = 2;
      column[row] = (unsigned char)(1 + rand() % 255);
    }
    sm_syndromes_col(column, syn);
    if (!beyond) {
      if (!sm_col_decode(syn, eps, erase_rows, err)) {
        bad_inside++;
        continue;
      }
      for (row = 0; row < 256; row++) {
        if ((column[row] ^ err[row]) != truth[row]) {
          bad_inside++;
          break;
        }
      }
    } else if (sm_col_decode(syn, eps, erase_rows, err)) {
      // a success beyond capacity must still land on a codeword
      for (row = 0; row < 256; row++) {
        column[row] ^= err[row];
      }
      sm_syndromes_col(column, syn);
      outside_ok++;
      bad_outside += !column_is_zero(syn);
    }
  }
  printf("selftest: %d decodes beyond capacity reported success\n", outside_ok);
  check(bad_inside == 0, "column decode within 2v + eps <= 32");
  check(bad_outside == 0, "column decode success gives a codeword");

  // extension alone in error and alone erased
  memset(column, 0, sizeof(column));
  column[255] = 0x5a;
  sm_syndromes_col(column, syn);
  check(sm_col_decode(syn, 0, erase_rows, err) && err[255] == 0x5a, "extension error");
  erase_rows[0] = 255;
  check(sm_col_decode(syn, 1, erase_rows, err) && err[255] == 0x5a, "extension erasure");
  column[3] = 0x11;
  sm_syndromes_col(column, syn);
  check(sm_col_decode(syn, 0, erase_rows, err) && err[255] == 0x5a && err[3] == 0x11, "extension and row 3");
}

// Flip one bit in each of count distinct live rows.
static void plant_live_bits(int handle, int dead_mask, int count) {
  int used[256];
  int k;
  memset(used, 0, sizeof(used));
  for (k = 0; k < count; k++) {
    int row;
    do {
      row = rand() % 256;
    } while (used[row] || ((unsigned int)dead_mask >> (row % 32) & 1U));
    used[row] = 1;
    sm_ch_flip_bit(handle, row, rand() % 175, rand() % 8);
  }
}

static int decode_ok(int handle, int dead_mask) {
  sm_decode_mask(handle, dead_mask, 350, 33, 0);
  return sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0;
}

// Clean channel, light and heavy flips.
static void test_flips(void) {
  int handle;
  int k;
  int col;
  int anchored = 0;
  int exact = 0;
  int clean = 0;
  int highest = 0;

  printf("selftest: clean block and random flips\n");
  handle = sm_block_new(1);
  check(decode_ok(handle, 0), "clean block decodes");
  check(sm_h(handle) == 2 && sm_pp_rounds(handle) == 0 && !sm_cap_hit(handle), "clean block h 2");
  for (col = 0; col < 175; col++) {
    anchored += sm_col_anchor(handle, col);
  }
  for (k = 0; k < 256; k++) {
    exact += sm_row_exact(handle, k);
  }
  check(anchored == 175 && exact == 256, "clean block flags");
  sm_block_free(handle);

  for (k = 0; k < 20; k++) {
    handle = sm_block_new(100 + k);
    sm_ch_bsc(handle, k < 10 ? 1.0 : 6.0, -1, 0, 255);
    clean += decode_ok(handle, 0);
    if (sm_h(handle) > highest) {
      highest = sm_h(handle);
    }
    sm_block_free(handle);
  }
  printf("selftest: flips, %d of 20 blocks clean, highest h %d\n", clean, highest);
  check(clean == 20, "blocks at one and six flips per row");
}

// Dead tracks up to four with single-bit errors on live rows, then the throughput channel.
static void test_dead_tracks(void) {
  int tracks;
  int k;

  printf("selftest: dead tracks\n");
  for (tracks = 1; tracks <= 4; tracks++) {
    int clean = 0;
    int highest = 0;
    for (k = 0; k < 8; k++) {
      int mask = track_bits(k, tracks);
      int handle = sm_block_new(200 + 10 * tracks + k);
      int track;
      for (track = 0; track < 32; track++) {
        if ((unsigned int)mask >> track & 1U) {
          sm_ch_dead_track(handle, track, 0);
        }
      }
      plant_live_bits(handle, mask, 24);
      clean += decode_ok(handle, mask);
      if (sm_h(handle) > highest) {
        highest = sm_h(handle);
      }
      check(sm_eps(handle) == 8 * tracks && sm_four_track(handle) == (tracks == 4), "eps of dead tracks");
      sm_block_free(handle);
    }
    printf("selftest: %d dead tracks, %d of 8 clean, highest h %d\n", tracks, clean, highest);
    check(clean == 8 && highest <= 4, "dead tracks with single-bit live rows");
  }

  // the throughput channel: a live row with two byte errors is beyond the code at four dead tracks
  {
    int clean = 0;
    int wrong = 0;
    int highest = 0;
    for (k = 0; k < 32; k++) {
      int mask = track_bits(k, 4);
      int handle = sm_block_new(260 + k);
      int track;
      for (track = 0; track < 32; track++) {
        if ((unsigned int)mask >> track & 1U) {
          sm_ch_dead_track(handle, track, 0);
        }
      }
      sm_ch_bsc(handle, 0.125, ~mask, 0, 255);
      sm_decode_mask(handle, mask, 350, 33, 0);
      clean += sm_clean(handle) == 1;
      wrong += sm_clean(handle) == 1 && sm_bytes_wrong(handle) != 0;
      if (sm_h(handle) > highest) {
        highest = sm_h(handle);
      }
      sm_block_free(handle);
    }
    printf("selftest: four dead tracks and 1/8 flips, %d of 32 clean, %d clean with wrong bytes, highest h %d\n",
           clean, wrong, highest);
    check(highest <= 8, "four dead tracks converge early");
  }
}

// The smallest stalls at eps 0 and 24, and two by two at eps 32.
static void test_stalls(void) {
  int handle;
  int mask;
  int track;
  int cleared;
  int miscorrected;

  printf("selftest: stall patterns\n");
  handle = sm_block_new(300);
  check(sm_ch_stall(handle, 10, 100, 17, 0), "plant 2 x 17");
  check(decode_ok(handle, 0) && sm_pp_rounds(handle) >= 1, "2 x 17 at eps 0 cleared by the stall step");
  printf("selftest: 2 x 17, h %d pp %d\n", sm_h(handle), sm_pp_rounds(handle));
  sm_block_free(handle);

  handle = sm_block_new(301);
  sm_ch_stall(handle, 10, 100, 16, 0);
  check(decode_ok(handle, 0) && sm_pp_rounds(handle) == 0, "2 x 16 at eps 0 cleared by columns");
  sm_block_free(handle);

  mask = track_bits(3, 3);
  handle = sm_block_new(302);
  for (track = 0; track < 32; track++) {
    if ((unsigned int)mask >> track & 1U) {
      sm_ch_dead_track(handle, track, 0);
    }
  }
  check(sm_ch_stall(handle, 20, 21, 5, mask), "plant 2 x 5");

  // With 8 syndromes left, about one column in twenty miscorrects its 5 errors in the first pass, and the
  // block then fails with that column anchored.
  cleared = decode_ok(handle, mask) && sm_pp_rounds(handle) >= 1;
  miscorrected = !cleared && sm_col_anchor(handle, 20) + sm_col_anchor(handle, 21) == 1;
  check(cleared || miscorrected, "2 x 5 at eps 24 cleared by the stall step");
  printf("selftest: 2 x 5 at eps 24, h %d pp %d, %s\n", sm_h(handle), sm_pp_rounds(handle),
         cleared ? "cleared" : "one column miscorrected by the first pass");
  sm_block_free(handle);

  mask = track_bits(5, 4);
  handle = sm_block_new(303);
  for (track = 0; track < 32; track++) {
    if ((unsigned int)mask >> track & 1U) {
      sm_ch_dead_track(handle, track, 0);
    }
  }
  sm_ch_stall(handle, 40, 41, 2, mask);
  sm_decode_mask(handle, mask, 350, 33, 0);
  printf("selftest: 2 x 2 at eps 32, h %d pp %d clean %d wrong bytes %d\n", sm_h(handle), sm_pp_rounds(handle),
         sm_clean(handle), sm_bytes_wrong(handle));
  check(sm_bytes_wrong(handle) > 0 && !sm_cap_hit(handle), "2 x 2 at eps 32 is beyond the code");
  sm_block_free(handle);
}

// One failing column whose single errors the filter rejects, and a stall after convergence on a column pass.
static void test_stall_cases(void) {
  int handle;
  int rows[256];
  int k;

  printf("selftest: one-column stall and convergence on a column pass\n");
  handle = sm_block_new(310);
  for (k = 0; k < 20; k++) {
    sm_ch_add_error(handle, 3 + 11 * k, 60, 0x07 << (k % 6));
  }
  check(decode_ok(handle, 0) && sm_pp_rounds(handle) == 1 && sm_h(handle) == 3, "one-column stall");
  sm_block_free(handle);

  // one row of column 10 is fixed by the row pass at h 2, so the column pass at h 3 converges
  handle = sm_block_new(311);
  for (k = 0; k < 17; k++) {
    rows[k] = 5 + 13 * k;
    sm_ch_add_error(handle, rows[k], 10, 0x31 + k);
    sm_ch_add_error(handle, rows[k], 120, 0x52 + k);
  }
  sm_ch_add_error(handle, 250, 10, 0x04);
  check(decode_ok(handle, 0) && sm_pp_rounds(handle) == 1 && sm_h(handle) == 4, "stall after a column pass");
  printf("selftest: stall after a column pass, h %d pp %d\n", sm_h(handle), sm_pp_rounds(handle));
  sm_block_free(handle);
}

// Cap and early end around a pending vote.
static void test_cap_and_early_end(void) {
  int handle = sm_block_new(320);
  int copy;

  printf("selftest: cap and early end with a pending vote\n");
  sm_ch_miscorrect(handle, 44, 0, 0, 0);
  sm_ch_bsc(handle, 0.05, -1, 0, 255);
  copy = sm_block_copy(handle);
  sm_decode_mask(copy, 0, 2, 33, 0);
  check(sm_h(copy) == 2 && sm_cap_hit(copy) == 1 && sm_pp_rounds(copy) == 0 && sm_clean(copy) == 0, "cap 2");
  check(sm_col_anchor(copy, 44) == 1 && sm_col_fail(copy, 44) == 0, "cap 2 keeps the anchor");
  sm_decode_mask(copy, 0, 3, 33, 0);
  check(sm_h(copy) == 3 && sm_cap_hit(copy) == 1 && sm_pp_rounds(copy) == 1 && sm_clean(copy) == 1, "cap 3");
  sm_decode_mask(copy, 0, 350, 33, 2);
  check(sm_h(copy) == 2 && sm_early_end(copy) == 1 && sm_pp_rounds(copy) == 0, "early end after a row pass");
  sm_decode_mask(copy, 0, 350, 33, 1);
  check(sm_h(copy) == 1 && sm_early_end(copy) == 1 && sm_row_fail(copy, sm_ch_miscorrect_row(copy, 0)) == 1,
        "early end after a column pass");
  sm_decode_mask(copy, 0, 350, 0, 0);
  check(sm_clean(copy) == 1 && sm_pp_rounds(copy) == 1, "vote threshold 0 acts as 1");
  sm_block_free(copy);
  sm_block_free(handle);
}

// A column miscorrection of weight 33 judged by the vote.
static void test_miscorrection(void) {
  int variant;

  printf("selftest: planted miscorrection\n");
  for (variant = 0; variant < 6; variant++) {
    int held = variant % 3 == 0 ? 0 : (variant % 3 == 1 ? 8 : 16);
    int with_ext = variant >= 3;
    int handle = sm_block_new(400 + variant);
    int col = 17 * variant + 5;
    int rows_ok = 1;
    int k;

    check(sm_ch_miscorrect(handle, col, 0, held, with_ext), "plant miscorrection");
    for (k = 0; k < 33; k++) {
      int row = sm_ch_miscorrect_row(handle, k);
      rows_ok &= row >= 0 && (k == 0 || row > sm_ch_miscorrect_row(handle, k - 1));
    }
    rows_ok &= (sm_ch_miscorrect_row(handle, 32) == 255) == with_ext;
    check(rows_ok, "miscorrection rows");
    check(decode_ok(handle, 0) && sm_pp_rounds(handle) == 1, "miscorrection judged by 33 votes");
    printf("selftest: miscorrection held %d ext %d, h %d pp %d\n", held, with_ext, sm_h(handle),
           sm_pp_rounds(handle));
    sm_block_free(handle);

    // a threshold of 34 leaves it in place
    handle = sm_block_new(400 + variant);
    sm_ch_miscorrect(handle, col, 0, held, with_ext);
    sm_decode_mask(handle, 0, 350, 34, 0);
    check(sm_clean(handle) == 0 && sm_pp_rounds(handle) == 0, "threshold 34 keeps the miscorrection");
    sm_block_free(handle);
  }
}

// Errors and erasures on the extension row.
static void test_extension(void) {
  int handle;
  int mask;
  int track;

  printf("selftest: extension row\n");
  handle = sm_block_new(500);
  sm_ch_ext(handle, 0x24);
  check(decode_ok(handle, 0), "extension row error in every column");
  sm_block_free(handle);

  handle = sm_block_new(501);
  sm_ch_row_state(handle, 255, 1);
  sm_ch_bsc(handle, 1.0, -1, 0, 254);
  check(decode_ok(handle, 0) && sm_eps(handle) == 1, "missing extension row");
  sm_block_free(handle);

  mask = track_bits(31, 4);
  handle = sm_block_new(502);
  for (track = 0; track < 32; track++) {
    if ((unsigned int)mask >> track & 1U) {
      sm_ch_dead_track(handle, track, 0);
    }
  }
  check(decode_ok(handle, mask), "dead track 31 with three others");
  sm_block_free(handle);

  handle = sm_block_new(503);
  sm_ch_add_error(handle, 255, 3, 0x80);
  sm_ch_add_error(handle, 12, 3, 0x33);
  mask = track_bits(2, 3);
  for (track = 0; track < 32; track++) {
    if ((unsigned int)mask >> track & 1U) {
      sm_ch_dead_track(handle, track, 0);
    }
  }
  check(decode_ok(handle, mask), "extension error with erasures");
  sm_block_free(handle);
}

// Limits: eps above 32, more than four dead tracks, cap and early end.
static void test_limits(void) {
  int handle;
  int copy;
  int row;
  int h;

  printf("selftest: limits\n");
  handle = sm_block_new(600);
  for (row = 0; row < 33; row++) {
    sm_ch_row_state(handle, 7 * row, row % 2 ? 1 : 2);
  }
  sm_decode_mask(handle, 0, 350, 33, 0);
  check(sm_undecoded(handle) == 1 && sm_h(handle) == 0 && sm_eps(handle) == 33, "eps 33 is not decoded");
  check(sm_row_exact(handle, 0) == 0 && sm_row_exact(handle, 1) == 1, "missing row not exact");
  sm_block_free(handle);

  handle = sm_block_new(601);
  sm_ch_bsc(handle, 1.0, -1, 0, 255);
  sm_decode_mask(handle, 0x1f, 350, 33, 0);
  check(sm_erase_off(handle) == 1 && sm_eps(handle) == 0 && sm_clean(handle) == 1, "five dead tracks");
  sm_block_free(handle);

  // heavy flips need several passes
  handle = sm_block_new(602);
  sm_ch_bsc(handle, 10.0, -1, 0, 255);
  h = sm_decode_mask(handle, 0, 350, 33, 0);
  printf("selftest: ten flips per row, h %d clean %d\n", h, sm_clean(handle));
  copy = sm_block_copy(handle);
  sm_decode_mask(copy, 0, 2, 33, 0);
  check(h <= 2 || (sm_h(copy) == 2 && sm_cap_hit(copy) == 1), "cap of 2");
  sm_decode_mask(copy, 0, 350, 33, 1);
  check(sm_h(copy) == 1 && sm_early_end(copy) == 1 && sm_cap_hit(copy) == 0, "early end at h 1");
  sm_decode_mask(copy, 0, 350, 33, 0);
  check(sm_h(copy) == h && sm_bytes_changed(copy) == sm_bytes_changed(handle), "decode repeats");
  sm_block_free(copy);
  sm_block_free(handle);
}

// Four dead tracks and a live row with two errors never reach a 33-vote.
static void test_four_track_rule(void) {
  int k;
  int judged = 0;

  printf("selftest: four-track rule\n");
  for (k = 0; k < 16; k++) {
    int mask = track_bits(k, 4);
    int handle = sm_block_new(700 + k);
    int track;
    int live = 0;
    for (track = 0; track < 32; track++) {
      if ((unsigned int)mask >> track & 1U) {
        sm_ch_dead_track(handle, track, 0);
      } else if (live == 0) {
        live = track + 32 * (k % 7);
      }
    }
    sm_ch_add_error(handle, live, 30, 1 + k);
    sm_ch_add_error(handle, live, 90, 0x40);
    sm_decode_mask(handle, mask, 350, 33, 0);
    judged += sm_pp_rounds(handle) > 0 && sm_clean(handle) == 1 && sm_bytes_wrong(handle) > 0;
    check(!sm_cap_hit(handle) && sm_h(handle) <= 6, "four-track block ends early");
    sm_block_free(handle);
  }
  check(judged == 0, "no clean block with wrong bytes after a vote");
}

// Window, thresholds and block-close accounting of the dead-track detector.
static void test_detector(void) {
  unsigned int rows[8];
  int k;
  int window;
  int false_dead = 0;
  int detected = 1;

  printf("selftest: dead-track detector\n");
  sm_dtd_reset(32, 0, 4);
  for (k = 0; k < 31; k++) {
    sm_dtd_row(3, 0);
  }
  check(sm_dtd_mask() == 0 && sm_dtd_seen(3) == 31, "dead only at the window end");
  sm_dtd_row(3, 0);
  check(sm_dtd_mask() == 8, "dead after a window of non-exact rows");
  for (k = 0; k < 32; k++) {
    sm_dtd_row(3, k < 3);
  }
  check(sm_dtd_mask() == 8, "three exact rows keep it dead");
  for (k = 0; k < 32; k++) {
    sm_dtd_row(3, k < 4);
  }
  check(sm_dtd_mask() == 0, "four exact rows make it live");
  for (k = 0; k < 32; k++) {
    sm_dtd_row(3, 0);
  }
  for (k = 0; k < 5; k++) {
    sm_dtd_row(3, 1);
  }
  sm_dtd_config(8, 0, 4);
  check(sm_dtd_mask() == 8 && sm_dtd_seen(3) == 0, "new settings keep the state");
  for (k = 0; k < 8; k++) {
    sm_dtd_row(3, k < 4);
  }
  check(sm_dtd_mask() == 0, "window of 8");

  memset(rows, 0, sizeof(rows));
  for (k = 0; k < 256; k += 32) {
    rows[k / 32] |= 1U << 5;
  }
  sm_dtd_reset(16, 0, 4);
  sm_dtd_close_missing(rows);
  sm_dtd_close_missing(rows);
  check(sm_dtd_mask() == 1 << 5, "missing rows count at block close");

  // live tracks at one flip per row, random tracks detected within 64 of their rows unless a random row
  // happens to be exact (2^-16 per row)
  sm_dtd_reset(32, 0, 4);
  for (k = 0; k < 6; k++) {
    int dying = (5 + 11 * k) % 32;
    int row_first = 37 * k % 256;
    int dead_rows = 0;
    int random_exact = 0;
    int found = 0;
    for (window = 0; window < 20; window++) {
      int handle = sm_block_new(800 + 20 * k + window);
      int row;
      sm_ch_bsc(handle, 1.0, -1, 0, 255);
      if (window < 12) {
        sm_ch_dead_track(handle, dying, window == 0 ? row_first : 0);
      }
      for (row = 0; row < 256; row++) {
        int exact = sm_rx_row_syn(handle, row, 1) == 0 && sm_rx_row_syn(handle, row, 2) == 0;
        sm_dtd_row(row % 32, exact);
        if (window < 12 && row % 32 == dying && row >= (window == 0 ? row_first : 0) && !found) {
          dead_rows++;
          random_exact += exact;
          found = (sm_dtd_mask() >> dying & 1) != 0;
        }
        false_dead += (sm_dtd_mask() & ~(1 << dying)) != 0;
      }
      sm_block_free(handle);
    }
    printf("selftest: track %d declared dead after %d of its rows, live again %d\n", dying, dead_rows,
           (sm_dtd_mask() >> dying & 1) == 0);
    detected &= found && (dead_rows <= 64 || random_exact > 0) && sm_dtd_mask() == 0;
  }
  check(false_dead == 0, "no live track declared dead");
  check(detected, "random tracks declared dead within 64 rows and live again");
}

// Bytes corrected by row solves and by column decodes.
static void test_corrections(void) {
  int handle;
  int rows = 0;
  int k;

  printf("selftest: correction counts\n");
  handle = sm_block_new(700);
  check(decode_ok(handle, 0) && sm_row_corrections(handle) == 0 && sm_col_corrections(handle) == 0,
        "clean block corrects nothing");
  sm_block_free(handle);

  // one column of single-bit errors is fixed by the first column pass alone
  handle = sm_block_new(701);
  for (k = 0; k < 12; k++) {
    sm_ch_flip_bit(handle, 20 * k + 3, 40, k % 8);
    rows++;
  }
  check(decode_ok(handle, 0) && sm_col_corrections(handle) == rows && sm_row_corrections(handle) == 0,
        "one failing column counts its bytes as column corrections");
  sm_block_free(handle);

  // the stall step corrects by rows
  handle = sm_block_new(702);
  sm_ch_stall(handle, 10, 100, 17, 0);
  check(decode_ok(handle, 0) && sm_row_corrections(handle) >= 34 &&
            sm_row_corrections(handle) + sm_col_corrections(handle) >= sm_bytes_changed(handle),
        "2 x 17 stall counts row corrections");
  printf("selftest: 2 x 17, %d row and %d column corrections, %d bytes changed\n", sm_row_corrections(handle),
         sm_col_corrections(handle), sm_bytes_changed(handle));

  // an early end counts only the passes run
  sm_decode_mask(handle, 0, 350, 33, 1);
  check(sm_row_corrections(handle) == 0 && sm_col_corrections(handle) == sm_bytes_changed(handle),
        "early end at h 1 counts the first column pass only");
  sm_block_free(handle);
}

// Stage exact copies of rows and re-decode the failed block.
static int five_track_rows(int *rows) {
  static const int tracks[5] = {2, 9, 13, 20, 27};
  int count = 0;
  int t;
  int k;
  for (t = 0; t < 5; t++) {
    for (k = 0; k < 8; k++) {
      rows[count++] = tracks[t] + 32 * k;
    }
  }
  return count;
}

static void stage_sent(int handle, int row) {
  unsigned char bytes[175];
  int col;
  for (col = 0; col < 175; col++) {
    bytes[col] = (unsigned char)sm_sent_byte(handle, row, col);
  }
  sm_stage_row(handle, row, bytes);
}

static void test_redecode(void) {
  unsigned char bytes[175];
  unsigned int map[8];
  int rows[40];
  int count = five_track_rows(rows);
  int handle;
  int copy;
  int anchored_before;
  int exact;
  int same;
  int k;
  int col;

  printf("selftest: rewritten rows and re-decode\n");

  // 40 rows of five tracks written over a defect
  handle = sm_block_new(900);
  for (k = 0; k < count; k++) {
    for (col = 0; col < 175; col++) {
      sm_set_byte(handle, rows[k], col, rand() & 0xff);
    }
  }
  sm_decode_mask(handle, 0, 350, 33, 0);
  check(sm_clean(handle) == 0 && sm_redecoded(handle) == 0, "40 bad rows fail the first decode");
  check(sm_redecode(handle, 0, 350, 33, 0) == -1 && sm_replaced(handle) == 0, "no staged row, no re-decode");
  for (col = 0; col < 175; col++) {
    bytes[col] = (unsigned char)sm_sent_byte(handle, rows[0], col);
  }
  bytes[7] ^= 1;
  check(sm_stage_row(handle, rows[0], bytes) == 0 && sm_staged(handle, rows[0]) == 0, "inexact copy not staged");
  for (k = 0; k < count; k++) {
    stage_sent(handle, rows[k]);
  }
  stage_sent(handle, 0);
  check(sm_staged(handle, rows[5]) == 1, "exact copy staged");
  for (col = 0; col < 175; col++) {
    bytes[col] = (unsigned char)sm_sent_byte(handle, rows[1], col);
  }
  check(sm_stage_row(handle, rows[1], bytes) == 0, "second copy not staged");
  sm_redecode(handle, 0, 350, 33, 0);
  exact = sm_row_exact_map(handle, map);
  check(sm_redecoded(handle) == 1 && sm_replaced(handle) == 40 && sm_replaced_row(handle, 0) == 0,
        "rows exact at arrival keep their copy");
  check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0 && sm_h(handle) == 2 && exact == 256,
        "re-decode with the rewritten rows is clean");
  sm_block_free(handle);

  // missing rows, eps 40 left undecoded, half of them rewritten
  handle = sm_block_new(901);
  for (k = 0; k < count; k++) {
    sm_ch_row_state(handle, rows[k], k % 2 ? SM_ROW_MALFORMED : SM_ROW_MISSING);
  }
  sm_decode_mask(handle, 0, 350, 33, 0);
  check(sm_undecoded(handle) == 1 && sm_eps(handle) == 40, "40 missing rows undecoded");
  for (k = 0; k < count; k += 2) {
    stage_sent(handle, rows[k]);
  }
  sm_redecode(handle, 0, 350, 33, 0);
  check(sm_replaced(handle) == 20 && sm_eps(handle) == 20 && sm_missing_count(handle) == 20,
        "replaced rows leave the missing set");
  check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0, "20 missing rows filled by columns");
  sm_block_free(handle);

  // 40 rows fixed by rows in one column first, the bad rows elsewhere, 30 of them rewritten
  handle = sm_block_new(902);
  for (k = 0; k < count; k++) {
    for (col = 0; col < 175; col++) {
      if (col != 60) {
        sm_set_byte(handle, rows[k], col, rand() & 0xff);
      }
    }
  }
  for (k = 0; k < 40; k++) {
    sm_ch_flip_bit(handle, 6 * k + 1, 60, k % 8);
  }
  sm_decode_mask(handle, 0, 350, 33, 0);
  anchored_before = sm_col_anchor(handle, 60);
  printf("selftest: first decode clean %d h %d, column 60 anchored %d, %d row corrections\n", sm_clean(handle),
         sm_h(handle), anchored_before, sm_row_corrections(handle));
  check(sm_clean(handle) == 0 && sm_row_corrections(handle) >= 40, "first decode corrects rows and fails");
  for (k = 0; k < 30; k++) {
    stage_sent(handle, rows[k]);
  }
  copy = sm_block_copy(handle);
  sm_redecode(handle, 0, 350, 33, 0);
  check(sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0 && sm_replaced(handle) == 30,
        "re-decode clears the rows left over by columns");

  // the re-decode equals a first decode of the same content
  for (k = 0; k < 256; k++) {
    for (col = 0; col < 175; col++) {
      sm_set_byte(copy, k, col, sm_staged(copy, k) ? sm_sent_byte(copy, k, col) : sm_out_byte(copy, k, col));
    }
  }
  sm_decode_mask(copy, 0, 350, 33, 0);
  same = sm_h(copy) == sm_h(handle) && sm_pp_rounds(copy) == sm_pp_rounds(handle) &&
         sm_row_corrections(copy) == sm_row_corrections(handle) &&
         sm_col_corrections(copy) == sm_col_corrections(handle) && sm_clean(copy) == sm_clean(handle);
  for (col = 0; col < 175; col++) {
    same &= sm_col_anchor(copy, col) == sm_col_anchor(handle, col);
  }
  check(same, "re-decode is a fresh decode of its content");
  sm_block_free(copy);
  sm_block_free(handle);
}

// Wrong bytes of weight three on rows first, first + step, ..., flagged when asked.
static void plant_column(int handle, int col, int count, int first, int step, int flagged) {
  int k;
  for (k = 0; k < count; k++) {
    int row = first + step * k;
    sm_ch_add_error(handle, row, col, 0x07 << (k % 6));
    sm_ch_flag(handle, row, col, flagged);
  }
}

static int decode_limit(int handle, int dead_mask, int limit) {
  sm_flag_limit(handle, limit);
  sm_decode_mask(handle, dead_mask, 350, 33, 0);
  return sm_clean(handle) == 1 && sm_bytes_wrong(handle) == 0;
}

static int wrong_in_column(int handle, int col) {
  int count = 0;
  int row;
  for (row = 0; row < 256; row++) {
    count += sm_get_byte(handle, row, col) != sm_sent_byte(handle, row, col);
  }
  return count;
}

// Per-column erasures from byte flags, the limit, and the two counts.
static void test_byte_flags(void) {
  unsigned char bytes[175];
  unsigned int flags[6];
  int dead3 = track_bits(1, 3);
  int handle;
  int copy;
  int k;
  int row;
  int col;
  int lowest;
  int highest;
  int clean;

  printf("selftest: byte flags\n");

  // 20 flagged errors in each of three columns, beyond the stall step: within the limit, at it, above it
  // and with flags off
  handle = sm_block_new(950);
  for (k = 0; k < 3; k++) {
    plant_column(handle, 10 + 70 * k, 20, 3 + k, 11, 1);
  }
  copy = sm_block_copy(handle);
  check(decode_limit(copy, 0, 30) && sm_h(copy) == 2 && sm_col_corrections(copy) == 60, "60 flagged errors corrected");
  check(sm_flags_enabled(copy) == 1 && sm_flagged_count(copy) == 60 && sm_dropped_count(copy) == 0 &&
            sm_flag_case(copy, SM_FLAG_BELOW) == 3 && sm_flag_case(copy, SM_FLAG_ABOVE) == 0,
        "flagged columns below the limit");
  check(decode_limit(copy, 0, 20) && sm_flag_case(copy, SM_FLAG_AT) == 3, "flagged columns at the limit");
  check(!decode_limit(copy, 0, 19) && sm_col_fail(copy, 10) == 1 && sm_dropped_count(copy) == 3 &&
            sm_flag_case(copy, SM_FLAG_ABOVE) == 3,
        "flagged columns above the limit dropped and failed");
  check(!decode_limit(copy, 0, 0) && sm_flags_enabled(copy) == 0 && sm_dropped_count(copy) == 0 &&
            sm_flagged_count(copy) == 60,
        "limit 0 disables flags and keeps the flagged-byte count");
  check(decode_limit(copy, 0, 40) && sm_flag_case(copy, SM_FLAG_BELOW) == 3, "limit above 31 acts as 31");
  check(!decode_limit(copy, track_bits(0, 5), 30) && sm_erase_off(copy) == 1 && sm_flags_enabled(copy) == 0 &&
            sm_dropped_count(copy) == 0,
        "ERASE_OFF disables flags");
  sm_block_free(copy);
  sm_block_free(handle);

  // flags on good bytes only, so no column reaches the solver
  handle = sm_block_new(951);
  for (row = 0; row < 25; row++) {
    sm_ch_flag(handle, 9 * row, 20, 1);
  }
  check(decode_limit(handle, 0, 10) && sm_h(handle) == 2 && sm_dropped_count(handle) == 0 &&
            sm_flag_case(handle, SM_FLAG_ABOVE) == 0 && sm_flagged_count(handle) == 25,
        "flagged column with zero syndromes is not decoded");
  sm_block_free(handle);

  // dropped in two passes: the row pass fixes five single-bit rows, the rest fits E alone
  handle = sm_block_new(952);
  plant_column(handle, 40, 15, 2, 13, 1);
  for (k = 0; k < 5; k++) {
    sm_ch_flip_bit(handle, 7 + 13 * k, 40, k);
    sm_ch_flag(handle, 7 + 13 * k, 40, 1);
  }
  check(decode_limit(handle, 0, 19) && sm_dropped_count(handle) == 1 && sm_flag_case(handle, SM_FLAG_ABOVE) == 2 &&
            sm_row_corrections(handle) == 5,
        "column dropped in two passes counts once");
  sm_block_free(handle);

  // flags inside E only, then inside and outside E together
  handle = sm_block_new(953);
  for (row = 3; row < 256; row += 32) {
    for (col = 0; col < 175; col++) {
      sm_set_byte(handle, row, col, rand() & 0xff);
      sm_ch_flag(handle, row, col, 1);
    }
  }
  copy = sm_block_copy(handle);
  check(decode_limit(copy, 1 << 3, 30) && sm_flag_case(copy, SM_FLAG_INSIDE) > 0 && sm_dropped_count(copy) == 0 &&
            sm_flag_case(copy, SM_FLAG_BELOW) == 0 && sm_flagged_count(copy) == 8 * 175,
        "flags inside E change nothing");
  plant_column(copy, 100, 20, 1, 12, 1);
  check(decode_limit(copy, 1 << 3, 30) && sm_flag_case(copy, SM_FLAG_BELOW) == 1, "flags inside and outside E");
  decode_limit(copy, 1 << 3, 27);
  check(sm_dropped_count(copy) == 1 && sm_flag_case(copy, SM_FLAG_ABOVE) >= 1, "E and flags over the limit drop");
  sm_block_free(copy);
  sm_block_free(handle);

  // limit 31, three dead tracks and a fourth track flagged on every byte, two of its rows wrong, and a
  // live row with two errors: E and the flags make 32, so every column is decoded with E alone
  handle = sm_block_new(955);
  for (k = 0; k < 3; k++) {
    sm_ch_dead_track(handle, (1 + 7 * k) % 32, 0);
  }
  for (row = 30; row < 256; row += 32) {
    for (col = 0; col < 175; col++) {
      if (row == 62 || row == 190) {
        sm_set_byte(handle, row, col, sm_sent_byte(handle, row, col) ^ 0x5c);
      }
      sm_ch_flag(handle, row, col, 1);
    }
  }
  sm_ch_add_error(handle, 100, 17, 0x0e);
  sm_ch_add_error(handle, 100, 140, 0xe0);
  clean = decode_limit(handle, dead3, 31);
  printf("selftest: limit 31 block clean %d, %d columns dropped, h %d, pp %d, %d wrong bytes\n", sm_clean(handle),
         sm_dropped_count(handle), sm_h(handle), sm_pp_rounds(handle), sm_bytes_wrong(handle));
  check(clean && sm_dropped_count(handle) == 175 && sm_pp_rounds(handle) == 0, "limit 31 keeps a check per column");
  sm_block_free(handle);

  // flagged extension row
  handle = sm_block_new(956);
  for (col = 0; col < 175; col++) {
    sm_ch_add_error(handle, 255, col, 0x33);
    sm_ch_flag(handle, 255, col, 1);
  }
  plant_column(handle, 70, 17, 0, 14, 1);
  check(decode_limit(handle, 0, 30) && sm_flag_case(handle, SM_FLAG_EXT) == 175 &&
            sm_flag_case(handle, SM_FLAG_BELOW) == 175,
        "flagged extension row erased in every column");
  sm_block_free(handle);

  // re-decode: the staged copy's flags replace those of the row, and the limit is taken again
  handle = sm_block_new(957);
  for (row = 0; row < 256; row++) {
    for (col = 0; col < 175 && row % 32 >= 5 && row % 32 <= 7; col++) {
      sm_set_byte(handle, row, col, rand() & 0xff);
    }
  }
  sm_ch_flag(handle, 37, 3, 1);
  plant_column(handle, 90, 20, 8, 12, 1);
  check(!decode_limit(handle, 0, 30) && sm_flagged_count(handle) == 21, "first decode fails with flags");
  for (row = 5; row < 256; row += 32) {
    for (col = 0; col < 175; col++) {
      bytes[col] = (unsigned char)sm_sent_byte(handle, row, col);
    }
    memset(flags, 0, sizeof(flags));
    flags[0] = 0x3;
    sm_stage_row_flagged(handle, row, bytes, flags);
  }
  sm_flag_limit(handle, 0);
  sm_redecode(handle, 0, 350, 33, 0);
  check(sm_replaced(handle) == 8 && sm_flagged_count(handle) == 21 - 1 + 16 && sm_flags_enabled(handle) == 0,
        "re-decode counts the staged flags at its own limit");
  sm_block_free(handle);

  // spread bursts of the benefit channel
  lowest = 256;
  highest = 0;
  clean = 0;
  for (k = 0; k < 4; k++) {
    handle = sm_block_new(960 + k);
    check(sm_ch_flag_spread(handle, 17, 30, 1, 1, 30, 0) > 0, "spread bursts planted");
    for (col = 0; col < 175; col++) {
      int wrong = wrong_in_column(handle, col);
      lowest = wrong < lowest ? wrong : lowest;
      highest = wrong > highest ? wrong : highest;
    }
    copy = sm_block_copy(handle);
    clean += decode_limit(handle, 0, 30) && sm_dropped_count(handle) == 0 && sm_h(handle) == 2;
    clean += 10 * decode_limit(copy, 0, 0);
    sm_block_free(copy);
    sm_block_free(handle);
  }
  printf("selftest: spread bursts, %d to %d wrong bytes per column\n", lowest, highest);
  check(lowest >= 17 && highest <= 30, "spread bursts hit every column 17 to 30 times");
  check(clean == 4, "spread bursts clean with flags and failed without");
}

// Held syndromes of a decoded block against its content.
static void test_syn_compare(void) {
  static unsigned char content[256 * 175];
  static unsigned char col_syn[175 * 32];
  static unsigned char row_syn[512];
  int handle;
  int row;
  int col;
  int j;
  int first_col;
  int first_row;
  int nonzero;

  printf("selftest: syndrome comparison\n");
  handle = sm_block_new(910);
  sm_ch_bsc(handle, 1.0, -1, 0, 255);
  sm_decode_mask(handle, 0, 2, 33, 0);
  for (row = 0; row < 256; row++) {
    for (col = 0; col < 175; col++) {
      content[row * 175 + col] = (unsigned char)sm_out_byte(handle, row, col);
    }
    row_syn[2 * row] = (unsigned char)sm_out_row_syn(handle, row, 1);
    row_syn[2 * row + 1] = (unsigned char)sm_out_row_syn(handle, row, 2);
  }
  for (col = 0; col < 175; col++) {
    for (j = 0; j < 32; j++) {
      col_syn[col * 32 + j] = (unsigned char)sm_out_col_syn(handle, col, j);
    }
  }
  check(sm_syn_compare(content, col_syn, row_syn, &first_col, &first_row, &nonzero) == 0,
        "decoded content matches its held syndromes");
  content[17 * 175 + 99] ^= 0x40;
  check(sm_syn_compare(content, col_syn, row_syn, &first_col, &first_row, &nonzero) == 2 && first_col == 99 &&
            first_row == 17,
        "one changed byte shows in its row and column");
  sm_block_free(handle);
}

static int mask_of(const int *tracks, int count) {
  unsigned int mask = 0;
  int k;
  for (k = 0; k < count; k++) {
    mask |= 1U << tracks[k];
  }
  return (int)mask;
}

static void kill_tracks(int handle, int mask) {
  int t;
  for (t = 0; t < 32; t++) {
    if ((mask >> t) & 1) {
      sm_ch_dead_track(handle, t, 0);
    }
  }
}

// The rank rule of combining two reads, row by row, then the benefit case of five dead tracks in
// each read with two of them dead in both.
static void test_combine(void) {
  static const int dead_first[5] = {0, 5, 10, 15, 20};
  static const int dead_second[5] = {0, 5, 25, 26, 27};
  unsigned int flags[6];
  unsigned char bytes[175];
  int first_mask = mask_of(dead_first, 5);
  int second_mask = mask_of(dead_second, 5);
  int first;
  int second;
  int taken;
  int wrong_alone;
  int clean;
  int rounds;
  int row;
  int col;
  int k;

  printf("selftest: combining two reads\n");

  // rank of each kind of copy in one decoded read
  first = sm_block_new(950);
  kill_tracks(first, 1 << 7);
  sm_ch_row_state(first, 1, SM_ROW_MISSING);
  sm_ch_row_state(first, 2, SM_ROW_MALFORMED);
  sm_ch_flip_bit(first, 3, 40, 2);
  sm_ch_add_error(first, 4, 10, 0x5b);
  sm_ch_add_error(first, 4, 90, 0x21);
  sm_ch_add_error(first, 4, 150, 0x77);
  sm_decode_mask(first, 1 << 7, 350, 33, 0);
  check(sm_mask(first) == (1 << 7), "mask kept with the decode");
  check(sm_rank(first, 1, 0) == 0 && sm_rank(first, 2, 0) == 0, "missing and malformed copies rank 0");
  check(sm_rank(first, 7, 0) == 1 && sm_rank(first, 39, 0) == 1, "copies of a masked track rank 1");
  check(sm_rank(first, 0, 0) == 4, "exact copy with zero syndromes at the end ranks 4");
  check(sm_clean(first) == 1 && sm_rank(first, 3, 0) == 3 && sm_rank(first, 4, 0) == 3,
        "copies corrected by a decode with h above 0 rank 3");
  sm_block_free(first);

  // a masked track ranks 1 also with track erasures disabled
  first = sm_block_new(951);
  kill_tracks(first, first_mask);
  sm_ch_add_error(first, 33, 7, 0x5b);
  sm_ch_add_error(first, 33, 70, 0x21);
  sm_decode_mask(first, first_mask, 350, 33, 0);
  check(sm_erase_off(first) == 1 && sm_rank(first, 0, 0) == 1 && sm_rank(first, 5, 0) == 1,
        "masked tracks rank 1 with erasures off");
  check(sm_clean(first) == 0 && sm_row_fail(first, 33) == 1 && sm_rank(first, 33, 0) == 2,
        "a copy with nonzero syndromes at the end ranks 2");
  sm_block_free(first);

  // a read that was not decoded: its end is its arrival, so nothing ranks 3
  first = sm_block_new(952);
  for (row = 100; row < 140; row++) {
    sm_ch_row_state(first, row, SM_ROW_MISSING);
  }
  sm_ch_flip_bit(first, 3, 40, 2);
  sm_decode_mask(first, 0, 350, 33, 0);
  check(sm_undecoded(first) == 1 && sm_h(first) == 0, "40 missing rows are not decoded");
  check(sm_rank(first, 3, 0) == 2 && sm_rank(first, 4, 0) == 4 && sm_rank(first, 100, 0) == 0,
        "undecoded read ranks 2, 4 and 0");
  sm_block_free(first);

  // choice per row, ties to the re-read, staged rows, exact bits and flags of the chosen copy
  first = sm_block_new(953);
  second = sm_block_reread(first);
  check(second >= 0 && sm_sent_byte(second, 10, 10) == sm_sent_byte(first, 10, 10) &&
            sm_get_byte(second, 10, 10) == sm_sent_byte(first, 10, 10),
        "a re-read carries the written block on a clean channel");
  kill_tracks(first, first_mask);
  kill_tracks(second, second_mask);
  sm_ch_row_state(first, 26, SM_ROW_MISSING);   // masked in the re-read, missing here: both rank 0 or 1
  sm_ch_row_state(second, 11, SM_ROW_MALFORMED); // taken from the retained read
  sm_ch_row_state(first, 12, SM_ROW_MISSING);    // re-read has it
  sm_ch_flag(first, 57, 30, 1);                  // row 57 is track 25, taken with its flag
  sm_ch_flag(first, 58, 31, 1);
  sm_ch_flag(second, 42, 32, 1);                 // row 42 is track 10, kept with its flag
  sm_ch_flag(first, 42, 33, 1);                  // dead in the first read, dropped
  sm_ch_row_state(second, 60, SM_ROW_MISSING);   // staged in the re-read
  sm_decode_mask(first, first_mask, 350, 33, 0);
  sm_decode_mask(second, second_mask, 350, 33, 0);
  check(sm_clean(first) == 0 && sm_clean(second) == 0 && sm_erase_off(first) == 1 && sm_erase_off(second) == 1,
        "five dead tracks fail each read alone");
  for (col = 0; col < 175; col++) {
    bytes[col] = (unsigned char)sm_sent_byte(second, 60, col);
  }
  memset(flags, 0, sizeof(flags));
  flags[1] = 1U << 3;
  check(sm_stage_row_flagged(second, 60, bytes, flags) == 1, "rewritten row staged in the re-read");
  check(sm_rank(second, 60, 1) == 4 && sm_rank(second, 60, 0) == 0, "a staged row that replaces ranks 4");
  sm_combine(second, first, 350, 33, 0);
  check(sm_combined(second) == 1 && sm_redecoded(second) == 1, "combined and decoded again");
  check(sm_mask(second) == (first_mask & second_mask) && sm_erase_off(second) == 0,
        "combined mask is the tracks in both masks");
  check(sm_source(second, 10) == SM_SRC_OWN && sm_source(second, 25) == SM_SRC_RETAINED &&
            sm_source(second, 0) == SM_SRC_MISSING && sm_source(second, 26) == SM_SRC_MISSING,
        "each row from the better copy, rows of tracks dead in both missing");
  check(sm_source(second, 11) == SM_SRC_RETAINED && sm_source(second, 12) == SM_SRC_OWN &&
            sm_source(second, 60) == SM_SRC_STAGED && sm_replaced(second) == 1,
        "missing and malformed copies lose, a staged row wins");
  check(sm_source(second, 100) == SM_SRC_OWN && sm_rank(first, 100, 0) == 4, "a tie goes to the re-read");
  taken = 0;
  for (row = 0; row < 256; row++) {
    taken += sm_source(second, row) == SM_SRC_RETAINED;
  }
  check(sm_taken(second) == taken && taken == 24, "taken count is the rows from the retained read");
  check(sm_missing_count(second) == 17 && sm_eps(second) == 17, "missing rows and eps of the combined block");
  check(sm_clean(second) == 1 && sm_bytes_wrong(second) == 0, "combined block ends clean with the data written");
  check(sm_row_exact(second, 60) == 1 && sm_row_exact(second, 25) == 1 && sm_row_exact(second, 26) == 0,
        "exact bits of the chosen copies, a staged row exact");
  check(sm_flagged_count(second) == 4, "flags taken with their rows");
  check(sm_row_exact(second, 0) == 0 && sm_source(second, 0) == SM_SRC_MISSING,
        "a missing row is not exact whichever copy ranked higher");
  sm_block_free(first);
  sm_block_free(second);

  // a combined block that fails is combined again with a third read
  first = sm_block_new(954);
  second = sm_block_reread(first);
  kill_tracks(first, first_mask);
  kill_tracks(second, first_mask);
  sm_decode_mask(first, first_mask, 350, 33, 0);
  sm_decode_mask(second, first_mask, 350, 33, 0);
  sm_combine(second, first, 350, 33, 0);
  check(sm_clean(second) == 0 && sm_erase_off(second) == 1 && sm_missing_count(second) == 40,
        "same five dead tracks in both reads: combined block fails");
  k = sm_block_reread(first);
  kill_tracks(k, second_mask);
  sm_decode_mask(k, second_mask, 350, 33, 0);
  sm_combine(k, second, 350, 33, 0);
  check(sm_clean(k) == 1 && sm_bytes_wrong(k) == 0 && sm_mask(k) == (first_mask & second_mask),
        "third read combined with the combined block ends clean");
  sm_block_free(first);
  sm_block_free(second);
  sm_block_free(k);

  // benefit: one flipped bit per eight live rows on top of the dead tracks
  wrong_alone = 0;
  clean = 0;
  for (rounds = 0; rounds < 8; rounds++) {
    first = sm_block_new(960 + rounds);
    second = sm_block_reread(first);
    kill_tracks(first, first_mask);
    kill_tracks(second, second_mask);
    sm_ch_bsc(first, 0.125, ~first_mask, 0, 255);
    sm_ch_bsc(second, 0.125, ~second_mask, 0, 255);
    sm_decode_mask(first, first_mask, 350, 33, 0);
    sm_decode_mask(second, second_mask, 350, 33, 0);
    wrong_alone += sm_clean(first) + sm_clean(second);
    sm_combine(second, first, 350, 33, 0);
    clean += sm_clean(second) == 1 && sm_bytes_wrong(second) == 0;
    sm_block_free(first);
    sm_block_free(second);
  }
  check(wrong_alone == 0 && clean == 8, "each read alone fails, every combined block ends clean");
}

// Staircase blocks decode clean after one row and one column pass per link.
static void test_long_decode(void) {
  static const int links[] = {1, 40, 150, 170};
  static const int exact_rows[] = {4, 2, 1, 1};
  int avoid = track_bits(2, 4);
  int clean = 0;
  int exact_kept = 1;
  int k;
  int n;

  printf("selftest: long-decode staircase\n");
  for (n = 0; n < 4; n++) {
    for (k = 0; k < 4; k++) {
      int handle = sm_block_new(900 + 4 * n + k);
      int want = sm_ch_long_decode(handle, links[n], exact_rows[n], k % 2 ? avoid : 0);
      int exact[32];
      int row;
      int track;
      sm_decode_mask(handle, 0, 350, 33, 0);
      clean += want == 2 * links[n] + 2 && sm_h(handle) == want && sm_clean(handle) == 1 &&
               sm_bytes_wrong(handle) == 0 && sm_pp_rounds(handle) == 0 && !sm_cap_hit(handle) &&
               sm_row_corrections(handle) == links[n] && sm_col_corrections(handle) == 16 * links[n];
      memset(exact, 0, sizeof(exact));
      for (row = 0; row < 256; row++) {
        exact[row % 32] += sm_row_exact(handle, row);
      }
      for (track = 0; track < 32; track++) {
        exact_kept &= exact[track] >= ((k % 2 ? avoid : 0) >> track & 1 ? 8 : exact_rows[n]);
      }
      sm_block_free(handle);
    }
  }
  printf("selftest: long decode, %d of 16 blocks clean at h = 2 links + 2\n", clean);
  check(clean == 16, "staircase blocks end clean at h = 2 links + 2");
  check(exact_kept, "staircase keeps the avoided tracks and the asked rows of every track exact");

  // refused when the last column cannot find 16 rows
  n = sm_block_new(930);
  check(sm_ch_long_decode(n, 113, 4, 0) == 0 && sm_ch_long_decode(n, 0, 1, 0) == 0 &&
            sm_ch_long_decode(n, 10, 8, 0) == 0 && sm_ch_long_decode(n, 10, 1, -1) == 0,
        "staircase refuses links past its rows");
  sm_block_free(n);
}

int main(int argc, char **argv) {
  int seed = argc > 1 ? atoi(argv[1]) : 1;

  printf("selftest: seed %d\n", seed);
  srand((unsigned int)seed);
  sm_init(seed);
  test_field();
  test_encoder();
  test_column_decoder();
  test_flips();
  test_dead_tracks();
  test_stalls();
  test_stall_cases();
  test_miscorrection();
  test_cap_and_early_end();
  test_extension();
  test_limits();
  test_four_track_rule();
  test_detector();
  test_corrections();
  test_redecode();
  test_byte_flags();
  test_syn_compare();
  test_combine();
  test_long_decode();
  printf("model-selftest: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
