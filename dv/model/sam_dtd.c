// Dead-track detector
#include <string.h>

#include "sam_model_int.h"

static int window_rows = 32;
static int dead_threshold = 0;
static int live_threshold = 4;
static int track_seen[SM_TRACKS];
static int track_exact[SM_TRACKS];
static int track_dead[SM_TRACKS];

void sm_dtd_config(int window, int dead_thr, int live_thr) {
  window_rows = window < 1 ? 1 : (window > 4096 ? 4096 : window);
  dead_threshold = dead_thr;
  live_threshold = live_thr;
  memset(track_seen, 0, sizeof(track_seen));
  memset(track_exact, 0, sizeof(track_exact));
}

void sm_dtd_reset(int window, int dead_thr, int live_thr) {
  sm_dtd_config(window, dead_thr, live_thr);
  memset(track_dead, 0, sizeof(track_dead));
}

void sm_dtd_row(int track, int exact) {
  if (track < 0 || track >= SM_TRACKS) {
    return;
  }
  track_seen[track]++;
  track_exact[track] += exact != 0;
  if (track_seen[track] < window_rows) {
    return;
  }

  // judge the window, then start the next one
  if (!track_dead[track] && track_exact[track] <= dead_threshold) {
    track_dead[track] = 1;
  } else if (track_dead[track] && track_exact[track] >= live_threshold) {
    track_dead[track] = 0;
  }
  track_seen[track] = 0;
  track_exact[track] = 0;
}

void sm_dtd_close_missing(const unsigned int *row_map) {
  int row;
  for (row = 0; row < SM_ROWS; row++) {
    if ((row_map[row / 32] >> (row % 32) & 1U) != 0) {
      sm_dtd_row(row % SM_TRACKS, 0);
    }
  }
}

int sm_dtd_mask(void) {
  uint32_t mask = 0;
  int track;
  for (track = 0; track < SM_TRACKS; track++) {
    if (track_dead[track]) {
      mask |= 1U << track;
    }
  }
  return (int)mask;
}

int sm_dtd_exact(int track) {
  return track < 0 || track >= SM_TRACKS ? -1 : track_exact[track];
}

int sm_dtd_seen(int track) {
  return track < 0 || track >= SM_TRACKS ? -1 : track_seen[track];
}
