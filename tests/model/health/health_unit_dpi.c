/*
 * DPI-C references of the puf_health unit benches: the repetition, window
 * (proportion and screen rate) and stuck-group rules of the online monitor
 * specification section 5, one counted word or event at a time, written from
 * that text (the cycle model has no per-test entry points); the CRC-32 step
 * is the cycle model's. The benches add the pipeline timing of section 14.
 */
#include <stdint.h>

#include "health_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---- repetition count (section 5.1) ---------------------------------- */

static uint32_t run_len;
static int run_bit;
static uint64_t run_bits_seen;
static uint32_t run_max;

void hu_run_reset(void) {
  run_len = 0;
  run_bit = 0;
  run_bits_seen = 0;
}

void hu_run_clear_stats(void) { run_max = 0; }

int hu_run_max(void) { return (int)run_max; }

/* One counted word; returns bit 0 fail, bit 1 window. */
int hu_run_word(int data, int cutoff) {
  int fail = 0;
  int window;
  int b;
  for (b = 0; b < 32; b++) {
    int bit = (int)(((uint32_t)data >> b) & 1u);
    if (run_len > 0 && bit == run_bit) {
      if (run_len < 65535u) run_len++;
    } else {
      run_len = 1;
      run_bit = bit;
    }
    if (run_len > run_max) run_max = run_len;
    if (run_len >= (uint32_t)cutoff) fail = 1;
  }
  window = run_bits_seen < (uint64_t)(uint32_t)cutoff &&
           run_bits_seen + 32 >= (uint64_t)(uint32_t)cutoff;
  run_bits_seen += 32;
  return fail | (window << 1);
}

/* ---- windows (sections 5.2 and 5.4) ---------------------------------- */

static uint32_t win_ones;
static uint32_t win_steps;
static uint32_t win_last;
static uint32_t win_min = HM_COUNT_NONE;
static uint32_t win_max;

void hu_win_reset(void) {
  win_ones = 0;
  win_steps = 0;
}

void hu_win_clear_stats(void) {
  win_last = 0;
  win_min = HM_COUNT_NONE;
  win_max = 0;
}

/* Statistics as health_win_stats_t: max[50:34], min[33:17], last[16:0]. */
long long hu_win_stats(void) {
  return (long long)(((uint64_t)win_max << 34) | ((uint64_t)win_min << 17) | win_last);
}

/* One step adding the ones of data (width bits); log2 steps per window.
   Returns bit 0 fail, bit 1 window. */
int hu_win_step(int data, int width, int log2_steps, int low, int high) {
  uint32_t mask = width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u);
  uint32_t bits = (uint32_t)data & mask;
  uint32_t count;
  int fail;
  while (bits) {
    win_ones += bits & 1u;
    bits >>= 1;
  }
  win_steps++;
  if (win_steps != (1u << log2_steps)) return 0;
  count = win_ones;
  win_ones = 0;
  win_steps = 0;
  fail = count < (uint32_t)low || count > (uint32_t)high;
  win_last = count;
  if (count < win_min) win_min = count;
  if (count > win_max) win_max = count;
  return fail | 2;
}

/* ---- stuck response (section 5.3) ------------------------------------ */

static int grp_open;
static uint32_t grp_crc;
static uint32_t grp_len;
static int grp_prev_valid;
static uint32_t grp_prev_crc;
static uint32_t grp_prev_len;
static uint32_t grp_repeat;
static uint32_t grp_groups;
static uint32_t grp_max_repeat;

void hu_grp_reset(void) {
  grp_open = 0;
  grp_crc = HM_CRC_INIT;
  grp_len = 0;
  grp_prev_valid = 0;
  grp_prev_crc = 0;
  grp_prev_len = 0;
  grp_repeat = 0;
  grp_groups = 0;
}

void hu_grp_clear_stats(void) { grp_max_repeat = 0; }

int hu_grp_max_repeat(void) { return (int)grp_max_repeat; }

/* One counted word with its first and last flags; K the repeat limit.
   Returns bit 0 fail, bit 1 window. */
int hu_grp_word(int data, int first, int last, int repeat_limit) {
  int result = 0;
  if (first) {
    grp_open = 1;
    grp_crc = HM_CRC_INIT;
    grp_len = 0;
  }
  if (!grp_open) return 0;
  grp_crc = hm_crc32_word(grp_crc, (uint32_t)data);
  if (grp_len < 65535u) grp_len++;
  if (!last) return 0;
  grp_open = 0;
  if (grp_prev_valid && grp_crc == grp_prev_crc && grp_len == grp_prev_len) {
    if (grp_repeat < 255u) grp_repeat++;
  } else {
    grp_repeat = 1;
  }
  grp_prev_crc = grp_crc;
  grp_prev_len = grp_len;
  grp_prev_valid = 1;
  if (grp_groups < 255u) {
    grp_groups++;
    if (grp_groups == (uint32_t)repeat_limit) result |= 2;
  }
  if (grp_repeat >= (uint32_t)repeat_limit) result |= 1;
  if (grp_repeat > grp_max_repeat) grp_max_repeat = grp_repeat;
  return result;
}

#ifdef __cplusplus
}
#endif
