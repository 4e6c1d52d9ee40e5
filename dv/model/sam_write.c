// Write path: host framing, verify and rewrite rules
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "sam_model_int.h"

#define WR_HOST_BEATS 2422
#define WR_MAX_BLOCKS 512
#define WR_QUEUE_MAX 4096
#define WR_MESSAGES 64
#define WR_SATURATE 1023
#define WR_DESC_LATENCY 200
#define WR_QUEUE_SLACK 32

// ---------------------------------------------------------------------------------------------
// Host framing

static uint8_t host_bytes[SM_USER_BYTES];
static int host_beat;
static int host_flags;
static int host_flags_of[SM_MAX_BLOCKS];

void sm_wr_host_reset(void) {
  memset(host_bytes, 0, sizeof(host_bytes));
  host_beat = 0;
  host_flags = 0;
}

int sm_wr_host_beats(void) {
  return host_beat;
}

int sm_wr_host_flags(int handle) {
  if (handle < 0 || handle >= SM_MAX_BLOCKS) {
    return 0;
  }
  return host_flags_of[handle];
}

// Close the open block into a new encoded model block
static int host_close(void) {
  int handle;
  int k;

  handle = sm_block_new(0);
  if (handle < 0) {
    return -1;
  }
  for (k = 0; k < SM_USER_BYTES; k++) {
    sm_set_user(handle, k, host_bytes[k]);
  }
  sm_encode(handle);
  if (handle < SM_MAX_BLOCKS) {
    host_flags_of[handle] = host_flags;
  }
  sm_wr_host_reset();
  return handle;
}

int sm_wr_host_beat(const unsigned int *data, int keep, int last) {
  int lane;

  // take the beat, zero where TKEEP is low
  for (lane = 0; lane < 16; lane++) {
    int value = (int)((data[lane / 4] >> (8 * (lane % 4))) & 0xFF);
    host_bytes[16 * host_beat + lane] = (uint8_t)(((keep >> lane) & 1) ? value : 0);
  }
  if ((keep & 0xFFFF) != 0xFFFF) {
    host_flags |= SM_WR_HOST_KEEP;
  }

  // block end at TLAST or at the last beat
  if (last && host_beat < WR_HOST_BEATS - 1) {
    host_flags |= SM_WR_HOST_SHORT;
    return host_close();
  }
  if (host_beat == WR_HOST_BEATS - 1) {
    if (!last) {
      host_flags |= SM_WR_HOST_LONG;
    }
    return host_close();
  }
  host_beat++;
  return -1;
}

// ---------------------------------------------------------------------------------------------
// Verify and rewrite rules

typedef struct {
  int number;
  int handle;
  int next_row;
  long long send_first;  // first beat of the latest row sent
  long long send_last;   // last beat of the latest row sent
  long long row255_first;
  long long row255_last;
  int sent255;
  long long timeout_at;  // 0 when no timeout is pending
  long long deadline_at; // 0 when none
  long long last_close;
  int closed_by_next;
  uint8_t verified[SM_ROWS];
  uint8_t verified_hi[SM_ROWS];
  uint8_t rewrites[SM_ROWS];
  long long sent_first[SM_ROWS];
  long long bad_at[SM_ROWS];
  int rewrites_done;
  int rewrites_open;     // rewrite presented, last beat not yet seen
  int sending_rewrite;
  long long end_slack;
  int vfy_bad_lo;
  int vfy_bad_hi;
  int ended;             // 0 open, 1 done, 2 full rewrite
  int reasons;
  long long t_end;
  int described;
  long long t_desc;
  int loose;             // an outcome depends on an unresolved race
} wr_block;

typedef struct {
  int block;
  int row;
  long long t;
  int maybe;
  int ghost;             // purged, still in place until the head passes it
  int closed;            // queued by a window close, may enter the queue later
} wr_entry;

static wr_block wblocks[WR_MAX_BLOCKS];
static int wblock_count;
static int wblock_first;   // oldest block without a descriptor
static wr_entry queue[WR_QUEUE_MAX];
static int queue_len;
static int enqueue_by_close;

static int cfg_retry = 3;
static long long cfg_timeout = 34880;
static long long cfg_deadline = 34880;
static long long cfg_margin = 48;
static int cfg_depth = 64;
static int trace;

static long long cnt_rewrites;
static long long cnt_vfy_bad_lo, cnt_vfy_bad_hi;
static long long cnt_ovf_lo, cnt_ovf_hi;
static long long cnt_discard_lo, cnt_discard_hi;
static long long cnt_full;
static long long cnt_blocks;
static long long cnt_host_err;
static long long cnt_done;
static long long cnt_retry_flags;
static long long cnt_deadline_flags;
static long long cnt_ovf_flags;
static long long cnt_requeued;
static long long cnt_maybe;
static long long wr_checks;

static char messages[WR_MESSAGES][256];
static int message_head;
static int message_count;
static char message_out[256];

static void complain(const char *format, ...) {
  va_list args;
  int slot;

  if (message_count == WR_MESSAGES) {
    return;
  }
  slot = (message_head + message_count) % WR_MESSAGES;
  va_start(args, format);
  vsnprintf(messages[slot], sizeof(messages[slot]), format, args);
  va_end(args);
  message_count++;
}

int sm_wr_messages(void) {
  return message_count;
}

const char *sm_wr_message(void) {
  if (message_count == 0) {
    return "";
  }
  memcpy(message_out, messages[message_head], sizeof(message_out));
  message_head = (message_head + 1) % WR_MESSAGES;
  message_count--;
  return message_out;
}

void sm_wr_trace(int level) {
  trace = level;
}

long long sm_wr_checks(void) {
  return wr_checks;
}

static int row_queued(int block, int row, int certain_only) {
  int i;
  for (i = 0; i < queue_len; i++) {
    if (queue[i].block == block && queue[i].row == row && !queue[i].ghost && (!certain_only || !queue[i].maybe)) {
      return 1;
    }
  }
  return 0;
}

static int queue_certain(void) {
  int i;
  int count = 0;
  for (i = 0; i < queue_len; i++) {
    count += !queue[i].maybe && !queue[i].ghost;
  }
  return count;
}

static void queue_remove(int index) {
  memmove(&queue[index], &queue[index + 1], (size_t)(queue_len - index - 1) * sizeof(wr_entry));
  queue_len--;
}

static void flag_block(int index, int reason, long long t) {
  wr_block *b = &wblocks[index];
  int i;

  if (b->ended == 2 && b->t_end == t) {
    b->reasons |= reason;
    return;
  }
  if (b->ended) {
    return;
  }
  b->ended = 2;
  b->reasons = reason;
  b->t_end = t;
  memcpy(b->verified_hi, b->verified, sizeof(b->verified));
  if (reason & SM_WR_OVERFLOW) cnt_ovf_flags++;
  if (reason & SM_WR_RETRY) cnt_retry_flags++;
  if (reason & SM_WR_DEADLINE) cnt_deadline_flags++;

  // purge its entries, which keep their place until the head passes them
  for (i = 0; i < queue_len; i++) {
    if (queue[i].block == index) {
      queue[i].ghost = 1;
    }
  }
}

static void check_done(int index, long long t) {
  wr_block *b = &wblocks[index];
  int row;

  if (b->ended) {
    return;
  }
  for (row = 0; row < SM_ROWS; row++) {
    if (!b->verified[row]) {
      return;
    }
  }
  b->ended = 1;
  b->t_end = t;
  memcpy(b->verified_hi, b->verified, sizeof(b->verified));
  cnt_done++;
  for (row = 0; row < queue_len; row++) {
    if (queue[row].block == index) {
      queue[row].ghost = 1;
    }
  }
}

// A row that must go into the queue. Returns 0 once the block is flagged.
static int enqueue(int index, int row, long long t, int maybe) {
  wr_block *b = &wblocks[index];

  if (b->rewrites[row] >= cfg_retry) {
    if (maybe) {
      b->loose = 1;
      return 1;
    }
    flag_block(index, SM_WR_RETRY, t);
    return 0;
  }
  if (queue_certain() >= cfg_depth) {
    if (maybe) {
      b->loose = 1;
      return 1;
    }
    cnt_ovf_lo++;
    cnt_ovf_hi++;
    flag_block(index, SM_WR_OVERFLOW, t);
    return 0;
  }
  if (queue_len + 1 > cfg_depth) {
    // the queue is full only when the uncertain entries are real
    b->loose = 1;
    cnt_ovf_hi++;
  }
  if (queue_len < WR_QUEUE_MAX) {
    queue[queue_len].block = index;
    queue[queue_len].row = row;
    queue[queue_len].t = t;
    queue[queue_len].maybe = maybe;
    queue[queue_len].ghost = 0;
    queue[queue_len].closed = enqueue_by_close;
    queue_len++;
  }
  if (maybe) cnt_maybe++;
  return 1;
}

// Window close: every row neither verified nor queued goes into the queue
static void close_window(int index, long long t, int by_timeout) {
  wr_block *b = &wblocks[index];
  int row;
  int remaining;
  int pending;
  int i;

  // a timer expiring while the block has entries can race with their sends
  pending = 0;
  for (i = 0; i < queue_len; i++) {
    pending |= queue[i].block == index && !queue[i].ghost;
  }
  b->last_close = t;
  for (row = 0; row < SM_ROWS; row++) {
    int maybe;
    if (b->ended) {
      // rows left over after a flag in this close may or may not count
      remaining = 0;
      for (; row < SM_ROWS; row++) {
        remaining += !b->verified[row] && !row_queued(index, row, 0);
      }
      b->vfy_bad_hi += remaining;
      cnt_vfy_bad_hi += remaining;
      return;
    }
    if (b->verified[row] || row_queued(index, row, 1)) {
      continue;
    }

    // a send close to the close may have come either side of it
    maybe = row_queued(index, row, 0) || b->sent_first[row] + cfg_margin >= t || (by_timeout && pending);
    if (trace) {
      printf("[%lld] model: block %d row %d queued at a %s close%s\n", t, b->number, row,
             by_timeout ? "timeout" : "stream", maybe ? ", uncertain" : "");
    }
    if (maybe) {
      b->vfy_bad_hi++;
      cnt_vfy_bad_hi++;
    } else {
      b->vfy_bad_lo++;
      b->vfy_bad_hi++;
      cnt_vfy_bad_lo++;
      cnt_vfy_bad_hi++;
      cnt_requeued++;
    }
    enqueue_by_close = 1;
    enqueue(index, row, t, maybe);
    enqueue_by_close = 0;
  }
}

// Slack of an entry before it must have gone ahead of new rows. The entries of a window close
// may enter the queue over the following cycles, so they get one cycle per row more.
static long long entry_slack(const wr_entry *entry) {
  return entry->closed ? WR_QUEUE_SLACK + SM_ROWS + cfg_margin : WR_QUEUE_SLACK;
}

// timeouts and deadlines up to cycle t
void sm_wr_advance(long long t) {
  int i;

  while (queue_len > 0 && queue[0].ghost) {
    queue_remove(0);
  }

  for (i = wblock_first; i < wblock_count; i++) {
    wr_block *b = &wblocks[i];
    if (b->described || b->ended) {
      continue;
    }
    if (b->deadline_at > 0 && t >= b->deadline_at) {
      // a timeout close just after the deadline may have come first
      if (b->timeout_at > 0 && b->timeout_at <= b->deadline_at + b->end_slack + cfg_margin) {
        int row;
        int open_rows = 0;
        for (row = 0; row < SM_ROWS; row++) {
          open_rows += !b->verified[row] && !row_queued(i, row, 0);
        }
        b->vfy_bad_hi += open_rows;
        cnt_vfy_bad_hi += open_rows;
        b->loose = 1;
      }
      flag_block(i, SM_WR_DEADLINE, b->deadline_at);
      continue;
    }
    if (b->timeout_at > 0 && t >= b->timeout_at) {
      long long at = b->timeout_at;
      b->timeout_at = 0;
      close_window(i, at, 1);
    }
  }
}

void sm_wr_reset(int retry, int timeout, int deadline, int margin) {
  int i;

  for (i = 0; i < wblock_count; i++) {
    if (wblocks[i].handle >= 0) {
      sm_block_free(wblocks[i].handle);
    }
  }
  memset(wblocks, 0, sizeof(wblocks));
  wblock_count = 0;
  wblock_first = 0;
  queue_len = 0;
  cfg_retry = retry < 1 ? 1 : retry;
  cfg_timeout = timeout < 4096 ? 4096 : timeout;
  cfg_deadline = deadline;
  cfg_margin = margin;
  cnt_rewrites = 0;
  cnt_vfy_bad_lo = cnt_vfy_bad_hi = 0;
  cnt_ovf_lo = cnt_ovf_hi = 0;
  cnt_discard_lo = cnt_discard_hi = 0;
  cnt_full = cnt_blocks = cnt_host_err = cnt_done = 0;
  cnt_retry_flags = cnt_deadline_flags = cnt_ovf_flags = 0;
  cnt_requeued = cnt_maybe = 0;
  sm_wr_host_reset();
}

void sm_wr_config(int retry, int timeout, int deadline, int margin) {
  cfg_retry = retry < 1 ? 1 : retry;
  cfg_timeout = timeout < 4096 ? 4096 : timeout;
  cfg_deadline = deadline;
  cfg_margin = margin;
}

// a new block seen at its row 0; the handle passes to the model
int sm_wr_block_start(int number, int handle) {
  wr_block *b;
  int row;

  if (wblock_count == WR_MAX_BLOCKS) {
    complain("write model: more than %d blocks", WR_MAX_BLOCKS);
    return -1;
  }
  b = &wblocks[wblock_count];
  memset(b, 0, sizeof(*b));
  b->number = number & 0xFFFF;
  b->handle = handle;
  b->end_slack = cfg_margin;
  for (row = 0; row < SM_ROWS; row++) {
    b->sent_first[row] = -1000000;
    b->bad_at[row] = -1000000;
  }
  return wblock_count++;
}

void sm_wr_set_handle(int index, int handle) {
  if (index >= 0 && index < wblock_count) {
    wblocks[index].handle = handle;
  }
}

int sm_wr_handle(int index) {
  return index >= 0 && index < wblock_count ? wblocks[index].handle : -1;
}

int sm_wr_blocks(void) {
  return wblock_count;
}

int sm_wr_pending(void) {
  return wblock_count - wblock_first;
}

// newest held block with this number, -1 when none
static int find_held(int number) {
  int i;
  for (i = wblock_count - 1; i >= wblock_first; i--) {
    if (wblocks[i].number == (number & 0xFFFF) && !wblocks[i].described) {
      return i;
    }
  }
  return -1;
}

int sm_wr_find(int number) {
  int i;
  for (i = wblock_count - 1; i >= 0; i--) {
    if (wblocks[i].number == (number & 0xFFFF)) {
      return i;
    }
  }
  return -1;
}

// A row seen on wr at its first beat, presented at t_first
int sm_wr_row_sent(int number, int row, int rewrite, long long t_first) {
  int index;
  wr_block *b;
  int i;
  int found;
  long long served_at;

  sm_wr_advance(t_first);
  index = find_held(number);
  if (index < 0) {
    complain("row %d of block %d sent%s, the block holds no slot", row, number,
             rewrite ? " as a rewrite" : "");
    return 0;
  }
  b = &wblocks[index];
  wr_checks++;

  if (!rewrite) {
    // queued rewrites go ahead of new rows
    for (i = 0; i < queue_len; i++) {
      if (!queue[i].maybe && !queue[i].ghost && queue[i].t + entry_slack(&queue[i]) < t_first) {
        complain("block %d: new row %d sent while block %d row %d has waited in the queue since %lld", number, row,
                 wblocks[queue[i].block].number, queue[i].row, queue[i].t);
        queue[i].maybe = 1;
        break;
      }
    }
    if (row != b->next_row) {
      complain("block %d: new row %d sent, row %d expected", number, row, b->next_row);
    }
    b->next_row = row + 1;
    if (row == SM_EXT_ROW) {
      b->sent255 = 1;
      b->row255_first = t_first;
      b->row255_last = t_first;
    }
  } else {
    if (b->ended == 2 && t_first > b->t_end + b->end_slack) {
      complain("block %d: row %d rewritten %lld cycles after the block was flagged for full rewrite",
               number, row, t_first - b->t_end);
    }

    // the entry it serves, certain entries first
    found = -1;
    for (i = 0; i < queue_len && found < 0; i++) {
      if (queue[i].block == index && queue[i].row == row && !queue[i].maybe && !queue[i].ghost) found = i;
    }
    for (i = 0; i < queue_len && found < 0; i++) {
      if (queue[i].block == index && queue[i].row == row && !queue[i].ghost) found = i;
    }
    for (i = 0; i < queue_len && found < 0 && b->ended == 1; i++) {
      if (queue[i].block == index && queue[i].row == row) found = i;
    }
    if (found < 0 && b->ended != 2 && !b->loose) {
      complain("block %d: row %d rewritten without a queued entry", number, row);
    }
    served_at = found >= 0 ? queue[found].t : -1;
    if (found >= 0) {
      // first in, first out among entries that are certain
      if (!queue[found].maybe && !queue[found].ghost) {
        for (i = 0; i < found; i++) {
          long long slack = queue[i].closed || queue[found].closed ? SM_ROWS + cfg_margin : cfg_margin;
          if (!queue[i].maybe && !queue[i].ghost && queue[i].t + slack < queue[found].t) {
            complain("block %d: rewrite of row %d queued at %lld went ahead of block %d row %d queued at %lld",
                     number, row, queue[found].t, wblocks[queue[i].block].number, queue[i].row, queue[i].t);
            break;
          }
        }
      }
      queue_remove(found);
    }

    // a close or a bad verify just before may also have queued it again
    if (((b->last_close > 0 && t_first <= b->last_close + cfg_margin && served_at < b->last_close) ||
         (t_first <= b->bad_at[row] + cfg_margin && served_at < b->bad_at[row])) &&
        !b->verified[row] && !b->ended) {
      enqueue(index, row, t_first, 1);
      b->vfy_bad_hi++;
      cnt_vfy_bad_hi++;
    }
    if (trace) {
      printf("[%lld] model: block %d row %d rewrite %d starts\n", t_first, number, row, b->rewrites[row] + 1);
    }
    if (b->rewrites[row] < 255) b->rewrites[row]++;
    b->rewrites_done++;
    b->rewrites_open++;
    cnt_rewrites++;
  }

  b->sent_first[row] = t_first;
  b->send_first = t_first;
  b->send_last = t_first;
  b->sending_rewrite = rewrite;
  b->timeout_at = 0;
  return 1;
}

// the last beat of the row in flight of a block, taken at t_last
void sm_wr_row_end(int number, long long t_last) {
  int index = find_held(number);
  wr_block *b;

  if (index < 0) {
    return;
  }
  b = &wblocks[index];
  b->send_last = t_last;
  if (b->sending_rewrite && b->rewrites_open > 0) {
    b->rewrites_open--;
  }
  if (b->next_row == SM_ROWS && b->row255_last == b->row255_first && b->send_first == b->row255_first) {
    b->row255_last = t_last;
    if (cfg_deadline > 0) {
      b->deadline_at = t_last + cfg_deadline;
    }
  }

  // the timeout runs from row 255 on
  if (!b->ended && b->sent255) {
    b->timeout_at = t_last + cfg_timeout;
  }
}

// The first beat of a verify row: a row of a block started two or more blocks later closes a window
void sm_wr_vfy_first(int number, long long t_first) {
  int i;
  int index;

  sm_wr_advance(t_first);
  index = find_held(number);
  if (index < 0) {
    return;
  }

  // count blocks in start order, so a jump in WR_BLOCK closes nothing early
  for (i = wblock_first; i + 2 <= index; i++) {
    wr_block *other = &wblocks[i];
    if (other->described || other->ended || other->closed_by_next) continue;
    if (trace) {
      printf("[%lld] model: verify row of block %d closes the window of block %d\n", t_first, number, other->number);
    }
    other->closed_by_next = 1;
    close_window(i, t_first, 0);
  }
}

// A verify row that ended at t. kind: 0 exact, 1 not exact or sync loss, 2 malformed.
// Returns 1 when the row met a held block, 0 when it is discarded, 2 when either may happen.
int sm_wr_vfy_row(int number, int row, int kind, long long t_first, long long t) {
  int index;
  int i;
  wr_block *b;

  sm_wr_advance(t);
  if (trace > 1) {
    printf("[%lld] model: verify row of block %d row %d kind %d, first beat at %lld\n", t, number, row, kind, t_first);
  }
  index = find_held(number);
  if (index < 0) {
    cnt_discard_lo++;
    cnt_discard_hi++;
    return 0;
  }
  b = &wblocks[index];
  if (row < 0 || row >= SM_ROWS) {
    return 1;
  }

  // an ended block may already have left its slot
  // an ended block may already have left its slot, and its counts stay
  if (b->ended) {
    cnt_discard_hi++;
    if (kind != 0) {
      cnt_vfy_bad_hi++;
    }
    return 2;
  }

  if (b->verified[row]) {
    return 1;
  }
  if (kind == 0) {
    b->verified[row] = 1;
    b->verified_hi[row] = 1;

    // an entry still queued for it may be sent or dropped
    for (i = 0; i < queue_len; i++) {
      if (queue[i].block == index && queue[i].row == row) queue[i].maybe = 1;
    }
    check_done(index, t);
    return 1;
  }
  if (trace) {
    printf("[%lld] model: block %d row %d verified bad (kind %d)\n", t, b->number, row, kind);
  }
  b->vfy_bad_lo++;
  b->vfy_bad_hi++;
  cnt_vfy_bad_lo++;
  cnt_vfy_bad_hi++;
  b->bad_at[row] = t;
  if (!row_queued(index, row, 1)) {
    // a rewrite that started just before may have left the queue after this row was judged
    int maybe = row_queued(index, row, 0) || (b->rewrites[row] > 0 && b->sent_first[row] + cfg_margin >= t);
    enqueue(index, row, t, maybe);
  }
  return 1;
}

// 1 when a verify row of the block ending at t is clear of its timeout and deadline
int sm_wr_quiet(int number, long long t) {
  int index = find_held(number);
  wr_block *b;
  long long slack;

  if (index < 0) {
    return 1;
  }
  b = &wblocks[index];
  if (b->ended) {
    return 1;
  }

  // Hold rows back while row 255 is due and DEADLINE is shorter than the margin, because the
  // deadline is then not yet armed but can fall inside the row's margin.
  if (cfg_deadline > 0 && cfg_deadline < cfg_margin + 3 * 12 && b->deadline_at == 0 && b->next_row >= SM_ROWS - 1) {
    return 0;
  }
  slack = cfg_margin + (b->send_last - b->send_first);
  if (b->timeout_at > 0 && t + slack >= b->timeout_at && t <= b->timeout_at + slack) {
    return 0;
  }
  if (b->deadline_at > 0) {
    long long span = cfg_margin + (b->row255_last - b->row255_first);
    if (t + span >= b->deadline_at && t <= b->deadline_at + span) {
      return 0;
    }
  }
  return 1;
}

static uint64_t beat_of(const unsigned int *words, int beat) {
  return (uint64_t)words[2 * beat] | ((uint64_t)words[2 * beat + 1] << 32);
}

// A write descriptor, 16 beats in 32 words, its first beat seen at t. Returns the block index.
int sm_wr_descriptor(const unsigned int *words, long long t) {
  uint64_t beat0 = beat_of(words, 0);
  wr_block *b;
  int index;
  int number = (int)(beat0 & 0xFFFF);
  int done = (int)((beat0 >> 16) & 1);
  int full = (int)((beat0 >> 17) & 1);
  int reasons = (int)((beat0 >> 18) & 7);
  int host = (int)((beat0 >> 21) & 7);
  int rewrites = (int)((beat0 >> 32) & 0x3FF);
  int vfy_bad = (int)((beat0 >> 48) & 0x3FF);
  int row;
  int lo;
  int hi;
  int want_host;
  uint64_t other;

  sm_wr_advance(t);
  wr_checks++;
  if (wblock_first >= wblock_count) {
    complain("write descriptor of block %d with no written block awaiting one", number);
    return -1;
  }
  index = wblock_first;
  b = &wblocks[index];

  // descriptors in block order
  if (number != b->number) {
    complain("write descriptor of block %d, block %d is next in order", number, b->number);
  }

  // a deadline may fall just short of the descriptor
  if (!b->ended && b->deadline_at > 0 && b->deadline_at <= t + cfg_margin) {
    flag_block(index, SM_WR_DEADLINE, b->deadline_at);
  }
  if (!b->ended) {
    int missing = 0;
    for (row = 0; row < SM_ROWS; row++) missing += !b->verified[row];
    complain("block %d: descriptor at %lld before the block ended (%d rows not verified, %d queued, row 255 %s)",
             b->number, t, missing, queue_len, b->sent255 ? "sent" : "not sent");
  } else if (!b->sent255) {
    complain("block %d: descriptor before its row 255 was sent", b->number);
  }

  // fields
  if (done != (b->ended == 1) || full != (b->ended == 2)) {
    complain("block %d: DONE %d FULL_REWRITE %d, model %s", b->number, done, full,
             b->ended == 1 ? "done" : b->ended == 2 ? "full rewrite" : "open");
  }
  if (b->ended == 2 && reasons != b->reasons && !b->loose) {
    complain("block %d: full rewrite reasons %d%d%d (OVERFLOW RETRY DEADLINE), model %d%d%d", b->number,
             reasons & 1, (reasons >> 1) & 1, (reasons >> 2) & 1, b->reasons & 1, (b->reasons >> 1) & 1,
             (b->reasons >> 2) & 1);
  }
  if (b->ended != 2 && reasons != 0) {
    complain("block %d: reason bits %d on a block that is not flagged", b->number, reasons);
  }
  want_host = b->handle >= 0 ? sm_wr_host_flags(b->handle) : 0;
  if (host != want_host) {
    complain("block %d: host framing flags %d (SHORT 1, LONG 2, KEEP 4), model %d", b->number, host,
             want_host);
  }
  if (!((beat0 >> 26) & 1)) {
    complain("block %d: WRITE bit clear", b->number);
  }
  other = beat0 & ~(0xFFFFULL | (0xFFULL << 16) | (1ULL << 26) | (0x3FFULL << 32) | (0x3FFULL << 48));
  if (other != 0) {
    complain("block %d: beat 0 has bits %016llx set outside its fields", b->number, (unsigned long long)other);
  }
  lo = b->rewrites_done - b->rewrites_open > WR_SATURATE ? WR_SATURATE : b->rewrites_done - b->rewrites_open;
  hi = b->rewrites_done > WR_SATURATE ? WR_SATURATE : b->rewrites_done;
  if (rewrites < lo || rewrites > hi) {
    complain("block %d: REWRITES %d, model %d", b->number, rewrites, b->rewrites_done);
  }
  lo = b->vfy_bad_lo > WR_SATURATE ? WR_SATURATE : b->vfy_bad_lo;
  hi = b->vfy_bad_hi > WR_SATURATE ? WR_SATURATE : b->vfy_bad_hi;
  if (vfy_bad < lo || vfy_bad > hi) {
    complain("block %d: VFY_BAD %d, model %d to %d", b->number, vfy_bad, lo, hi);
  }
  if (beat_of(words, 1) != 0) {
    complain("block %d: beat 1 is %016llx, not zero", b->number, (unsigned long long)beat_of(words, 1));
  }
  for (row = 0; row < SM_ROWS; row++) {
    int bit = (int)((beat_of(words, 2 + row / 64) >> (row % 64)) & 1);
    if ((bit && !b->verified_hi[row]) || (!bit && b->verified[row])) {
      complain("block %d: verified bit of row %d is %d, model %d%s", b->number, row, bit, b->verified[row],
               b->verified_hi[row] != b->verified[row] ? " or 1" : "");
      break;
    }
  }
  for (row = 6; row < 16; row++) {
    if (beat_of(words, row) != 0) {
      complain("block %d: beat %d is not zero", b->number, row);
      break;
    }
  }

  // once the blocks before it have left, an ended block's descriptor follows soon
  if (b->ended) {
    long long ready = b->t_end;
    if (b->row255_last > ready) ready = b->row255_last;

    // a rewrite already on wr at the end holds the descriptor until its last beat
    if (b->send_last > ready) ready = b->send_last;
    if (index > 0 && wblocks[index - 1].t_desc > ready) ready = wblocks[index - 1].t_desc;
    if (t > ready + WR_DESC_LATENCY) {
      complain("block %d: descriptor %lld cycles after the block ended (model end at %lld)", b->number, t - ready,
               b->t_end);
    }
  }

  b->described = 1;
  b->t_desc = t;
  cnt_blocks++;
  if (b->ended == 2) cnt_full++;
  if (want_host) cnt_host_err++;
  wblock_first++;
  return index;
}

// block state for the testbench
int sm_wr_block_info(int index, int which) {
  wr_block *b;
  if (index < 0 || index >= wblock_count) return -1;
  b = &wblocks[index];
  switch (which) {
    case 0: return b->number;
    case 1: return b->ended;
    case 2: return b->reasons;
    case 3: return b->rewrites_done;
    case 4: return b->vfy_bad_lo;
    case 5: return b->vfy_bad_hi;
    case 6: return b->described;
    case 7: return b->loose;
    case 8: return b->next_row;
    default: return -1;
  }
}

long long sm_wr_block_time(int index, int which) {
  wr_block *b;
  if (index < 0 || index >= wblock_count) return -1;
  b = &wblocks[index];
  switch (which) {
    case 0: return b->row255_first;
    case 1: return b->t_end;
    case 2: return b->t_desc;
    case 3: return b->deadline_at;
    default: return -1;
  }
}

// counters: lo when hi is 0, else the upper bound
long long sm_wr_count(int which, int hi) {
  switch (which) {
    case SM_WR_CNT_BLOCKS: return cnt_blocks;
    case SM_WR_CNT_REWRITES: return cnt_rewrites;
    case SM_WR_CNT_VFY_BAD: return hi ? cnt_vfy_bad_hi : cnt_vfy_bad_lo;
    case SM_WR_CNT_RWQ_OVF: return hi ? cnt_ovf_hi : cnt_ovf_lo;
    case SM_WR_CNT_FULL: return cnt_full;
    case SM_WR_CNT_DISCARD: return hi ? cnt_discard_hi : cnt_discard_lo;
    case SM_WR_CNT_HOST_ERR: return cnt_host_err;
    case SM_WR_CNT_DONE: return cnt_done;
    case SM_WR_CNT_RETRY_FLAGS: return cnt_retry_flags;
    case SM_WR_CNT_DEADLINE_FLAGS: return cnt_deadline_flags;
    case SM_WR_CNT_OVF_FLAGS: return cnt_ovf_flags;
    case SM_WR_CNT_REQUEUED: return cnt_requeued;
    case SM_WR_CNT_MAYBE: return cnt_maybe;
    case SM_WR_CNT_QUEUE: return queue_len;
    default: return -1;
  }
}
