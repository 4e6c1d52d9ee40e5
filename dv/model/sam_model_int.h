// Reference model internals
#ifndef SAM_MODEL_INT_H
#define SAM_MODEL_INT_H

#include <stdint.h>

#include "sam_model.h"

#define SM_ROWS 256
#define SM_DATA_ROWS 224
#define SM_EXT_ROW 255
#define SM_COLS 175
#define SM_DATA_COLS 173
#define SM_CSYN 32
#define SM_TRACKS 32
#define SM_USER_BYTES (SM_DATA_ROWS * SM_DATA_COLS)
#define SM_MAX_BLOCKS 4096

#ifdef __cplusplus
extern "C" {
#endif

// field tables, filled by sm_field_setup
extern uint8_t sm_exp_table[512];
extern int sm_log_table[256];
void sm_field_setup(void);

static inline uint8_t field_mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) {
    return 0;
  }
  return sm_exp_table[sm_log_table[a] + sm_log_table[b]];
}

static inline uint8_t field_div(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) {
    return 0;
  }
  return sm_exp_table[sm_log_table[a] + 255 - sm_log_table[b]];
}

static inline uint8_t field_pow(int power) {
  int reduced = power % 255;
  if (reduced < 0) {
    reduced += 255;
  }
  return sm_exp_table[reduced];
}

// locators
static inline uint8_t row_locator(int row) {
  return row == SM_EXT_ROW ? 0 : field_pow(254 - row);
}

static inline uint8_t col_locator(int col) {
  return field_pow(174 - col);
}

// random source
uint64_t sm_random(void);
uint64_t sm_random_mix(uint64_t value);
int sm_random_below(int limit);
void sm_random_seed(uint64_t seed);

// block state
typedef struct sm_block {
  int block_no;
  uint8_t sent[SM_ROWS][SM_COLS];
  uint8_t rx[SM_ROWS][SM_COLS];
  uint8_t state[SM_ROWS];
  uint8_t sync[SM_ROWS];
  uint8_t flags[SM_ROWS][SM_COLS];
  int miscorrect_rows[33];
  int miscorrect_count;

  uint8_t out[SM_ROWS][SM_COLS];
  uint8_t row_s1[SM_ROWS];
  uint8_t row_s2[SM_ROWS];
  uint8_t col_syn[SM_COLS][SM_CSYN];
  uint8_t anchor[SM_COLS];
  uint8_t exact[SM_ROWS];
  int decoded;
  int h;
  int pp_rounds;
  int row_corrections;
  int col_corrections;
  int clean;
  int cap_hit;
  int early_end;
  int undecoded;
  int eps;
  uint8_t erased[SM_ROWS];
  int four_track;
  int erase_off;

  // byte flags: the limit of the next decode, and the counts and cases of the last one
  int flag_limit;
  int flags_enabled;
  int flagged_count;
  int dropped_count;
  int flag_cases[SM_FLAG_CASES];

  // rewritten rows staged for a re-decode
  uint8_t staged[SM_ROWS];
  uint8_t staged_bytes[SM_ROWS][SM_COLS];
  uint8_t staged_flags[SM_ROWS][SM_COLS];
  uint8_t replaced[SM_ROWS];
  int replaced_count;
  int redecoded;

  // erasure mask of the last decode, and the combine of two reads that formed the content
  int mask;
  int combined;
  int taken_count;
  uint8_t source[SM_ROWS];
  uint8_t rank[SM_ROWS];

  // C2 syndrome accumulation as ingest saw the block: enable at the open, a row number twice
  int acc_noted;
  int acc_enable;
  int acc_duplicate;
} sm_block;

sm_block *sm_block_get(int handle);
extern int sm_verbosity;

// codec helpers
void sm_row_syndromes(const uint8_t *row, uint8_t *s1, uint8_t *s2);
void sm_col_syndromes(const uint8_t block[SM_ROWS][SM_COLS], int col, uint8_t *syn);
void sm_encode_block(uint8_t block[SM_ROWS][SM_COLS]);

#ifdef __cplusplus
}
#endif

#endif
