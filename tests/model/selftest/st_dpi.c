/*
 * SystemVerilog DPI-C entry points of the self-test model and of its macro
 * fault layer. A bit [127:0] argument is four 32-bit svBitVecVal words, bit i
 * of the vector in bit i%32 of word i/32.
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "st_model.h"
#include "svdpi.h"

static pm_vec_t st_dpi_to_vec(const svBitVecVal *v, int n) {
  pm_vec_t out;
  pm_vec_t mask = pm_vec_mask(n);
  int k;
  pm_vec_clear(&out);
  for (k = 0; k < 4; k++) pm_vec_set_word(&out, k, (uint32_t)v[k]);
  out.w[0] &= mask.w[0];
  out.w[1] &= mask.w[1];
  return out;
}

#ifdef __cplusplus
extern "C" {
#endif

void *st_dpi_macro_new(int n, long long chip_seed, long long noise_seed,
                       double sigma_noise) {
  st_macro_t *m;
  if (n < 1 || n > PM_MAX_N) return NULL;
  m = (st_macro_t *)calloc(1, sizeof(st_macro_t));
  if (m == NULL) return NULL;
  st_macro_init(m, n, (uint64_t)chip_seed, (uint64_t)noise_seed, sigma_noise,
                NULL);
  return m;
}

void st_dpi_macro_fault(void *h, int dead_stage, int dead_value, int swap_r23,
                        int stuck_r2, int stuck_r3, int stuck_dsel,
                        double offset_r1, double offset_all) {
  st_macro_t *m = (st_macro_t *)h;
  if (m == NULL) return;
  m->fault.dead_stage = dead_stage;
  m->fault.dead_value = dead_value;
  m->fault.swap_r23 = swap_r23;
  m->fault.stuck_r2 = stuck_r2;
  m->fault.stuck_r3 = stuck_r3;
  m->fault.stuck_dsel = stuck_dsel;
  m->fault.offset_r1 = offset_r1;
  m->fault.offset_all = offset_all;
}

void st_dpi_macro_eval(void *h, const svBitVecVal *chal, int dsel,
                       svBit *healthy_r1, svBit *healthy_r2, svBit *healthy_r3,
                       svBit *faulty_r1, svBit *faulty_r2, svBit *faulty_r3) {
  st_macro_t *m = (st_macro_t *)h;
  pm_result_t healthy = {0, 0, 0};
  pm_result_t faulty = {0, 0, 0};
  if (m != NULL) {
    pm_vec_t c = st_dpi_to_vec(chal, m->delay.n);
    st_macro_eval(m, &c, dsel, &healthy, &faulty);
  }
  *healthy_r1 = (svBit)healthy.r1;
  *healthy_r2 = (svBit)healthy.r2;
  *healthy_r3 = (svBit)healthy.r3;
  *faulty_r1 = (svBit)faulty.r1;
  *faulty_r2 = (svBit)faulty.r2;
  *faulty_r3 = (svBit)faulty.r3;
}

void st_dpi_macro_free(void *h) { free(h); }

/* ---- the self-test model: configuration, one run, its results ---- */

typedef struct {
  st_cfg_t cfg;
  st_plan_t plan;
  int plan_valid;
  st_macro_t macro;
  uint64_t chip_seed, noise_seed;
  double sigma;
  st_fault_t fault;
  int *latency;
  long cap_latency;
  int default_latency;
  st_events_t events;
  st_result_t res;
  int have_res;
} st_dpi_model_t;

static int dpi_latency(void *ctx, long index) {
  st_dpi_model_t *m = (st_dpi_model_t *)ctx;
  if (index < m->cap_latency && m->latency[index] != 0) return m->latency[index];
  return m->default_latency;
}

void *st_dpi_model_new(int n, int eval_cycles) {
  st_dpi_model_t *m;
  if (n < 4 || n > PM_MAX_N) return NULL;
  m = (st_dpi_model_t *)calloc(1, sizeof(st_dpi_model_t));
  if (m == NULL) return NULL;
  st_cfg_reset(&m->cfg, n, eval_cycles);
  st_fault_none(&m->fault);
  st_events_none(&m->events);
  m->default_latency = eval_cycles + 1;
  m->sigma = 1.0;
  return m;
}

/* Register write as the block applies it: 1 when the field check refuses it. */
int st_dpi_cfg_write(void *h, int adr, int data) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return 1;
  m->plan_valid = 0;
  return st_cfg_write(&m->cfg, (uint32_t)adr, (uint32_t)data);
}

int st_dpi_cfg_read(void *h, int adr) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  return m != NULL ? (int)st_cfg_reg(&m->cfg, (uint32_t)adr) : 0;
}

void st_dpi_cfg_reset(void *h) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  st_cfg_reset(&m->cfg, m->cfg.n, m->cfg.eval_cycles);
  m->plan_valid = 0;
}

void st_dpi_model_macro(void *h, long long chip_seed, long long noise_seed,
                        double sigma, int dead_stage, int dead_value,
                        int swap_r23, int stuck_r2, int stuck_r3,
                        int stuck_dsel, double offset_r1, double offset_all) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  m->chip_seed = (uint64_t)chip_seed;
  m->noise_seed = (uint64_t)noise_seed;
  m->sigma = sigma;
  m->fault.dead_stage = dead_stage;
  m->fault.dead_value = dead_value;
  m->fault.swap_r23 = swap_r23;
  m->fault.stuck_r2 = stuck_r2;
  m->fault.stuck_r3 = stuck_r3;
  m->fault.stuck_dsel = stuck_dsel;
  m->fault.offset_r1 = offset_r1;
  m->fault.offset_all = offset_all;
}

/* Latencies as the macro model recorded them; 0 clears to the default. */
void st_dpi_clear_latency(void *h, int default_k) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  if (m->latency != NULL) memset(m->latency, 0, sizeof(int) * (size_t)m->cap_latency);
  m->default_latency = default_k;
}

void st_dpi_set_latency(void *h, int index, int k) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL || index < 0) return;
  if (index >= m->cap_latency) {
    long cap = m->cap_latency ? m->cap_latency : 1024;
    int *grown;
    while (cap <= index) cap *= 2;
    grown = (int *)realloc(m->latency, sizeof(int) * (size_t)cap);
    if (grown == NULL) return;
    memset(grown + m->cap_latency, 0, sizeof(int) * (size_t)(cap - m->cap_latency));
    m->latency = grown;
    m->cap_latency = cap;
  }
  m->latency[index] = k;
}

/* Bench events in cycles after the START acceptance edge (-1: none). */
void st_dpi_set_events(void *h, int acquire_edge, int abort_cycle,
                       int conflict_cycle, int done_stuck_at_start,
                       int pre_draws, int done_stays_high) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  m->events.acquire_edge = acquire_edge;
  m->events.abort_cycle = abort_cycle;
  m->events.conflict_cycle = conflict_cycle;
  m->events.done_stuck_at_start = done_stuck_at_start;
  m->events.pre_draws = pre_draws;
  m->events.done_stays_high = done_stays_high;
}

static void dpi_plan(st_dpi_model_t *m) {
  if (m->plan_valid) return;
  st_plan_free(&m->plan);
  st_plan_build(&m->plan, &m->cfg);
  m->plan_valid = 1;
}

void st_dpi_run(void *h) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  dpi_plan(m);
  if (m->have_res) st_result_free(&m->res);
  st_macro_init(&m->macro, m->cfg.n, m->chip_seed, m->noise_seed, m->sigma, &m->fault);
  st_run(&m->plan, &m->macro, dpi_latency, m, &m->events, &m->res);
  m->have_res = 1;
}

int st_dpi_num_evals(void *h) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return 0;
  dpi_plan(m);
  return (int)m->plan.num_evals;
}

void st_dpi_eval_chal(void *h, int j, svBitVecVal *chal) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  int k;
  for (k = 0; k < 4; k++) chal[k] = 0;
  if (m == NULL) return;
  dpi_plan(m);
  if (j < 0 || j >= m->plan.num_evals) return;
  for (k = 0; k < 4; k++) chal[k] = (svBitVecVal)pm_vec_word(&m->plan.evals[j].chal, k);
}

int st_dpi_eval_dsel(void *h, int j) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return -1;
  dpi_plan(m);
  return (j >= 0 && j < m->plan.num_evals) ? m->plan.evals[j].dsel : -1;
}

int st_dpi_eval_test(void *h, int j) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return -1;
  dpi_plan(m);
  return (j >= 0 && j < m->plan.num_evals) ? m->plan.evals[j].test : -1;
}

/* Evaluation j of the list: what = 0 test, 1 dsel, 2 stage, 3 second. */
int st_dpi_eval_field(void *h, int j, int what) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  const st_eval_t *e;
  if (m == NULL) return -1;
  dpi_plan(m);
  if (j < 0 || j >= m->plan.num_evals) return -1;
  e = &m->plan.evals[j];
  switch (what) {
    case 0: return e->test;
    case 1: return e->dsel;
    case 2: return e->stage;
    default: return e->second;
  }
}

/* After st_dpi_run: what = 0 err, 1 err_test, 2 eval_count, 3 pass, 4 fail,
 * 5 release_blocked, 6 cause, 7 number of launches, 8 max period. */
int st_dpi_result(void *h, int what) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL || !m->have_res) return -1;
  switch (what) {
    case 0: return m->res.err;
    case 1: return m->res.err_test;
    case 2: return (int)m->res.eval_count;
    case 3: return m->res.pass;
    case 4: return m->res.fail;
    case 5: return m->res.release_blocked;
    case 6: return (int)m->res.cause;
    case 7: return (int)m->res.num_timeline;
    case 8: return m->res.max_period;
    default: return -1;
  }
}

/* Edges after A: what = 0 launch edge of j, 1 result cycle of j (-1 for a
 * stopped launch), 2 latch edge, 3 R (-1 never or not predicted). */
long long st_dpi_time(void *h, int what, int j) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL || !m->have_res) return -1;
  switch (what) {
    case 0: return (j >= 0 && j < m->res.num_timeline) ? m->res.launch_edge[j] : -1;
    case 1: return (j >= 0 && j < m->res.num_timeline) ? m->res.valid_cycle[j] : -1;
    case 2: return m->res.latch_edge;
    case 3: return m->res.end_edge;
    default: return -1;
  }
}

/* Register view after the run (section 11.4). */
int st_dpi_reg(void *h, int adr) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL || !m->have_res) return 0;
  return (int)st_result_reg(&m->res, &m->cfg, (uint32_t)adr);
}

void st_dpi_model_free(void *h) {
  st_dpi_model_t *m = (st_dpi_model_t *)h;
  if (m == NULL) return;
  st_plan_free(&m->plan);
  if (m->have_res) st_result_free(&m->res);
  free(m->latency);
  free(m);
}

#ifdef __cplusplus
}
#endif
