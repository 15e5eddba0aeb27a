/*
 * Reference model of puf_selftest (puf_selftest built-in self-test
 * specification, sections 5 to 12): challenge generator, evaluation list,
 * the five tests with their counts and verdicts, errors, the result RAM, the
 * register view and the cycle timeline of a run.
 */
#ifndef ST_MODEL_H
#define ST_MODEL_H

#include <stdint.h>

#include "st_fault.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ST_N_TESTS 5
#define ST_TEST_TIMING 0
#define ST_TEST_BIAS 1
#define ST_TEST_CONS 2
#define ST_TEST_DELAY 3
#define ST_TEST_STAGE 4
#define ST_TEST_NONE 7

/* Error codes (section 8). */
enum {
  ST_ERR_NONE = 0,
  ST_ERR_MACRO_TIMEOUT = 1,
  ST_ERR_MACRO_STUCK = 2,
  ST_ERR_CONFLICT = 3,
  ST_ERR_ABORTED = 4
};

/* Register offsets (section 11.2). */
#define ST_ADR_ID 0x000u
#define ST_ADR_PARAM 0x004u
#define ST_ADR_CTRL 0x010u
#define ST_ADR_STATUS 0x014u
#define ST_ADR_IRQ_STATUS 0x018u
#define ST_ADR_IRQ_ENABLE 0x01Cu
#define ST_ADR_TEST_EN 0x020u
#define ST_ADR_EVAL_COUNT 0x024u
#define ST_ADR_SEED0 0x030u
#define ST_ADR_TIMING_CFG 0x040u
#define ST_ADR_BIAS_CFG 0x044u
#define ST_ADR_BIAS_LIMIT 0x048u
#define ST_ADR_CONS_CFG 0x04Cu
#define ST_ADR_CONS_LIMIT 0x050u
#define ST_ADR_DELAY_CFG 0x054u
#define ST_ADR_DELAY_LIMIT 0x058u
#define ST_ADR_STAGE_CFG 0x05Cu
#define ST_ADR_TIMING_COUNT 0x060u
#define ST_ADR_BIAS_COUNT 0x064u
#define ST_ADR_CONS_COUNT 0x068u
#define ST_ADR_DELAY_COUNT 0x06Cu
#define ST_ADR_STAGE_COUNT 0x070u
#define ST_ADR_RESULT 0x800u
#define ST_ID_VALUE 0x53540100u

/* The configuration registers, as fields (section 11.2). */
typedef struct {
  int n;
  int eval_cycles;
  uint32_t test_en;
  uint32_t seed[4]; /* SEED0 .. SEED3; SEED3 bit 31 is not stored */
  int log2k[ST_N_TESTS];
  int lat_min, lat_max;
  int bias_low, bias_high;
  int cons_max;
  int delay_margin, delay_low, delay_high;
  int stage_first, stage_floor;
} st_cfg_t;

/* One evaluation of the run's list (section 5.4). */
typedef struct {
  pm_vec_t chal;
  int dsel;
  int test;
  int stage;  /* STAGE: the stage; else 0 */
  int second; /* DELAY and STAGE: the second evaluation of a pair */
} st_eval_t;

typedef struct {
  st_cfg_t cfg;
  long num_evals;
  st_eval_t *evals;
} st_plan_t;

/* What a run leaves readable, and its timeline. */
typedef struct {
  int err;
  int err_test;
  long eval_count; /* results taken */
  long stop_eval;  /* evaluation that caused a macro error, else -1 */
  uint32_t cause;  /* CAUSE bits, valid without error */
  uint32_t run_en;
  int pass, fail;
  int release_blocked; /* done stuck high: the run never ends (5.6) */
  int lat_min_seen, lat_max_seen;
  int ones;
  int bad;
  int unrel0, unrel1;
  int stage_failed, stage_first_failed;
  uint32_t result[PM_MAX_N]; /* RESULT words of this run */
  /*
   * Timeline in edges counted from the START acceptance edge A = 0 with the
   * acquire edge E given: launch edge and result cycle of each evaluation
   * taken or stopped, the latch edge of an error, and R (-1: never).
   */
  long *launch_edge;
  long *valid_cycle;
  long num_timeline;
  long latch_edge;
  long end_edge;
  int max_period; /* largest launch-to-launch distance in cycles */
} st_result_t;

void st_cfg_reset(st_cfg_t *cfg, int n, int eval_cycles);
int st_cfg_k(const st_cfg_t *cfg, int test);
int st_seed_zero(const st_cfg_t *cfg);

/* Register encoders and decoders (section 11.2). */
uint32_t st_cfg_reg(const st_cfg_t *cfg, uint32_t adr);
/* applies a write; returns 0, or 1 when the write is refused (11.3) */
int st_cfg_write(st_cfg_t *cfg, uint32_t adr, uint32_t data);

/* Generator of section 6: the challenges of a run, in order. */
typedef struct {
  uint8_t bits[127]; /* the last 127 sequence bits, ring */
  int head;          /* index of s(m) */
} st_gen_t;

void st_gen_load(st_gen_t *g, const uint32_t seed[4]);
int st_gen_bit(st_gen_t *g);
pm_vec_t st_gen_next(st_gen_t *g, int n);

/* Evaluation list of a run (section 5.4); 0 on success. */
int st_plan_build(st_plan_t *p, const st_cfg_t *cfg);
void st_plan_free(st_plan_t *p);

/*
 * Latency of each evaluation as the self-test sees it: k, ST_DONE_NEVER or
 * ST_DONE_STUCK. A k above EVAL_CYCLES+1 is a timeout.
 */
typedef int (*st_latency_fn)(void *ctx, long index);

/* Bench-side events of a run, in cycles after A (-1: none). */
typedef struct {
  long acquire_edge;  /* E; A + 2 with the controller idle */
  long abort_cycle;   /* the cycle an ABORT is seen (its acceptance edge) */
  long conflict_cycle;
  int done_stuck_at_start; /* done high from before the start */
  int pre_draws; /* controller evaluations on the macro before the first */
  int done_stays_high; /* a stuck done never falls again: no end (5.6) */
} st_events_t;

void st_events_none(st_events_t *ev);

/*
 * One run over the plan with the macro (faults included) and latencies.
 * The result owns its timeline arrays (st_result_free).
 */
void st_run(const st_plan_t *p, st_macro_t *macro, st_latency_fn latency,
            void *latency_ctx, const st_events_t *ev, st_result_t *res);
void st_result_free(st_result_t *res);

/* Register values after the run (11.4): STATUS, counts, RESULT[i]. */
uint32_t st_result_reg(const st_result_t *res, const st_cfg_t *cfg,
                       uint32_t adr);

const char *st_test_name(int test);

#ifdef __cplusplus
}
#endif

#endif
