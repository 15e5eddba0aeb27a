/*
 * Reference model of puf_selftest: generator, evaluation list, tests,
 * errors, result RAM, register view and timeline (see st_model.h).
 */
#include "st_model.h"

#include <stdlib.h>
#include <string.h>

#define ST_COUNT_MASK 0x1FFFu
#define ST_LAT_NONE_MIN 31

static const uint32_t st_seed_reset[4] = {0x9E3779B9u, 0x7F4A7C15u,
                                          0xF39CC060u, 0x5CEDC834u};

void st_cfg_reset(st_cfg_t *cfg, int n, int eval_cycles) {
  int t;
  memset(cfg, 0, sizeof(*cfg));
  cfg->n = n;
  cfg->eval_cycles = eval_cycles;
  cfg->test_en = 0x1Fu;
  for (t = 0; t < 4; t++) cfg->seed[t] = st_seed_reset[t];
  cfg->seed[3] &= 0x7FFFFFFFu;
  cfg->log2k[ST_TEST_TIMING] = 4;
  for (t = 1; t < ST_N_TESTS; t++) cfg->log2k[t] = 10;
  cfg->lat_min = 2;
  cfg->lat_max = eval_cycles + 1;
  cfg->bias_low = 256;
  cfg->bias_high = 768;
  cfg->cons_max = 0;
  cfg->delay_margin = 32;
  cfg->delay_low = 256;
  cfg->delay_high = 1016;
  cfg->stage_first = (38 + n / 8 < n - 1) ? 38 + n / 8 : n - 1;
  cfg->stage_floor = 1;
}

int st_cfg_k(const st_cfg_t *cfg, int test) { return 1 << cfg->log2k[test]; }

int st_seed_zero(const st_cfg_t *cfg) {
  return cfg->seed[0] == 0 && cfg->seed[1] == 0 && cfg->seed[2] == 0 &&
         (cfg->seed[3] & 0x7FFFFFFFu) == 0;
}

static uint32_t pack2(int low, int high) {
  return ((uint32_t)low & ST_COUNT_MASK) |
         (((uint32_t)high & ST_COUNT_MASK) << 16);
}

uint32_t st_cfg_reg(const st_cfg_t *cfg, uint32_t adr) {
  switch (adr) {
    case ST_ADR_TEST_EN:
      return cfg->test_en & 0x1Fu;
    case ST_ADR_SEED0:
    case ST_ADR_SEED0 + 4:
    case ST_ADR_SEED0 + 8:
      return cfg->seed[(adr - ST_ADR_SEED0) / 4];
    case ST_ADR_SEED0 + 12:
      return cfg->seed[3] & 0x7FFFFFFFu;
    case ST_ADR_TIMING_CFG:
      return (uint32_t)cfg->log2k[ST_TEST_TIMING] |
             ((uint32_t)cfg->lat_min << 8) | ((uint32_t)cfg->lat_max << 16);
    case ST_ADR_BIAS_CFG:
      return (uint32_t)cfg->log2k[ST_TEST_BIAS];
    case ST_ADR_BIAS_LIMIT:
      return pack2(cfg->bias_low, cfg->bias_high);
    case ST_ADR_CONS_CFG:
      return (uint32_t)cfg->log2k[ST_TEST_CONS];
    case ST_ADR_CONS_LIMIT:
      return (uint32_t)cfg->cons_max & ST_COUNT_MASK;
    case ST_ADR_DELAY_CFG:
      return (uint32_t)cfg->log2k[ST_TEST_DELAY] |
             (((uint32_t)cfg->delay_margin & ST_COUNT_MASK) << 16);
    case ST_ADR_DELAY_LIMIT:
      return pack2(cfg->delay_low, cfg->delay_high);
    case ST_ADR_STAGE_CFG:
      return (uint32_t)cfg->log2k[ST_TEST_STAGE] |
             ((uint32_t)cfg->stage_first << 8) |
             (((uint32_t)cfg->stage_floor & ST_COUNT_MASK) << 16);
    default:
      return 0;
  }
}

static int k_field_legal(uint32_t data) {
  uint32_t log2k = data & 0xFu;
  return log2k >= 4 && log2k <= 12;
}

int st_cfg_write(st_cfg_t *cfg, uint32_t adr, uint32_t data) {
  switch (adr) {
    case ST_ADR_TEST_EN:
      cfg->test_en = data & 0x1Fu;
      return 0;
    case ST_ADR_SEED0:
    case ST_ADR_SEED0 + 4:
    case ST_ADR_SEED0 + 8:
      cfg->seed[(adr - ST_ADR_SEED0) / 4] = data;
      return 0;
    case ST_ADR_SEED0 + 12:
      cfg->seed[3] = data & 0x7FFFFFFFu;
      return 0;
    case ST_ADR_TIMING_CFG:
      if (!k_field_legal(data)) return 1;
      cfg->log2k[ST_TEST_TIMING] = (int)(data & 0xFu);
      cfg->lat_min = (int)((data >> 8) & 0x1Fu);
      cfg->lat_max = (int)((data >> 16) & 0x1Fu);
      return 0;
    case ST_ADR_BIAS_CFG:
    case ST_ADR_CONS_CFG:
      if (!k_field_legal(data)) return 1;
      cfg->log2k[adr == ST_ADR_BIAS_CFG ? ST_TEST_BIAS : ST_TEST_CONS] =
          (int)(data & 0xFu);
      return 0;
    case ST_ADR_BIAS_LIMIT:
      cfg->bias_low = (int)(data & ST_COUNT_MASK);
      cfg->bias_high = (int)((data >> 16) & ST_COUNT_MASK);
      return 0;
    case ST_ADR_CONS_LIMIT:
      cfg->cons_max = (int)(data & ST_COUNT_MASK);
      return 0;
    case ST_ADR_DELAY_CFG:
      if (!k_field_legal(data)) return 1;
      cfg->log2k[ST_TEST_DELAY] = (int)(data & 0xFu);
      cfg->delay_margin = (int)((data >> 16) & ST_COUNT_MASK);
      return 0;
    case ST_ADR_DELAY_LIMIT:
      cfg->delay_low = (int)(data & ST_COUNT_MASK);
      cfg->delay_high = (int)((data >> 16) & ST_COUNT_MASK);
      return 0;
    case ST_ADR_STAGE_CFG:
      if (!k_field_legal(data)) return 1;
      cfg->log2k[ST_TEST_STAGE] = (int)(data & 0xFu);
      cfg->stage_first = (int)((data >> 8) & 0x7Fu);
      cfg->stage_floor = (int)((data >> 16) & ST_COUNT_MASK);
      return 0;
    default:
      return 1;
  }
}

/* ------------------------------------------------------------------------ */
/* generator (section 6): s(t) = s(t-127) ^ s(t-64)                         */
/* ------------------------------------------------------------------------ */

void st_gen_load(st_gen_t *g, const uint32_t seed[4]) {
  int b;
  for (b = 0; b < 127; b++) {
    g->bits[b] = (uint8_t)((seed[b / 32] >> (b % 32)) & 1u);
  }
  g->head = 0;
}

/* Returns s(m+127) and moves the window on by one. */
int st_gen_bit(st_gen_t *g) {
  int oldest = g->bits[g->head];
  int mid = g->bits[(g->head + 63) % 127]; /* s(m+63) = s(t-64), t = m+127 */
  int bit = oldest ^ mid;
  g->bits[g->head] = (uint8_t)bit;
  g->head = (g->head + 1) % 127;
  return bit;
}

pm_vec_t st_gen_next(st_gen_t *g, int n) {
  pm_vec_t c;
  int b;
  pm_vec_clear(&c);
  for (b = 0; b < n; b++) pm_vec_set(&c, b, st_gen_bit(g));
  return c;
}

/* ------------------------------------------------------------------------ */
/* evaluation list (section 5.4)                                            */
/* ------------------------------------------------------------------------ */

static void plan_add(st_plan_t *p, const pm_vec_t *c, int dsel, int test,
                     int stage, int second) {
  st_eval_t *e = &p->evals[p->num_evals++];
  e->chal = *c;
  e->dsel = dsel;
  e->test = test;
  e->stage = stage;
  e->second = second;
}

int st_plan_build(st_plan_t *p, const st_cfg_t *cfg) {
  st_gen_t g;
  long total = 0;
  int n = cfg->n;
  int d;
  int i;
  long q;
  memset(p, 0, sizeof(*p));
  p->cfg = *cfg;
  if (cfg->test_en & (1u << ST_TEST_TIMING)) total += 2L * st_cfg_k(cfg, 0);
  if (cfg->test_en & (1u << ST_TEST_BIAS)) total += st_cfg_k(cfg, 1);
  if (cfg->test_en & (1u << ST_TEST_CONS)) total += st_cfg_k(cfg, 2);
  if (cfg->test_en & (1u << ST_TEST_DELAY)) total += 2L * st_cfg_k(cfg, 3);
  if (cfg->test_en & (1u << ST_TEST_STAGE)) total += 2L * st_cfg_k(cfg, 4) * n;
  p->evals = (st_eval_t *)calloc((size_t)(total > 0 ? total : 1), sizeof(st_eval_t));
  if (p->evals == NULL) return 1;
  st_gen_load(&g, cfg->seed);
  if (cfg->test_en & (1u << ST_TEST_TIMING)) {
    for (d = 0; d < 2; d++) {
      for (q = 0; q < st_cfg_k(cfg, 0); q++) {
        pm_vec_t c = st_gen_next(&g, n);
        plan_add(p, &c, d, ST_TEST_TIMING, 0, 0);
      }
    }
  }
  if (cfg->test_en & (1u << ST_TEST_BIAS)) {
    for (q = 0; q < st_cfg_k(cfg, 1); q++) {
      pm_vec_t c = st_gen_next(&g, n);
      plan_add(p, &c, 0, ST_TEST_BIAS, 0, 0);
    }
  }
  if (cfg->test_en & (1u << ST_TEST_CONS)) {
    for (q = 0; q < st_cfg_k(cfg, 2); q++) {
      pm_vec_t c = st_gen_next(&g, n);
      plan_add(p, &c, (int)(q % 2), ST_TEST_CONS, 0, 0);
    }
  }
  if (cfg->test_en & (1u << ST_TEST_DELAY)) {
    for (q = 0; q < st_cfg_k(cfg, 3); q++) {
      pm_vec_t c = st_gen_next(&g, n);
      plan_add(p, &c, 0, ST_TEST_DELAY, 0, 0);
      plan_add(p, &c, 1, ST_TEST_DELAY, 0, 1);
    }
  }
  if (cfg->test_en & (1u << ST_TEST_STAGE)) {
    for (i = 0; i < n; i++) {
      for (q = 0; q < st_cfg_k(cfg, 4); q++) {
        pm_vec_t c = st_gen_next(&g, n);
        pm_vec_t c2 = c;
        pm_vec_flip(&c2, i);
        plan_add(p, &c, 0, ST_TEST_STAGE, i, 0);
        plan_add(p, &c2, 0, ST_TEST_STAGE, i, 1);
      }
    }
  }
  return 0;
}

void st_plan_free(st_plan_t *p) {
  free(p->evals);
  p->evals = NULL;
  p->num_evals = 0;
}

/* ------------------------------------------------------------------------ */
/* run                                                                      */
/* ------------------------------------------------------------------------ */

void st_events_none(st_events_t *ev) {
  ev->acquire_edge = 2;
  ev->abort_cycle = -1;
  ev->conflict_cycle = -1;
  ev->done_stuck_at_start = 0;
  ev->pre_draws = 0;
  ev->done_stays_high = 0;
}

static int rel(const pm_result_t *r) { return r->r1 == r->r2 && r->r2 == r->r3; }

static int bad_triple(const pm_result_t *r) {
  return (r->r1 && !r->r2) || (r->r3 && !r->r1);
}

/* Verdict of a test from its counts (sections 7.2 to 7.6). */
static int verdict(const st_cfg_t *cfg, const st_result_t *res, int test) {
  switch (test) {
    case ST_TEST_TIMING:
      return res->lat_min_seen < cfg->lat_min || res->lat_max_seen > cfg->lat_max;
    case ST_TEST_BIAS:
      return res->ones < cfg->bias_low || res->ones > cfg->bias_high;
    case ST_TEST_CONS:
      return res->bad > cfg->cons_max;
    case ST_TEST_DELAY:
      return res->unrel0 < cfg->delay_low || res->unrel0 > cfg->delay_high ||
             res->unrel1 < cfg->delay_low || res->unrel1 > cfg->delay_high ||
             res->unrel1 < res->unrel0 + cfg->delay_margin;
    default:
      return res->stage_failed != 0;
  }
}

/* An error that the bench causes: the earlier cycle wins, ABORTED first. */
static void take_external(const st_events_t *ev, long *cycle, int *code) {
  *cycle = -1;
  *code = ST_ERR_NONE;
  if (ev->abort_cycle >= 0) {
    *cycle = ev->abort_cycle;
    *code = ST_ERR_ABORTED;
  }
  if (ev->conflict_cycle >= ev->acquire_edge &&
      (*cycle < 0 || ev->conflict_cycle < *cycle)) {
    *cycle = ev->conflict_cycle;
    *code = ST_ERR_CONFLICT;
  }
}

void st_run(const st_plan_t *p, st_macro_t *macro, st_latency_fn latency,
            void *latency_ctx, const st_events_t *ev_in, st_result_t *res) {
  const st_cfg_t *cfg = &p->cfg;
  st_events_t ev_none;
  const st_events_t *ev = ev_in;
  long ext_cycle;
  int ext_code;
  long j;
  long launch;
  long prev_launch = -1;
  int stage_pairs = 0;
  int stage_flips = 0;
  pm_result_t first = {0, 0, 0};
  int last_test = -1;
  long last_valid = -1;
  int ec = cfg->eval_cycles;

  if (ev == NULL) {
    st_events_none(&ev_none);
    ev = &ev_none;
  }
  memset(res, 0, sizeof(*res));
  res->launch_edge = (long *)calloc((size_t)(p->num_evals + 1), sizeof(long));
  res->valid_cycle = (long *)calloc((size_t)(p->num_evals + 1), sizeof(long));
  res->err_test = ST_TEST_NONE;
  res->stop_eval = -1;
  res->latch_edge = -1;
  res->end_edge = -1;
  res->run_en = cfg->test_en & 0x1Fu;
  res->lat_min_seen = ST_LAT_NONE_MIN;
  res->stage_first_failed = 0xFF;
  take_external(ev, &ext_cycle, &ext_code);

  /* Done stuck high from the start: the stuck-done count in ACQUIRE. */
  if (ev->done_stuck_at_start) {
    long stuck_cycle = 4; /* the 4th ACQUIRE cycle, A+1 .. A+4 */
    if (ext_cycle >= 0 && ext_cycle <= stuck_cycle) {
      res->err = ext_code;
      res->latch_edge = ext_cycle + 1;
    } else {
      res->err = ST_ERR_MACRO_STUCK;
      res->latch_edge = stuck_cycle + 1;
    }
    res->end_edge = res->latch_edge + 1;
    res->fail = 1;
    return;
  }
  if (ext_cycle >= 0 && ext_cycle < ev->acquire_edge) {
    res->err = ext_code;
    res->latch_edge = ext_cycle + 1;
    res->end_edge = res->latch_edge + 1; /* OWNER 0 */
    res->fail = 1;
    return;
  }

  /* A controller evaluation in ACQUIRE draws from the same noise stream. */
  for (j = 0; j < ev->pre_draws; j++) {
    pm_vec_t zero;
    pm_result_t dummy;
    pm_vec_clear(&zero);
    st_macro_eval(macro, &zero, 0, NULL, &dummy);
  }
  launch = ev->acquire_edge + 1;
  for (j = 0; j < p->num_evals; j++) {
    const st_eval_t *e = &p->evals[j];
    pm_result_t r;
    int k;
    long valid;
    long macro_cycle = -1;
    int macro_code = ST_ERR_NONE;
    k = latency != NULL ? latency(latency_ctx, j) : ec + 1;
    st_macro_eval(macro, &e->chal, e->dsel, NULL, &r);
    res->launch_edge[j] = launch;
    res->num_timeline = j + 1;
    if (prev_launch >= 0 && launch - prev_launch > res->max_period) {
      res->max_period = (int)(launch - prev_launch);
    }
    if (k == ST_DONE_STUCK) {
      macro_cycle = launch + 2;
      macro_code = ST_ERR_MACRO_STUCK;
    } else if (k == ST_DONE_NEVER || k > ec + 1) {
      macro_cycle = launch + ec + 2;
      macro_code = ST_ERR_MACRO_TIMEOUT;
    }
    valid = (macro_code == ST_ERR_NONE) ? launch + k + 1 : -1;
    res->valid_cycle[j] = valid;
    /* The bench's error comes first when its cycle is not later. */
    if (ext_cycle >= 0 &&
        ((macro_code != ST_ERR_NONE && ext_cycle <= macro_cycle) ||
         (macro_code == ST_ERR_NONE && ext_cycle <= valid))) {
      res->err = ext_code;
      res->err_test = e->test;
      res->latch_edge = ext_cycle + 1;
      break;
    }
    if (macro_code != ST_ERR_NONE) {
      res->err = macro_code;
      res->err_test = e->test;
      res->stop_eval = j;
      res->latch_edge = macro_cycle + 1;
      if (macro_code == ST_ERR_MACRO_STUCK) {
        res->release_blocked = ev->done_stays_high;
      } else if (k == ST_DONE_NEVER) {
        res->end_edge = macro_cycle + 2;
      }
      break;
    }
    /* Result taken at V+1, counted at V+2 (section 7.1). */
    res->eval_count++;
    switch (e->test) {
      case ST_TEST_TIMING:
        if (k < res->lat_min_seen) res->lat_min_seen = k;
        if (k > res->lat_max_seen) res->lat_max_seen = k;
        break;
      case ST_TEST_BIAS:
        res->ones += r.r1;
        break;
      case ST_TEST_CONS:
        res->bad += bad_triple(&r);
        break;
      case ST_TEST_DELAY:
        if (!rel(&r)) {
          if (e->dsel) {
            res->unrel1++;
          } else {
            res->unrel0++;
          }
        }
        break;
      default:
        if (!e->second) {
          first = r;
        } else {
          if (rel(&first) && rel(&r)) {
            stage_pairs++;
            if (first.r1 != r.r1) stage_flips++;
          }
          if (j + 1 == p->num_evals || p->evals[j + 1].stage != e->stage) {
            res->result[e->stage] = ((uint32_t)stage_flips & ST_COUNT_MASK) |
                                    (((uint32_t)stage_pairs & ST_COUNT_MASK) << 16);
            if (e->stage >= cfg->stage_first && stage_flips < cfg->stage_floor) {
              res->stage_failed++;
              if (res->stage_first_failed == 0xFF) res->stage_first_failed = e->stage;
            }
            stage_pairs = 0;
            stage_flips = 0;
          }
        }
        break;
    }
    if (j + 1 == p->num_evals || p->evals[j + 1].test != e->test) {
      if (verdict(cfg, res, e->test)) res->cause |= 1u << e->test;
    }
    last_test = e->test;
    last_valid = valid;
    prev_launch = launch;
    launch = valid + 2;
  }
  (void)last_test;
  if (res->err == ST_ERR_NONE && j == p->num_evals) {
    /* DRAIN and RELEASE: an error of the bench before R replaces the verdict. */
    long end = last_valid + 4;
    if (p->num_evals == 0) end = ev->acquire_edge + 2;
    if (ext_cycle >= 0 && ext_cycle < end) {
      res->err = ext_code;
      res->err_test = ST_TEST_NONE;
      res->latch_edge = ext_cycle + 1;
    } else {
      res->end_edge = end;
    }
  }
  if (res->err != ST_ERR_NONE) {
    res->cause = 0;
    res->fail = !res->release_blocked;
    res->pass = 0;
  } else {
    res->pass = (res->cause == 0);
    res->fail = !res->pass;
  }
}

void st_result_free(st_result_t *res) {
  free(res->launch_edge);
  free(res->valid_cycle);
  res->launch_edge = NULL;
  res->valid_cycle = NULL;
}

uint32_t st_result_reg(const st_result_t *res, const st_cfg_t *cfg,
                       uint32_t adr) {
  int ok = (res->err == ST_ERR_NONE && !res->release_blocked);
  uint32_t done = ok ? res->run_en : 0;
  if (adr == ST_ADR_STATUS) {
    /* a run whose release never ends stays busy and keeps the macro */
    uint32_t busy = res->release_blocked ? 0x9u : 0u;
    return busy | ((uint32_t)res->pass << 1) | ((uint32_t)res->fail << 2) |
           ((uint32_t)res->err << 4) | ((uint32_t)res->err_test << 8) |
           ((ok ? res->cause : 0) << 16) | (done << 24);
  }
  if (adr == ST_ADR_EVAL_COUNT) return (uint32_t)res->eval_count;
  if (adr >= ST_ADR_RESULT && adr < ST_ADR_RESULT + 4u * (uint32_t)cfg->n) {
    return (done & (1u << ST_TEST_STAGE)) ? res->result[(adr - ST_ADR_RESULT) / 4] : 0;
  }
  switch (adr) {
    case ST_ADR_TIMING_COUNT:
      if (!(done & 1u)) return 0;
      return (uint32_t)res->lat_min_seen | ((uint32_t)res->lat_max_seen << 8);
    case ST_ADR_BIAS_COUNT:
      return (done & 2u) ? (uint32_t)res->ones : 0;
    case ST_ADR_CONS_COUNT:
      return (done & 4u) ? (uint32_t)res->bad : 0;
    case ST_ADR_DELAY_COUNT:
      return (done & 8u) ? pack2(res->unrel0, res->unrel1) : 0;
    case ST_ADR_STAGE_COUNT:
      if (!(done & 16u)) return 0;
      return (uint32_t)res->stage_failed | ((uint32_t)res->stage_first_failed << 8);
    default:
      return 0;
  }
}

const char *st_test_name(int test) {
  static const char *names[ST_N_TESTS] = {"TIMING", "BIAS", "CONSISTENCY",
                                          "DELAY", "STAGE"};
  return (test >= 0 && test < ST_N_TESTS) ? names[test] : "NONE";
}
