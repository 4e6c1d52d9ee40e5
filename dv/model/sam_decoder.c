// Anchored iterative decoder
#include <stdio.h>
#include <string.h>

#include "sam_model_int.h"

enum { PASS_COLUMN = 0, PASS_ROW = 1 };

typedef struct decode_state {
  sm_block *block;
  uint8_t erased[SM_ROWS];
  uint8_t erase_rows[SM_CSYN];
  uint8_t row_list[SM_ROWS];
  uint8_t col_list[SM_COLS];
  int eps;
  int four_track;
  int vote_thr;
  int changes;
  int flags_on;
  int flag_limit;
  uint8_t dropped[SM_COLS];
} decode_state;

static int col_zero(const decode_state *state, int col) {
  int j;
  for (j = 0; j < SM_CSYN; j++) {
    if (state->block->col_syn[col][j] != 0) {
      return 0;
    }
  }
  return 1;
}

static int row_failing(const decode_state *state, int row) {
  return state->block->row_s1[row] != 0 || state->block->row_s2[row] != 0;
}

// Rows of erased tracks take part in row decoding unless the four-track rule holds.
static int row_decodable(const decode_state *state, int row) {
  return !(state->four_track && state->erased[row]);
}

// correct one byte from a row decision
static void row_apply(decode_state *state, int row, int col, uint8_t value) {
  sm_block *block = state->block;
  uint8_t locator = row_locator(row);
  uint8_t power = 1;
  int j;

  if (value == 0) {
    return;
  }
  block->out[row][col] ^= value;
  block->row_s1[row] ^= field_mul(value, col_locator(col));
  block->row_s2[row] ^= field_mul(value, field_mul(col_locator(col), col_locator(col)));
  block->col_syn[col][0] ^= value;
  for (j = 1; j < SM_CSYN; j++) {
    power = field_mul(power, locator);
    block->col_syn[col][j] ^= field_mul(value, power);
  }
  state->col_list[col] = 1;
  state->changes++;
  block->row_corrections++;
}

// Flagged rows of a column in the kept copies: the count outside E, and whether any lies on a row of E
static int flags_outside(const sm_block *block, const uint8_t *erased, int col, int *inside) {
  int outside = 0;
  int row;

  *inside = 0;
  for (row = 0; row < SM_ROWS; row++) {
    if (block->state[row] != SM_ROW_OK || !block->flags[row][col]) {
      continue;
    }
    if (erased[row]) {
      *inside = 1;
    } else {
      outside++;
    }
  }
  return outside;
}

// Erasures of one column: E together with the flagged rows when they fit under the limit, else E alone.
// A column decoded with E alone while a flag lies outside E is dropped.
static int column_erasures(decode_state *state, int col, uint8_t *erase_rows) {
  sm_block *block = state->block;
  int outside;
  int inside;
  int count = 0;
  int row;

  if (!state->flags_on) {
    memcpy(erase_rows, state->erase_rows, SM_CSYN);
    return state->eps;
  }
  outside = flags_outside(block, state->erased, col, &inside);
  if (inside) {
    block->flag_cases[SM_FLAG_INSIDE]++;
  }
  if (outside == 0) {
    memcpy(erase_rows, state->erase_rows, SM_CSYN);
    return state->eps;
  }
  if (state->eps + outside > state->flag_limit) {
    block->flag_cases[SM_FLAG_ABOVE]++;
    state->dropped[col] = 1;
    memcpy(erase_rows, state->erase_rows, SM_CSYN);
    return state->eps;
  }
  block->flag_cases[state->eps + outside == state->flag_limit ? SM_FLAG_AT : SM_FLAG_BELOW]++;

  // merged in ascending row order
  for (row = 0; row < SM_ROWS; row++) {
    if (state->erased[row] || (block->state[row] == SM_ROW_OK && block->flags[row][col])) {
      erase_rows[count++] = (uint8_t)row;
    }
  }
  return count;
}

static int column_pass(decode_state *state) {
  sm_block *block = state->block;
  uint8_t err[SM_ROWS];
  uint8_t erase_rows[SM_CSYN];
  uint8_t visit[SM_COLS];
  int decoded = 0;
  int failed = 0;
  int col;
  int row;

  memcpy(visit, state->col_list, sizeof(visit));
  memset(state->col_list, 0, sizeof(state->col_list));
  for (col = 0; col < SM_COLS; col++) {
    if (!visit[col]) {
      continue;
    }
    if (col_zero(state, col)) {
      block->anchor[col] = (uint8_t)!state->four_track;
      continue;
    }
    if (!sm_col_decode(block->col_syn[col], column_erasures(state, col, erase_rows), erase_rows, err)) {
      failed++;
      continue;
    }

    // apply the column corrections and update the rows they touch
    for (row = 0; row < SM_ROWS; row++) {
      uint8_t locator = col_locator(col);
      if (err[row] == 0) {
        continue;
      }
      block->out[row][col] ^= err[row];
      block->row_s1[row] ^= field_mul(err[row], locator);
      block->row_s2[row] ^= field_mul(err[row], field_mul(locator, locator));
      state->row_list[row] = 1;
      state->changes++;
      block->col_corrections++;
    }
    memset(block->col_syn[col], 0, SM_CSYN);
    block->anchor[col] = (uint8_t)!state->four_track;
    decoded++;
  }
  return decoded + failed;
}

static int row_pass(decode_state *state) {
  sm_block *block = state->block;
  uint8_t visit[SM_ROWS];
  int solved = 0;
  int row;

  memcpy(visit, state->row_list, sizeof(visit));
  memset(state->row_list, 0, sizeof(state->row_list));
  for (row = 0; row < SM_ROWS; row++) {
    int col;
    int value;
    if (!visit[row] || !row_failing(state, row) || !row_decodable(state, row)) {
      continue;
    }
    if (!sm_row_solve(block->row_s1[row], block->row_s2[row], &col, &value)) {
      continue;
    }
    if (block->anchor[col] || !sm_weight_ok(value)) {
      continue;
    }
    row_apply(state, row, col, (uint8_t)value);
    solved++;
  }
  return solved;
}

// Vote step, then the stall step when no column is judged, returning the bytes changed
static int post_process(decode_state *state) {
  sm_block *block = state->block;
  int located[SM_ROWS];
  uint8_t values[SM_ROWS];
  int votes[SM_COLS];
  int judged = 0;
  int nonzero[2];
  int nonzero_count = 0;
  int row;
  int col;

  state->changes = 0;

  // count votes of failing rows
  memset(votes, 0, sizeof(votes));
  for (row = 0; row < SM_ROWS; row++) {
    int value = 0;
    located[row] = -1;
    values[row] = 0;
    if (!row_failing(state, row) || !row_decodable(state, row)) {
      continue;
    }
    if (sm_row_solve(block->row_s1[row], block->row_s2[row], &located[row], &value)) {
      values[row] = (uint8_t)value;
      votes[located[row]]++;
    }
  }

  // release judged columns and force their rows
  for (col = 0; col < SM_COLS; col++) {
    if (votes[col] < state->vote_thr) {
      continue;
    }
    judged++;
    block->anchor[col] = 0;
    for (row = 0; row < SM_ROWS; row++) {
      if (located[row] == col) {
        row_apply(state, row, col, values[row]);
      }
    }
    if (sm_verbosity >= 2) {
      printf("model: vote judged column %d with %d votes\n", col, votes[col]);
    }
  }
  if (judged > 0) {
    return state->changes;
  }

  // stall step on one or two failing columns
  for (col = 0; col < SM_COLS; col++) {
    if (!col_zero(state, col)) {
      if (nonzero_count < 2) {
        nonzero[nonzero_count] = col;
      }
      nonzero_count++;
    }
  }
  if (nonzero_count < 1 || nonzero_count > 2) {
    return 0;
  }
  for (row = 0; row < SM_ROWS; row++) {
    int value_a;
    int value_b;
    if (!row_failing(state, row) || !row_decodable(state, row)) {
      continue;
    }
    if (nonzero_count == 1) {
      if (sm_row_solve1(block->row_s1[row], block->row_s2[row], nonzero[0], &value_a)) {
        row_apply(state, row, nonzero[0], (uint8_t)value_a);
      }
    } else {
      sm_row_solve2(block->row_s1[row], block->row_s2[row], nonzero[0], nonzero[1], &value_a, &value_b);
      row_apply(state, row, nonzero[0], (uint8_t)value_a);
      row_apply(state, row, nonzero[1], (uint8_t)value_b);
    }
  }
  if (sm_verbosity >= 2) {
    printf("model: stall step on %d column(s), %d bytes\n", nonzero_count, state->changes);
  }
  return state->changes;
}

static void load_received(sm_block *block) {
  int row;
  int col;

  // missing and malformed rows enter as zeros
  memcpy(block->out, block->rx, sizeof(block->out));
  for (row = 0; row < SM_ROWS; row++) {
    if (block->state[row] != SM_ROW_OK) {
      memset(block->out[row], 0, SM_COLS);
    }
  }
  for (row = 0; row < SM_ROWS; row++) {
    sm_row_syndromes(block->out[row], &block->row_s1[row], &block->row_s2[row]);
    block->exact[row] = (uint8_t)(block->state[row] == SM_ROW_OK && block->row_s1[row] == 0 &&
                                  block->row_s2[row] == 0);
  }
  for (col = 0; col < SM_COLS; col++) {
    sm_col_syndromes((const uint8_t(*)[SM_COLS])block->out, col, block->col_syn[col]);
  }
  memset(block->anchor, 0, sizeof(block->anchor));
}

static void finish(sm_block *block) {
  int row;
  int col;

  block->clean = 1;
  for (row = 0; row < SM_ROWS; row++) {
    if (block->row_s1[row] != 0 || block->row_s2[row] != 0) {
      block->clean = 0;
    }
  }
  for (col = 0; col < SM_COLS; col++) {
    int j;
    for (j = 0; j < SM_CSYN; j++) {
      if (block->col_syn[col][j] != 0) {
        block->clean = 0;
      }
    }
  }
  block->decoded = 1;
  if (sm_verbosity >= 1) {
    printf("model: block %d eps %d h %d pp %d clean %d cap %d early %d undecoded %d\n", block->block_no,
           block->eps, block->h, block->pp_rounds, block->clean, block->cap_hit, block->early_end,
           block->undecoded);
  }
}

// Decode from the loaded state: out, syndromes and exact flags set, anchors clear.
static int decode_loaded(sm_block *block, const unsigned int *erase_map, int cap, int vote_thr, int stop_h,
                         int erase_off) {
  decode_state state;
  int next = PASS_COLUMN;
  int row;
  int col;

  memset(&state, 0, sizeof(state));
  state.block = block;

  // flags of the kept copies, enabled by the limit sampled now
  state.flag_limit = block->flag_limit;
  state.flags_on = state.flag_limit != 0 && !erase_off;
  block->flags_enabled = state.flags_on;
  block->flagged_count = 0;
  block->dropped_count = 0;
  memset(block->flag_cases, 0, sizeof(block->flag_cases));
  for (row = 0; row < SM_ROWS; row++) {
    if (block->state[row] != SM_ROW_OK) {
      continue;
    }
    for (col = 0; col < SM_COLS; col++) {
      block->flagged_count += block->flags[row][col];
      if (row == SM_EXT_ROW) {
        block->flag_cases[SM_FLAG_EXT] += block->flags[row][col];
      }
    }
  }

  // the registers store 1 for a written 0
  state.vote_thr = vote_thr < 1 ? 1 : vote_thr;
  cap = cap < 1 ? 1 : cap;
  block->h = 0;
  block->pp_rounds = 0;
  block->row_corrections = 0;
  block->col_corrections = 0;
  block->cap_hit = 0;
  block->early_end = 0;
  block->undecoded = 0;

  // erased rows in ascending order
  for (row = 0; row < SM_ROWS; row++) {
    if ((erase_map[row / 32] >> (row % 32) & 1U) != 0) {
      state.erased[row] = 1;
      if (state.eps < SM_CSYN) {
        state.erase_rows[state.eps] = (uint8_t)row;
      }
      state.eps++;
    }
  }
  memcpy(block->erased, state.erased, sizeof(block->erased));
  block->eps = state.eps;
  state.four_track = state.eps == SM_CSYN;
  block->four_track = state.four_track;
  if (state.eps > SM_CSYN) {
    block->undecoded = 1;
    finish(block);
    return 0;
  }

  // first passes visit everything
  memset(state.row_list, 1, sizeof(state.row_list));
  memset(state.col_list, 1, sizeof(state.col_list));

  for (;;) {
    int visited;
    state.changes = 0;
    if (next == PASS_COLUMN) {
      visited = column_pass(&state);
      next = PASS_ROW;
    } else {
      visited = row_pass(&state);
      next = PASS_COLUMN;
    }
    block->h++;
    if (sm_verbosity >= 2) {
      printf("model: pass h %d %s, %d worked, %d bytes changed\n", block->h,
             next == PASS_ROW ? "column" : "row", visited, state.changes);
    }

    // pass-end decision: early end, cap, convergence
    if (stop_h > 0 && block->h >= stop_h) {
      block->early_end = 1;
      break;
    }
    if (block->h >= cap) {
      block->cap_hit = 1;
      break;
    }
    if (block->h < 2 || state.changes != 0) {
      continue;
    }
    if (post_process(&state) == 0) {
      break;
    }
    block->pp_rounds++;
    next = PASS_COLUMN;
  }
  for (col = 0; col < SM_COLS; col++) {
    block->dropped_count += state.dropped[col];
  }
  finish(block);
  return block->h;
}

static int decode_received(sm_block *block, const unsigned int *erase_map, int cap, int vote_thr, int stop_h,
                           int erase_off) {
  sm_field_setup();
  block->redecoded = 0;
  block->replaced_count = 0;
  memset(block->replaced, 0, sizeof(block->replaced));
  block->combined = 0;
  block->taken_count = 0;
  memset(block->source, SM_SRC_OWN, sizeof(block->source));
  load_received(block);
  return decode_loaded(block, erase_map, cap, vote_thr, stop_h, erase_off);
}

// An erasure map given directly leaves track erasures on, so flags follow the limit alone.
int sm_decode(int handle, const unsigned int *erase_map, int cap, int vote_thr, int stop_h) {
  sm_block *block = sm_block_get(handle);

  if (block == NULL) {
    return -1;
  }
  block->mask = 0;
  return decode_received(block, erase_map, cap, vote_thr, stop_h, 0);
}

static int dead_count(int dead_mask) {
  uint32_t tracks = (uint32_t)dead_mask;
  int dead = 0;
  int track;
  for (track = 0; track < SM_TRACKS; track++) {
    dead += (int)(tracks >> track & 1U);
  }
  return dead;
}

int sm_stage_row(int handle, int row, const unsigned char *bytes) {
  return sm_stage_row_flagged(handle, row, bytes, NULL);
}

int sm_stage_row_flagged(int handle, int row, const unsigned char *bytes, const unsigned int *flags) {
  sm_block *block = sm_block_get(handle);
  uint8_t s1;
  uint8_t s2;
  int col;

  if (block == NULL || row < 0 || row >= SM_ROWS || block->staged[row]) {
    return 0;
  }
  sm_field_setup();
  sm_row_syndromes(bytes, &s1, &s2);
  if (s1 != 0 || s2 != 0) {
    return 0;
  }
  memcpy(block->staged_bytes[row], bytes, SM_COLS);
  for (col = 0; col < SM_COLS; col++) {
    block->staged_flags[row][col] = (uint8_t)(flags != NULL && (flags[col / 32] >> (col % 32) & 1U) != 0);
  }
  block->staged[row] = 1;
  return 1;
}

int sm_staged(int handle, int row) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->staged[row];
}

// Content after the first decode with the staged rows in place of the rows that were not exact at
// arrival. Rows still missing are zeroed again, the exact flags of arrival are kept, and the replaced
// rows count as exact. The erasures come from the frozen mask and the rows still missing.
int sm_redecode(int handle, int dead_mask, int cap, int vote_thr, int stop_h) {
  sm_block *block = sm_block_get(handle);
  unsigned int erase_map[8];
  uint8_t exact[SM_ROWS];
  int count = 0;
  int row;
  int h;

  if (block == NULL || !block->decoded) {
    return -1;
  }
  sm_field_setup();
  memset(block->replaced, 0, sizeof(block->replaced));
  for (row = 0; row < SM_ROWS; row++) {
    if (block->staged[row] && !block->exact[row]) {
      block->replaced[row] = 1;
      count++;
    }
  }
  block->replaced_count = count;
  if (count == 0) {
    return -1;
  }

  // new content and arrival state
  memcpy(exact, block->exact, sizeof(exact));
  for (row = 0; row < SM_ROWS; row++) {
    if (block->replaced[row]) {
      memcpy(block->rx[row], block->staged_bytes[row], SM_COLS);
      memcpy(block->flags[row], block->staged_flags[row], SM_COLS);
      block->state[row] = SM_ROW_OK;
      block->sync[row] = 0;
      exact[row] = 1;
    } else {
      memcpy(block->rx[row], block->out[row], SM_COLS);
    }
  }
  load_received(block);
  memcpy(block->exact, exact, sizeof(exact));
  sm_erase_rows(handle, dead_mask, erase_map);
  block->erase_off = dead_count(dead_mask) > 4;
  block->mask = dead_mask;
  h = decode_loaded(block, erase_map, cap, vote_thr, stop_h, block->erase_off);
  block->redecoded = 1;
  return h;
}

int sm_replaced(int handle) {
  sm_block *block = sm_block_get(handle);
  return block == NULL ? -1 : block->replaced_count;
}

int sm_replaced_row(int handle, int row) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->replaced[row];
}

int sm_redecoded(int handle) {
  sm_block *block = sm_block_get(handle);
  return block == NULL ? -1 : block->redecoded;
}

int sm_missing_count(int handle) {
  sm_block *block = sm_block_get(handle);
  int count = 0;
  int row;
  if (block == NULL) {
    return -1;
  }
  for (row = 0; row < SM_ROWS; row++) {
    count += block->state[row] != SM_ROW_OK;
  }
  return count;
}

// Syndromes recomputed from a block image against the held ones
int sm_syn_compare(const unsigned char *content, const unsigned char *col_syn, const unsigned char *row_syn,
                   int *first_col, int *first_row, int *nonzero) {
  uint8_t column[SM_ROWS];
  uint8_t syn[SM_CSYN];
  int mismatches = 0;
  int row;
  int col;

  sm_field_setup();
  *first_col = -1;
  *first_row = -1;
  *nonzero = 0;
  for (col = 0; col < SM_COLS; col++) {
    for (row = 0; row < SM_ROWS; row++) {
      column[row] = content[row * SM_COLS + col];
    }
    sm_syndromes_col(column, syn);
    if (memcmp(syn, &col_syn[col * SM_CSYN], SM_CSYN) != 0) {
      mismatches++;
      if (*first_col < 0) {
        *first_col = col;
      }
    }
    for (row = 0; row < SM_CSYN; row++) {
      if (syn[row] != 0) {
        (*nonzero)++;
        break;
      }
    }
  }
  for (row = 0; row < SM_ROWS; row++) {
    uint8_t s1;
    uint8_t s2;
    sm_row_syndromes(&content[row * SM_COLS], &s1, &s2);
    if (s1 != row_syn[2 * row] || s2 != row_syn[2 * row + 1]) {
      mismatches++;
      if (*first_row < 0) {
        *first_row = row;
      }
    }
    if (s1 != 0 || s2 != 0) {
      (*nonzero)++;
    }
  }
  return mismatches;
}

int sm_decode_mask(int handle, int dead_mask, int cap, int vote_thr, int stop_h) {
  unsigned int erase_map[8];
  sm_block *block = sm_block_get(handle);

  if (block == NULL) {
    return -1;
  }
  sm_erase_rows(handle, dead_mask, erase_map);
  block->erase_off = dead_count(dead_mask) > 4;
  block->mask = dead_mask;
  return decode_received(block, erase_map, cap, vote_thr, stop_h, block->erase_off);
}

void sm_flag_limit(int handle, int limit) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL) {
    block->flag_limit = limit < 0 ? 0 : (limit > SM_FLAG_LIMIT_MAX ? SM_FLAG_LIMIT_MAX : limit);
  }
}

// result getters
static sm_block *decoded_block(int handle) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || !block->decoded) {
    return NULL;
  }
  return block;
}

int sm_out_byte(int handle, int row, int col) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS || col < 0 || col >= SM_COLS) {
    return -1;
  }
  return block->out[row][col];
}

int sm_out_user(int handle, int k) {
  if (k < 0 || k >= SM_USER_BYTES) {
    return -1;
  }
  return sm_out_byte(handle, k / SM_DATA_COLS, k % SM_DATA_COLS);
}

int sm_h(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->h;
}

int sm_pp_rounds(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->pp_rounds;
}

int sm_row_corrections(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->row_corrections;
}

int sm_col_corrections(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->col_corrections;
}

int sm_clean(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->clean;
}

int sm_cap_hit(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->cap_hit;
}

int sm_early_end(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->early_end;
}

int sm_undecoded(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->undecoded;
}

int sm_eps(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->eps;
}

int sm_four_track(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->four_track;
}

int sm_erase_off(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->erase_off;
}

int sm_flags_enabled(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->flags_enabled;
}

int sm_flagged_count(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->flagged_count;
}

int sm_dropped_count(int handle) {
  sm_block *block = decoded_block(handle);
  return block == NULL ? -1 : block->dropped_count;
}

int sm_flag_case(int handle, int which) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || which < 0 || which >= SM_FLAG_CASES) {
    return -1;
  }
  return block->flag_cases[which];
}

int sm_col_flag_choice(int handle, int col, int *erasures, int *inside, int *extension) {
  sm_block *block = decoded_block(handle);
  int outside;

  if (block == NULL || col < 0 || col >= SM_COLS || block->undecoded) {
    return -2;
  }
  *erasures = block->eps;
  *inside = 0;
  *extension = 0;
  if (!block->flags_enabled) {
    return -1;
  }
  outside = flags_outside(block, block->erased, col, inside);
  *extension = block->state[SM_EXT_ROW] == SM_ROW_OK && block->flags[SM_EXT_ROW][col];
  if (outside == 0) {
    return -1;
  }
  if (block->eps + outside > block->flag_limit) {
    return SM_FLAG_ABOVE;
  }
  *erasures = block->eps + outside;
  return block->eps + outside == block->flag_limit ? SM_FLAG_AT : SM_FLAG_BELOW;
}

int sm_row_fail(int handle, int row) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->row_s1[row] != 0 || block->row_s2[row] != 0;
}

int sm_col_fail(int handle, int col) {
  sm_block *block = decoded_block(handle);
  int j;
  if (block == NULL || col < 0 || col >= SM_COLS) {
    return -1;
  }
  for (j = 0; j < SM_CSYN; j++) {
    if (block->col_syn[col][j] != 0) {
      return 1;
    }
  }
  return 0;
}

int sm_col_anchor(int handle, int col) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || col < 0 || col >= SM_COLS) {
    return -1;
  }
  return block->anchor[col];
}

int sm_row_exact(int handle, int row) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->exact[row];
}

typedef int (*flag_getter)(int handle, int index);

static int flag_map(int handle, unsigned int *map, int count, flag_getter getter) {
  int total = 0;
  int index;

  memset(map, 0, (size_t)((count + 31) / 32) * sizeof(unsigned int));
  if (decoded_block(handle) == NULL) {
    return -1;
  }
  for (index = 0; index < count; index++) {
    if (getter(handle, index) == 1) {
      map[index / 32] |= 1U << (index % 32);
      total++;
    }
  }
  return total;
}

int sm_row_fail_map(int handle, unsigned int *map) {
  return flag_map(handle, map, SM_ROWS, sm_row_fail);
}

int sm_col_fail_map(int handle, unsigned int *map) {
  return flag_map(handle, map, SM_COLS, sm_col_fail);
}

int sm_col_anchor_map(int handle, unsigned int *map) {
  return flag_map(handle, map, SM_COLS, sm_col_anchor);
}

int sm_row_exact_map(int handle, unsigned int *map) {
  return flag_map(handle, map, SM_ROWS, sm_row_exact);
}

int sm_out_row_syn(int handle, int row, int which) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return which == 2 ? block->row_s2[row] : block->row_s1[row];
}

int sm_out_col_syn(int handle, int col, int j) {
  sm_block *block = decoded_block(handle);
  if (block == NULL || col < 0 || col >= SM_COLS || j < 0 || j >= SM_CSYN) {
    return -1;
  }
  return block->col_syn[col][j];
}

int sm_bytes_changed(int handle) {
  sm_block *block = decoded_block(handle);
  int total = 0;
  int row;
  int col;
  if (block == NULL) {
    return -1;
  }
  for (row = 0; row < SM_ROWS; row++) {
    for (col = 0; col < SM_COLS; col++) {
      total += block->out[row][col] != block->rx[row][col];
    }
  }
  return total;
}

int sm_bytes_wrong(int handle) {
  sm_block *block = decoded_block(handle);
  int total = 0;
  int row;
  int col;
  if (block == NULL) {
    return -1;
  }
  for (row = 0; row < SM_ROWS; row++) {
    for (col = 0; col < SM_COLS; col++) {
      total += block->out[row][col] != block->sent[row][col];
    }
  }
  return total;
}

int sm_rx_row_syn(int handle, int row, int which) {
  sm_block *block = sm_block_get(handle);
  uint8_t s1 = 0;
  uint8_t s2 = 0;
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  sm_field_setup();
  if (block->state[row] == SM_ROW_OK) {
    sm_row_syndromes(block->rx[row], &s1, &s2);
  }
  return which == 2 ? s2 : s1;
}

int sm_rx_col_syn(int handle, int col, int j) {
  sm_block *block = sm_block_get(handle);
  uint8_t column[SM_ROWS];
  uint8_t syn[SM_CSYN];
  int row;
  if (block == NULL || col < 0 || col >= SM_COLS || j < 0 || j >= SM_CSYN) {
    return -1;
  }
  for (row = 0; row < SM_ROWS; row++) {
    column[row] = block->state[row] == SM_ROW_OK ? block->rx[row][col] : 0;
  }
  sm_syndromes_col(column, syn);
  return syn[j];
}

// Combining two reads

static int track_masked(int mask, int row) {
  return ((uint32_t)mask >> (row % SM_TRACKS) & 1U) != 0;
}

static int staged_replaces(const sm_block *block, int row) {
  return block->staged[row] && !block->exact[row];
}

// Rank of a row's copy in its own read, from the record at the end of the read's last decode. For
// a read that was not decoded the syndromes are those of arrival.
static int copy_rank(const sm_block *block, int row, int reread) {
  int syn_zero;

  if (reread && staged_replaces(block, row)) {
    return 4;
  }
  if (block->state[row] != SM_ROW_OK) {
    return 0;
  }
  if (track_masked(block->mask, row)) {
    return 1;
  }
  syn_zero = block->row_s1[row] == 0 && block->row_s2[row] == 0;
  if (block->exact[row] && syn_zero) {
    return 4;
  }
  if (syn_zero && block->h > 0) {
    return 3;
  }
  return 2;
}

int sm_block_reread(int handle) {
  sm_block *source = sm_block_get(handle);
  sm_block *block;
  int copy;

  if (source == NULL) {
    return -1;
  }
  copy = sm_block_copy(handle);
  block = sm_block_get(copy);
  if (block == NULL) {
    return -1;
  }
  memcpy(block->rx, block->sent, sizeof(block->rx));
  memset(block->state, SM_ROW_OK, sizeof(block->state));
  memset(block->sync, 0, sizeof(block->sync));
  memset(block->flags, 0, sizeof(block->flags));
  memset(block->staged, 0, sizeof(block->staged));
  memset(block->replaced, 0, sizeof(block->replaced));
  memset(block->source, SM_SRC_OWN, sizeof(block->source));
  block->miscorrect_count = 0;
  block->decoded = 0;
  block->replaced_count = 0;
  block->redecoded = 0;
  block->combined = 0;
  block->taken_count = 0;
  block->mask = 0;
  block->flag_limit = SM_FLAG_LIMIT_DEFAULT;
  return copy;
}

int sm_mask(int handle) {
  sm_block *block = sm_block_get(handle);
  return block == NULL ? 0 : block->mask;
}

int sm_rank(int handle, int row, int reread) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || !block->decoded || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return copy_rank(block, row, reread);
}

// The re-read (handle) after its own decode, with its staged rows, and the retained read. Each row
// takes the copy of higher rank, the re-read's on a tie. Rows whose chosen copy ranks 0 or 1 are
// missing, not exact and without flags, and every other row carries its copy's bytes, flags and
// exact bit. The erasure mask is
// the tracks in both masks, and the decode starts from a clear state.
int sm_combine(int handle, int retained, int cap, int vote_thr, int stop_h) {
  sm_block *block = sm_block_get(handle);
  sm_block *first = sm_block_get(retained);
  static uint8_t content[SM_ROWS][SM_COLS];
  static uint8_t flags[SM_ROWS][SM_COLS];
  uint8_t state[SM_ROWS];
  uint8_t exact[SM_ROWS];
  uint8_t source[SM_ROWS];
  uint8_t rank[SM_ROWS];
  unsigned int erase_map[8];
  int mask;
  int replaced = 0;
  int taken = 0;
  int row;
  int h;

  if (block == NULL || first == NULL || !block->decoded || !first->decoded) {
    return -1;
  }
  sm_field_setup();
  mask = block->mask & first->mask;
  memset(block->replaced, 0, sizeof(block->replaced));
  for (row = 0; row < SM_ROWS; row++) {
    int own = copy_rank(block, row, 1);
    int other = copy_rank(first, row, 0);
    int chosen = own >= other ? own : other;

    rank[row] = (uint8_t)chosen;
    if (own >= other && staged_replaces(block, row)) {
      source[row] = SM_SRC_STAGED;
      memcpy(content[row], block->staged_bytes[row], SM_COLS);
      memcpy(flags[row], block->staged_flags[row], SM_COLS);
      exact[row] = 1;
      block->replaced[row] = 1;
      replaced++;
    } else if (own >= other) {
      source[row] = SM_SRC_OWN;
      memcpy(content[row], block->out[row], SM_COLS);
      memcpy(flags[row], block->flags[row], SM_COLS);
      exact[row] = block->exact[row];
    } else {
      source[row] = SM_SRC_RETAINED;
      memcpy(content[row], first->out[row], SM_COLS);
      memcpy(flags[row], first->flags[row], SM_COLS);
      exact[row] = first->exact[row];
    }
    state[row] = SM_ROW_OK;
    if (chosen <= 1) {
      source[row] = SM_SRC_MISSING;
      memset(content[row], 0, SM_COLS);
      memset(flags[row], 0, SM_COLS);
      exact[row] = 0;
      state[row] = SM_ROW_MISSING;
    } else if (source[row] == SM_SRC_RETAINED) {
      taken++;
    }
  }

  // combined block in the re-read's handle
  memcpy(block->rx, content, sizeof(block->rx));
  memcpy(block->flags, flags, sizeof(block->flags));
  memcpy(block->state, state, sizeof(block->state));
  memset(block->sync, 0, sizeof(block->sync));
  load_received(block);
  memcpy(block->exact, exact, sizeof(exact));
  sm_erase_rows(handle, mask, erase_map);
  block->erase_off = dead_count(mask) > 4;
  block->mask = mask;
  h = decode_loaded(block, erase_map, cap, vote_thr, stop_h, block->erase_off);
  memcpy(block->source, source, sizeof(source));
  memcpy(block->rank, rank, sizeof(rank));
  block->replaced_count = replaced;
  block->taken_count = taken;
  block->redecoded = 1;
  block->combined = 1;
  if (sm_verbosity >= 1) {
    printf("model: block %d combined, mask %08x, %d rows taken, %d staged\n", block->block_no, (unsigned)mask,
           taken, replaced);
  }
  return h;
}

int sm_combined(int handle) {
  sm_block *block = sm_block_get(handle);
  return block == NULL ? -1 : block->combined;
}

int sm_taken(int handle) {
  sm_block *block = sm_block_get(handle);
  return block == NULL ? -1 : block->taken_count;
}

int sm_source(int handle, int row) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->source[row];
}
