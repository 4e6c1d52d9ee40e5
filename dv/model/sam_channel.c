// Blocks and channel
#include <stdlib.h>
#include <string.h>

#include "sam_model_int.h"

static sm_block *blocks[SM_MAX_BLOCKS];
static uint64_t model_seed = 1;
int sm_verbosity = 0;

void sm_init(int seed) {
  int handle;

  sm_field_setup();
  model_seed = (uint64_t)(uint32_t)seed;
  sm_random_seed(model_seed);
  for (handle = 0; handle < SM_MAX_BLOCKS; handle++) {
    free(blocks[handle]);
    blocks[handle] = NULL;
  }
}

void sm_verbose(int level) {
  sm_verbosity = level;
}

sm_block *sm_block_get(int handle) {
  if (handle < 0 || handle >= SM_MAX_BLOCKS) {
    return NULL;
  }
  return blocks[handle];
}

static int block_slot(void) {
  int handle;
  for (handle = 0; handle < SM_MAX_BLOCKS; handle++) {
    if (blocks[handle] == NULL) {
      return handle;
    }
  }
  return -1;
}

static void channel_reset(sm_block *block) {
  memcpy(block->rx, block->sent, sizeof(block->rx));
  memset(block->state, SM_ROW_OK, sizeof(block->state));
  memset(block->sync, 0, sizeof(block->sync));
  memset(block->flags, 0, sizeof(block->flags));
  block->miscorrect_count = 0;
  block->decoded = 0;
  memset(block->staged, 0, sizeof(block->staged));
  memset(block->replaced, 0, sizeof(block->replaced));
  block->replaced_count = 0;
  block->redecoded = 0;
}

int sm_block_new(int block_no) {
  uint64_t stream;
  sm_block *block;
  int handle;
  int k;

  sm_field_setup();
  handle = block_slot();
  if (handle < 0) {
    return -1;
  }
  block = (sm_block *)calloc(1, sizeof(sm_block));
  if (block == NULL) {
    return -1;
  }
  block->block_no = block_no;
  block->flag_limit = SM_FLAG_LIMIT_DEFAULT;

  // user data from the seed and block number alone, so it does not depend on call order
  stream = sm_random_mix(model_seed * 0x100000001b3ULL + (uint64_t)(uint32_t)block_no);
  for (k = 0; k < SM_USER_BYTES; k++) {
    if (k % 8 == 0) {
      stream = sm_random_mix(stream);
    }
    block->sent[k / SM_DATA_COLS][k % SM_DATA_COLS] = (uint8_t)(stream >> (8 * (k % 8)));
  }
  sm_encode_block(block->sent);
  channel_reset(block);
  blocks[handle] = block;
  return handle;
}

int sm_block_copy(int handle) {
  sm_block *source = sm_block_get(handle);
  int copy;

  if (source == NULL) {
    return -1;
  }
  copy = block_slot();
  if (copy < 0) {
    return -1;
  }
  blocks[copy] = (sm_block *)malloc(sizeof(sm_block));
  if (blocks[copy] == NULL) {
    return -1;
  }
  memcpy(blocks[copy], source, sizeof(sm_block));
  return copy;
}

void sm_block_free(int handle) {
  if (sm_block_get(handle) != NULL) {
    free(blocks[handle]);
    blocks[handle] = NULL;
  }
}

void sm_set_user(int handle, int k, int value) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || k < 0 || k >= SM_USER_BYTES) {
    return;
  }
  block->sent[k / SM_DATA_COLS][k % SM_DATA_COLS] = (uint8_t)value;
}

int sm_encode(int handle) {
  sm_block *block = sm_block_get(handle);
  uint8_t syn[SM_CSYN];
  uint8_t s1;
  uint8_t s2;
  int row;
  int col;
  int j;

  if (block == NULL) {
    return 0;
  }
  sm_encode_block(block->sent);
  channel_reset(block);

  // every row and column must be a codeword
  for (row = 0; row < SM_ROWS; row++) {
    sm_row_syndromes(block->sent[row], &s1, &s2);
    if (s1 != 0 || s2 != 0) {
      return 0;
    }
  }
  for (col = 0; col < SM_COLS; col++) {
    sm_col_syndromes((const uint8_t(*)[SM_COLS])block->sent, col, syn);
    for (j = 0; j < SM_CSYN; j++) {
      if (syn[j] != 0) {
        return 0;
      }
    }
  }
  return 1;
}

int sm_user_byte(int handle, int k) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || k < 0 || k >= SM_USER_BYTES) {
    return -1;
  }
  return block->sent[k / SM_DATA_COLS][k % SM_DATA_COLS];
}

static int in_range(int row, int col) {
  return row >= 0 && row < SM_ROWS && col >= 0 && col < SM_COLS;
}

int sm_sent_byte(int handle, int row, int col) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || !in_range(row, col)) {
    return -1;
  }
  return block->sent[row][col];
}

int sm_get_byte(int handle, int row, int col) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || !in_range(row, col)) {
    return -1;
  }
  return block->rx[row][col];
}

void sm_set_byte(int handle, int row, int col, int value) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL && in_range(row, col)) {
    block->rx[row][col] = (uint8_t)value;
  }
}

void sm_ch_add_error(int handle, int row, int col, int value) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL && in_range(row, col)) {
    block->rx[row][col] ^= (uint8_t)value;
  }
}

void sm_ch_flip_bit(int handle, int row, int col, int bit) {
  sm_ch_add_error(handle, row, col, 1 << (bit & 7));
}

int sm_ch_bsc(int handle, double flips_per_row, int track_mask, int row_first, int row_last) {
  sm_block *block = sm_block_get(handle);
  uint64_t threshold;
  double rate;
  int flipped = 0;
  int row;
  int bit;

  if (block == NULL || flips_per_row <= 0.0) {
    return 0;
  }
  rate = flips_per_row / (8.0 * SM_COLS);
  if (rate >= 1.0) {
    rate = 1.0;
  }

  // compare 53 random bits against the rate
  threshold = (uint64_t)(rate * 9007199254740992.0);
  for (row = row_first < 0 ? 0 : row_first; row <= row_last && row < SM_ROWS; row++) {
    if (((uint32_t)track_mask >> (row % SM_TRACKS) & 1U) == 0) {
      continue;
    }
    for (bit = 0; bit < 8 * SM_COLS; bit++) {
      if ((sm_random() >> 11) < threshold) {
        block->rx[row][bit / 8] ^= (uint8_t)(1 << (bit % 8));
        flipped++;
      }
    }
  }
  return flipped;
}

int sm_ch_dead_track(int handle, int track, int row_first) {
  sm_block *block = sm_block_get(handle);
  int replaced = 0;
  int row;
  int col;

  if (block == NULL || track < 0 || track >= SM_TRACKS) {
    return 0;
  }
  for (row = track; row < SM_ROWS; row += SM_TRACKS) {
    if (row < row_first) {
      continue;
    }
    for (col = 0; col < SM_COLS; col++) {
      block->rx[row][col] = (uint8_t)sm_random();
    }
    replaced++;
  }
  return replaced;
}

void sm_ch_sync_loss(int handle, int row, int flag) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL && row >= 0 && row < SM_ROWS) {
    block->sync[row] = (uint8_t)(flag != 0);
  }
}

void sm_ch_row_state(int handle, int row, int state) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL && row >= 0 && row < SM_ROWS && state >= SM_ROW_OK && state <= SM_ROW_MALFORMED) {
    block->state[row] = (uint8_t)state;
  }
}

int sm_row_sync(int handle, int row) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->sync[row];
}

int sm_row_state(int handle, int row) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  return block->state[row];
}

// Draw count distinct rows from first..last outside the avoided tracks, ascending.
static int pick_rows(int *rows, int count, int first, int last, int avoid_tracks) {
  int candidates[SM_ROWS];
  int available = 0;
  int row;
  int k;

  for (row = first; row <= last; row++) {
    if (((uint32_t)avoid_tracks >> (row % SM_TRACKS) & 1U) == 0) {
      candidates[available++] = row;
    }
  }
  if (count > available) {
    return 0;
  }

  // partial shuffle, then sort the chosen rows
  for (k = 0; k < count; k++) {
    int pick = k + sm_random_below(available - k);
    int swap = candidates[k];
    candidates[k] = candidates[pick];
    candidates[pick] = swap;
  }
  for (k = 0; k < count; k++) {
    int value = candidates[k];
    int place = k;
    while (place > 0 && rows[place - 1] > value) {
      rows[place] = rows[place - 1];
      place--;
    }
    rows[place] = value;
  }
  return 1;
}

static uint8_t random_nonzero(void) {
  return (uint8_t)(1 + sm_random_below(255));
}

int sm_ch_stall(int handle, int col_a, int col_b, int num_rows, int avoid_tracks) {
  sm_block *block = sm_block_get(handle);
  int rows[SM_ROWS];
  int k;

  if (block == NULL || col_a == col_b || col_a < 0 || col_b < 0 || col_a >= SM_COLS || col_b >= SM_COLS ||
      num_rows < 1) {
    return 0;
  }
  if (!pick_rows(rows, num_rows, 0, SM_ROWS - 1, avoid_tracks)) {
    return 0;
  }
  for (k = 0; k < num_rows; k++) {
    block->rx[rows[k]][col_a] ^= random_nonzero();
    block->rx[rows[k]][col_b] ^= random_nonzero();
  }
  return 1;
}

int sm_ch_miscorrect(int handle, int col, int avoid_tracks, int held, int with_ext) {
  sm_block *block = sm_block_get(handle);
  uint8_t column[SM_ROWS];
  uint8_t syn[SM_CSYN];
  uint8_t erase_rows[SM_CSYN];
  uint8_t err[SM_ROWS];
  int rows[33];
  int order[33];
  int count;
  int k;

  if (block == NULL || col < 0 || col >= SM_COLS || held < 0 || held > 32) {
    return 0;
  }

  // support of 33 rows, row 255 last when asked for
  count = with_ext ? 32 : 33;
  if (!pick_rows(rows, count, 0, SM_EXT_ROW - 1, avoid_tracks)) {
    return 0;
  }
  if (with_ext) {
    rows[32] = SM_EXT_ROW;
  }

  // The extended code is MDS with distance 33, so one nonzero byte and 32 erasures give a codeword of
  // weight exactly 33 on these rows.
  memset(column, 0, sizeof(column));
  column[rows[0]] = random_nonzero();
  sm_syndromes_col(column, syn);
  for (k = 0; k < 32; k++) {
    erase_rows[k] = (uint8_t)rows[k + 1];
  }
  if (!sm_col_decode(syn, 32, erase_rows, err)) {
    return 0;
  }
  for (k = 1; k < 33; k++) {
    column[rows[k]] = err[rows[k]];
    if (column[rows[k]] == 0) {
      return 0;
    }
  }

  // add all but the held rows, drawn at random
  for (k = 0; k < 33; k++) {
    order[k] = k;
  }
  for (k = 0; k < 33; k++) {
    int pick = k + sm_random_below(33 - k);
    int swap = order[k];
    order[k] = order[pick];
    order[pick] = swap;
  }
  for (k = held; k < 33; k++) {
    int row = rows[order[k]];
    block->rx[row][col] ^= column[row];
  }
  memcpy(block->miscorrect_rows, rows, sizeof(rows));
  block->miscorrect_count = 33;
  return 1;
}

int sm_ch_miscorrect_row(int handle, int index) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || index < 0 || index >= block->miscorrect_count) {
    return -1;
  }
  return block->miscorrect_rows[index];
}

int sm_ch_ext(int handle, int value) {
  sm_block *block = sm_block_get(handle);
  int col;
  if (block == NULL) {
    return 0;
  }
  for (col = 0; col < SM_COLS; col++) {
    block->rx[SM_EXT_ROW][col] ^= (uint8_t)value;
  }
  return 1;
}

int sm_erase_rows(int handle, int dead_mask, unsigned int *erase_map) {
  sm_block *block = sm_block_get(handle);
  uint32_t tracks = (uint32_t)dead_mask;
  int dead = 0;
  int eps = 0;
  int row;
  int track;

  memset(erase_map, 0, 8 * sizeof(unsigned int));
  if (block == NULL) {
    return -1;
  }
  for (track = 0; track < SM_TRACKS; track++) {
    dead += (int)(tracks >> track & 1U);
  }
  if (dead > 4) {
    tracks = 0;
  }
  for (row = 0; row < SM_ROWS; row++) {
    if ((tracks >> (row % SM_TRACKS) & 1U) != 0 || block->state[row] != SM_ROW_OK) {
      erase_map[row / 32] |= 1U << (row % 32);
      eps++;
    }
  }
  return eps;
}

// byte flags
void sm_ch_flag(int handle, int row, int col, int flag) {
  sm_block *block = sm_block_get(handle);
  if (block != NULL && in_range(row, col)) {
    block->flags[row][col] = (uint8_t)(flag != 0);
  }
}

int sm_flag(int handle, int row, int col) {
  sm_block *block = sm_block_get(handle);
  if (block == NULL || !in_range(row, col)) {
    return -1;
  }
  return block->flags[row][col];
}

void sm_ch_row_flags(int handle, int row, const unsigned int *flags) {
  sm_block *block = sm_block_get(handle);
  int col;
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return;
  }
  for (col = 0; col < SM_COLS; col++) {
    block->flags[row][col] = (uint8_t)(flags[col / 32] >> (col % 32) & 1U);
  }
}

int sm_row_flags(int handle, int row, unsigned int *flags) {
  sm_block *block = sm_block_get(handle);
  int count = 0;
  int col;
  memset(flags, 0, 6 * sizeof(unsigned int));
  if (block == NULL || row < 0 || row >= SM_ROWS) {
    return -1;
  }
  for (col = 0; col < SM_COLS; col++) {
    if (block->flags[row][col]) {
      flags[col / 32] |= 1U << (col % 32);
      count++;
    }
  }
  return count;
}

// random byte with at least two bits set, beyond the row filter's reach when it is wrong
static uint8_t multi_bit(void) {
  for (;;) {
    uint8_t value = (uint8_t)sm_random();
    if ((value & (value - 1)) != 0) {
      return value;
    }
  }
}

static void burst_byte(sm_block *block, int row, int col, int flag) {
  block->rx[row][col] ^= multi_bit();
  block->flags[row][col] = (uint8_t)flag;
}

int sm_ch_burst(int handle, int row, int col_first, int length, int flag_pct) {
  sm_block *block = sm_block_get(handle);
  int changed = 0;
  int k;
  if (block == NULL || row < 0 || row >= SM_ROWS || col_first < 0 || col_first >= SM_COLS) {
    return 0;
  }
  for (k = 0; k < length && k < SM_COLS; k++) {
    burst_byte(block, row, (col_first + k) % SM_COLS, sm_random_below(100) < flag_pct);
    changed++;
  }
  return changed;
}

int sm_ch_flag_bursts(int handle, int bursts, int len_min, int len_max, int flag_pct, int avoid_tracks) {
  int changed = 0;
  int rows[1];
  int k;
  if (sm_block_get(handle) == NULL || len_min < 1 || len_max < len_min) {
    return 0;
  }
  for (k = 0; k < bursts; k++) {
    int length;
    if (!pick_rows(rows, 1, 0, SM_ROWS - 1, avoid_tracks)) {
      return changed;
    }
    length = len_min + sm_random_below(len_max - len_min + 1);
    changed += sm_ch_burst(handle, rows[0], sm_random_below(SM_COLS), length, flag_pct);
  }
  return changed;
}

int sm_ch_false_flags(int handle, int count, int avoid_tracks) {
  sm_block *block = sm_block_get(handle);
  int set = 0;
  int tries;
  if (block == NULL) {
    return 0;
  }
  for (tries = 0; set < count && tries < 100 * (count + 1); tries++) {
    int row = sm_random_below(SM_ROWS);
    int col = sm_random_below(SM_COLS);
    if (((uint32_t)avoid_tracks >> (row % SM_TRACKS) & 1U) != 0 || block->flags[row][col] ||
        block->rx[row][col] != block->sent[row][col]) {
      continue;
    }
    block->flags[row][col] = 1;
    set++;
  }
  return set;
}

// Burst rows on distinct tracks, each row hit except on one random run of columns, so that every column
// carries min..max wrong bytes. Per column a few errors stay unflagged and a few good bytes are flagged,
// within the flag budget and the column code's reach (2v + erasures <= 32).
int sm_ch_flag_spread(int handle, int min_per_col, int max_per_col, int unflagged_max, int false_max, int budget,
                      int avoid_tracks) {
  sm_block *block = sm_block_get(handle);
  int tracks[SM_TRACKS];
  int rows[SM_ROWS];
  int gap_first[SM_ROWS];
  int gap_length[SM_ROWS];
  uint8_t hit[SM_ROWS][SM_COLS];
  int live = 0;
  int gap_max;
  int changed = 0;
  int attempt;
  int track;
  int col;
  int k;

  if (block == NULL || min_per_col < 1 || max_per_col < min_per_col || max_per_col > budget || budget > 32) {
    return 0;
  }
  for (track = 0; track < SM_TRACKS; track++) {
    if (((uint32_t)avoid_tracks >> track & 1U) == 0) {
      tracks[live++] = track;
    }
  }
  if (live == 0 || max_per_col > SM_ROWS - (SM_TRACKS - live) * 8) {
    return 0;
  }

  // rows spread over the live tracks, one per track before any track takes a second
  for (k = live - 1; k > 0; k--) {
    int pick = sm_random_below(k + 1);
    int swap = tracks[k];
    tracks[k] = tracks[pick];
    tracks[pick] = swap;
  }
  for (k = 0; k < max_per_col; k++) {
    int row;
    int again;
    do {
      row = tracks[k % live] + SM_TRACKS * sm_random_below(SM_ROWS / SM_TRACKS);
      again = 0;
      for (int other = 0; other < k; other++) {
        again |= rows[other] == row;
      }
    } while (again);
    rows[k] = row;
  }

  // runs of columns left out, drawn again until every column is hit often enough
  gap_max = SM_COLS * (max_per_col - min_per_col) / max_per_col;
  for (attempt = 0; attempt < 1000; attempt++) {
    int short_col = 0;
    memset(hit, 0, sizeof(hit));
    for (k = 0; k < max_per_col; k++) {
      gap_first[k] = sm_random_below(SM_COLS);
      gap_length[k] = sm_random_below(gap_max + 1);
      for (col = 0; col < SM_COLS; col++) {
        int offset = (col - gap_first[k] + SM_COLS) % SM_COLS;
        hit[rows[k]][col] = (uint8_t)(offset >= gap_length[k]);
      }
    }
    for (col = 0; col < SM_COLS; col++) {
      int count = 0;
      for (k = 0; k < max_per_col; k++) {
        count += hit[rows[k]][col];
      }
      short_col |= count < min_per_col;
    }
    if (!short_col) {
      break;
    }
  }
  if (attempt == 1000) {
    return 0;
  }

  // errors, then the flags of each column
  for (col = 0; col < SM_COLS; col++) {
    int wrong[32];
    int count = 0;
    int unflagged = sm_random_below(unflagged_max + 1);
    int false_flags = sm_random_below(false_max + 1);
    for (k = 0; k < max_per_col; k++) {
      if (hit[rows[k]][col]) {
        wrong[count++] = rows[k];
        burst_byte(block, rows[k], col, 1);
        changed++;
      }
    }
    if (unflagged > count) {
      unflagged = count;
    }
    while (false_flags > 0 && (count - unflagged + false_flags > budget || count + unflagged + false_flags > 32)) {
      false_flags--;
    }
    while (unflagged > 0 && count + unflagged + false_flags > 32) {
      unflagged--;
    }
    for (k = 0; k < unflagged; k++) {
      int pick = k + sm_random_below(count - k);
      int swap = wrong[k];
      wrong[k] = wrong[pick];
      wrong[pick] = swap;
      block->flags[wrong[k]][col] = 0;
    }
    for (k = 0; k < false_flags;) {
      int row = sm_random_below(SM_ROWS);
      if (block->flags[row][col] || block->rx[row][col] != block->sent[row][col] ||
          ((uint32_t)avoid_tracks >> (row % SM_TRACKS) & 1U) != 0) {
        continue;
      }
      block->flags[row][col] = 1;
      k++;
    }
  }
  return changed;
}

// long decodes

// random byte with three or more bits set, which the row filter never applies
static uint8_t heavy_byte(void) {
  for (;;) {
    uint8_t value = (uint8_t)sm_random();
    if (!sm_weight_ok(value)) {
      return value;
    }
  }
}

static void shuffle(int *items, int count) {
  int k;
  for (k = count - 1; k > 0; k--) {
    int pick = sm_random_below(k + 1);
    int swap = items[k];
    items[k] = items[pick];
    items[pick] = swap;
  }
}

// Check every state of a row that still holds two or more errors. Its errors leave in chain order,
// and a row solve of such a state must never be applied, so it may not locate a chain column with
// a value that passes the filter. Anchored columns are safe.
static int row_states_safe(const uint8_t *errors, const int *position) {
  int order[SM_COLS];
  int count = 0;
  int first;
  int col;
  int k;

  // list the errors by chain position
  for (col = 0; col < SM_COLS; col++) {
    if (errors[col] != 0) {
      int place = count++;
      while (place > 0 && position[order[place - 1]] > position[col]) {
        order[place] = order[place - 1];
        place--;
      }
      order[place] = col;
    }
  }

  // solve each suffix of two or more errors
  for (first = 0; first + 1 < count; first++) {
    uint8_t row[SM_COLS];
    uint8_t s1;
    uint8_t s2;
    int located;
    int value;
    memset(row, 0, sizeof(row));
    for (k = first; k < count; k++) {
      row[order[k]] = errors[order[k]];
    }
    sm_row_syndromes(row, &s1, &s2);
    if (sm_row_solve(s1, s2, &located, &value) && position[located] >= 0 && sm_weight_ok(value)) {
      return 0;
    }
  }
  return 1;
}

// Staircase of links chain columns at eps 0. Column k of the chain carries 16 heavy errors and one
// single-bit error in its link row, one too many for the column code. The link row of column k also
// carries a heavy error of column k - 1, so the row pass frees column k only after column k - 1 has
// been decoded, and each link costs a row pass and a column pass. The avoided tracks stay exact, and
// exact_per_track rows of every other track too, so that the detector keeps every track live.
int sm_ch_long_decode(int handle, int links, int exact_per_track, int avoid_tracks) {
  return sm_ch_long_decode_erased(handle, links, exact_per_track, avoid_tracks, 0);
}

// The same staircase with the rows of erased_tracks, a subset of the avoided tracks, written over
// with random bytes, so the block is decoded at eps = 8 per erased track. A chain column then carries
// (32 - eps) / 2 heavy errors, and every column decode of a link also fills the erased rows, which
// go on the row list. The erased bytes of the chain columns are heavy and drawn from the last link
// back, so that no state of an erased row can be miscorrected by a row solve.
int sm_ch_long_decode_erased(int handle, int links, int exact_per_track, int avoid_tracks, int erased_tracks) {
  sm_block *block = sm_block_get(handle);
  static uint8_t errors[SM_ROWS][SM_COLS];
  int position[SM_COLS];
  int columns[SM_COLS];
  int rows[SM_ROWS];
  int link_of[SM_ROWS];
  int load[SM_ROWS];
  int row_count = 0;
  int per_track;
  int track;
  int row;
  int col;
  int k;
  int copy;
  int h;
  int ok;
  int eps = 0;
  int heavy_count;

  per_track = SM_ROWS / SM_TRACKS - exact_per_track;
  if (block == NULL || links < 1 || per_track < 1 || exact_per_track < 1) {
    return 0;
  }

  // erased tracks must be avoided ones, and the extension row stays out of E
  for (track = 0; track < SM_TRACKS; track++) {
    if (((uint32_t)erased_tracks >> track & 1U) != 0) {
      eps += SM_ROWS / SM_TRACKS;
    }
  }
  heavy_count = (SM_CSYN - eps) / 2;
  if (((uint32_t)erased_tracks & ~(uint32_t)avoid_tracks) != 0 || (erased_tracks >> (SM_EXT_ROW % SM_TRACKS) & 1) != 0 ||
      heavy_count < 1) {
    return 0;
  }

  // draw the error rows of each track, never the extension row
  for (track = 0; track < SM_TRACKS; track++) {
    int candidates[SM_ROWS / SM_TRACKS];
    int available = 0;
    if (((uint32_t)avoid_tracks >> track & 1U) != 0) {
      continue;
    }
    for (row = track; row < SM_EXT_ROW; row += SM_TRACKS) {
      candidates[available++] = row;
    }
    shuffle(candidates, available);
    for (k = 0; k < per_track && k < available; k++) {
      rows[row_count++] = candidates[k];
    }
  }
  if (links + heavy_count > row_count) {
    return 0;
  }

  // chain columns and link rows
  for (col = 0; col < SM_COLS; col++) {
    columns[col] = col;
    position[col] = -1;
  }
  shuffle(columns, SM_COLS);
  for (k = 0; k < links; k++) {
    position[columns[k]] = k;
  }
  shuffle(rows, row_count);
  for (row = 0; row < SM_ROWS; row++) {
    link_of[row] = -1;
    load[row] = 0;
  }
  for (k = 0; k < links; k++) {
    link_of[rows[k]] = k;
  }
  memset(errors, 0, sizeof(errors));

  // place the single-bit errors and the heavy error that ties each link row to the column before
  for (k = 0; k < links; k++) {
    errors[rows[k]][columns[k]] = (uint8_t)(1 << sm_random_below(8));
    load[rows[k]]++;
    if (k > 0) {
      errors[rows[k]][columns[k - 1]] = heavy_byte();
      load[rows[k]]++;
    }
  }

  // Fill the heavy errors from the last column back, on the least loaded rows. A link row only takes
  // errors of columns ahead of its own link, or it would hold its link back.
  for (k = links - 1; k >= 0; k--) {
    int choice[SM_ROWS];
    int choices = 0;
    int needed = k + 1 < links ? heavy_count - 1 : heavy_count;
    for (int index = 0; index < row_count; index++) {
      row = rows[index];
      if (errors[row][columns[k]] == 0 && (link_of[row] < 0 || link_of[row] > k + 1)) {
        choice[choices++] = row;
      }
    }
    if (choices < needed) {
      return 0;
    }
    shuffle(choice, choices);
    for (int first = 1; first < choices; first++) {
      int value = choice[first];
      int place = first;
      while (place > 0 && load[choice[place - 1]] > load[value]) {
        choice[place] = choice[place - 1];
        place--;
      }
      choice[place] = value;
    }
    for (int index = 0; index < needed; index++) {
      errors[choice[index]][columns[k]] = heavy_byte();
      load[choice[index]]++;
    }
  }

  // draw the heavy values of a row again until no state of it can be miscorrected
  for (int index = 0; index < row_count; index++) {
    int tries = 0;
    row = rows[index];
    while (!row_states_safe(errors[row], position)) {
      if (++tries > 1000) {
        return 0;
      }
      for (col = 0; col < SM_COLS; col++) {
        if (errors[row][col] != 0 && !sm_weight_ok(errors[row][col])) {
          errors[row][col] = heavy_byte();
        }
      }
    }
  }

  // random bytes over the erased rows, heavy ones on the chain columns
  for (row = 0; row < SM_EXT_ROW; row++) {
    if (((uint32_t)erased_tracks >> (row % SM_TRACKS) & 1U) == 0) {
      continue;
    }
    for (col = 0; col < SM_COLS; col++) {
      errors[row][col] = position[col] < 0 ? (uint8_t)sm_random() : 0;
    }
    for (k = links - 1; k >= 0; k--) {
      uint8_t state[SM_COLS];
      uint8_t s1;
      uint8_t s2;
      int located;
      int value;
      int tries = 0;
      do {
        if (++tries > 1000) {
          return 0;
        }
        errors[row][columns[k]] = heavy_byte();
        memset(state, 0, sizeof(state));
        for (int later = k; later < links; later++) {
          state[columns[later]] = errors[row][columns[later]];
        }
        sm_row_syndromes(state, &s1, &s2);
      } while (sm_row_solve(s1, s2, &located, &value) && position[located] >= 0 && sm_weight_ok(value));
    }
  }

  for (row = 0; row < SM_ROWS; row++) {
    for (col = 0; col < SM_COLS; col++) {
      block->rx[row][col] ^= errors[row][col];
    }
  }

  // decode a copy, which must end clean after every link
  h = 2 * links + 2;
  copy = sm_block_copy(handle);
  if (copy < 0) {
    return 0;
  }
  sm_decode_mask(copy, erased_tracks, 350, 33, 0);
  ok = sm_clean(copy) == 1 && sm_bytes_wrong(copy) == 0 && sm_h(copy) == h && sm_pp_rounds(copy) == 0;
  sm_block_free(copy);
  return ok ? h : 0;
}
