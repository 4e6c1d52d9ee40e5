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
