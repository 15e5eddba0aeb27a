/*
 * Self-test of the puf_selftest model: generator against the recurrence and
 * the seed, the trinomial's primitivity, evaluation counts, limits at and
 * one past, errors and the timeline; then the false-fail rate over healthy
 * chips and the fault/test matrix of specification section 10 (MEASURE).
 */
#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "st_model.h"

#define SIGMA_NOISE 0.7506 /* specification section 9 */
#define FF_CHIPS_64 200
#define FF_CHIPS_128 50
#define MATRIX_CHIPS 16
#define MAX_THREADS 4
#define CHIP_BASE 0xC41B0000ull /* outside the chips that sized the limits */

static int failures = 0;

static void check(int cond, const char *what) {
  if (!cond) {
    printf("FAIL %s\n", what);
    failures++;
  }
}

typedef struct {
  int fixed;          /* >= 2: every k; 0: random legal; negative: a code */
  uint64_t rng;
  int eval_cycles;
  long special_index; /* this evaluation gets special_value */
  int special_value;
  int late;           /* cycles added to every k */
} lat_src_t;

static int lat_fn(void *ctx, long index) {
  lat_src_t *s = (lat_src_t *)ctx;
  int k;
  if (index == s->special_index) return s->special_value;
  if (s->fixed != 0) {
    k = s->fixed;
  } else {
    k = 2 + (int)((pm_splitmix64(&s->rng) >> 11) % (uint64_t)s->eval_cycles);
  }
  if (k > 0) k += s->late;
  return k;
}

static void lat_init(lat_src_t *s, int fixed, int eval_cycles, uint64_t seed) {
  memset(s, 0, sizeof(*s));
  s->fixed = fixed;
  s->eval_cycles = eval_cycles;
  s->rng = seed;
  s->special_index = -1;
}

/* ---- generator ---- */

static void test_generator(void) {
  static uint8_t s[127 + 128 * 8];
  st_cfg_t cfg;
  st_gen_t g;
  int t;
  int j;
  int b;
  int ok = 1;
  st_cfg_reset(&cfg, 128, 4);
  for (t = 0; t < 127; t++) s[t] = (uint8_t)((cfg.seed[t / 32] >> (t % 32)) & 1u);
  for (t = 127; t < 127 + 128 * 8; t++) s[t] = s[t - 127] ^ s[t - 64];
  st_gen_load(&g, cfg.seed);
  for (j = 0; j < 8; j++) {
    pm_vec_t c = st_gen_next(&g, 128);
    for (b = 0; b < 128; b++) {
      if (pm_vec_get(&c, b) != s[127 + 128 * j + b]) ok = 0;
    }
  }
  check(ok, "generator equals s(t) = s(t-127) ^ s(t-64), challenge j bit b = s(127+Nj+b)");

  /* Hand-worked: at N = 64 the first challenge is seed bits 0..63 XOR 63..126. */
  {
    uint64_t lo = (uint64_t)cfg.seed[0] | ((uint64_t)cfg.seed[1] << 32);
    uint64_t hi = (uint64_t)cfg.seed[2] | ((uint64_t)(cfg.seed[3] & 0x7FFFFFFFu) << 32);
    uint64_t upper = (lo >> 63) | (hi << 1); /* bits 63 .. 126 */
    pm_vec_t c;
    st_gen_load(&g, cfg.seed);
    c = st_gen_next(&g, 64);
    check(c.w[0] == (lo ^ upper) && c.w[1] == 0, "first challenge at N=64 from the seed words");
  }

  /* x^(2^127) = x mod x^127 + x^63 + 1 by 127 squarings (section 6). */
  {
    uint64_t a[2] = {2, 0}; /* x */
    int sq;
    for (sq = 0; sq < 127; sq++) {
      uint64_t prod[4] = {0, 0, 0, 0};
      int i;
      for (i = 0; i < 127; i++) {
        if ((a[i / 64] >> (i % 64)) & 1u) prod[(2 * i) / 64] |= (uint64_t)1 << ((2 * i) % 64);
      }
      for (i = 252; i >= 127; i--) {
        if ((prod[i / 64] >> (i % 64)) & 1u) {
          int lo_bit = i - 127;
          int mid_bit = i - 127 + 63;
          prod[i / 64] ^= (uint64_t)1 << (i % 64);
          prod[lo_bit / 64] ^= (uint64_t)1 << (lo_bit % 64);
          prod[mid_bit / 64] ^= (uint64_t)1 << (mid_bit % 64);
        }
      }
      a[0] = prod[0];
      a[1] = prod[1];
    }
    check(a[0] == 2 && a[1] == 0, "x^(2^127) = x mod p(x): the trinomial is primitive");
  }
}

/* ---- fault layer against the controller's delay model ---- */

static void test_fault_layer(void) {
  static const int sizes[] = {32, 36, 63, 64, 65, 100, 128};
  size_t si;
  int dt_ok = 1;
  int eval_ok = 1;
  for (si = 0; si < sizeof(sizes) / sizeof(sizes[0]); si++) {
    int n = sizes[si];
    pm_delay_t ref;
    st_macro_t m;
    uint64_t rng = 0xD7ull + (uint64_t)n;
    pm_vec_t mask = pm_vec_mask(n);
    int i;
    pm_delay_init(&ref, n, 0xC0FFEEull + (uint64_t)n, 99, SIGMA_NOISE);
    st_macro_init(&m, n, 0xC0FFEEull + (uint64_t)n, 99, SIGMA_NOISE, NULL);
    for (i = 0; i < 20000; i++) {
      pm_vec_t c;
      pm_result_t a;
      pm_result_t h;
      pm_result_t f;
      int dsel = i & 1;
      c.w[0] = pm_splitmix64(&rng) & mask.w[0];
      c.w[1] = pm_splitmix64(&rng) & mask.w[1];
      if (st_fast_dt(&m.delay, &c) != pm_delay_dt(&ref, &c)) dt_ok = 0;
      pm_delay_eval(&ref, &c, dsel ? 12 : 10, &a);
      st_macro_eval(&m, &c, dsel, &h, &f);
      if (a.r1 != h.r1 || a.r2 != h.r2 || a.r3 != h.r3) eval_ok = 0;
      if (h.r1 != f.r1 || h.r2 != f.r2 || h.r3 != f.r3) eval_ok = 0;
    }
  }
  check(dt_ok, "fault layer's delay difference equals pm_delay_dt bit for bit");
  check(eval_ok, "fault layer without faults equals pm_delay_eval draw for draw");
}

/* ---- evaluation list, timeline, limits, errors ---- */

static void run_chip(const st_plan_t *p, uint64_t chip, uint64_t noise,
                     const st_fault_t *fault, lat_src_t *lat,
                     const st_events_t *ev, st_result_t *res) {
  st_macro_t macro;
  st_macro_init(&macro, p->cfg.n, chip, noise, SIGMA_NOISE, fault);
  st_run(p, &macro, lat_fn, lat, ev, res);
}

static void test_plan_and_timeline(void) {
  st_cfg_t cfg;
  st_plan_t plan;
  st_result_t res;
  lat_src_t lat;
  st_fault_t none;
  long j;
  int ok = 1;
  st_fault_none(&none);
  st_cfg_reset(&cfg, 64, 4);
  st_plan_build(&plan, &cfg);
  check(plan.num_evals == 135200, "135,200 evaluations at the reset configuration, N=64");
  check(cfg.stage_first == 46, "STAGE FIRST 46 at N=64");
  st_plan_free(&plan);
  st_cfg_reset(&cfg, 128, 4);
  check(cfg.stage_first == 54, "STAGE FIRST 54 at N=128");
  st_cfg_reset(&cfg, 32, 4);
  check(cfg.stage_first == 31, "STAGE FIRST 31 at N=32");

  /* Small run: every test at K = 16, slowest and random latencies. */
  st_cfg_reset(&cfg, 64, 4);
  for (j = 0; j < ST_N_TESTS; j++) cfg.log2k[j] = 4;
  st_plan_build(&plan, &cfg);
  check(plan.num_evals == 32 + 16 + 16 + 32 + 2 * 16 * 64, "evaluations at K=16");
  check(plan.evals[32].test == ST_TEST_BIAS && plan.evals[48].test == ST_TEST_CONS &&
            plan.evals[49].dsel == 1 && plan.evals[65].dsel == 1 && plan.evals[65].second &&
            pm_vec_equal(&plan.evals[64].chal, &plan.evals[65].chal),
        "run order and the DELAY pairs");
  {
    const st_eval_t *e0 = &plan.evals[96 + 2 * 16 * 5];
    const st_eval_t *e1 = e0 + 1;
    pm_vec_t d = pm_vec_xor(&e0->chal, &e1->chal);
    pm_vec_t e5;
    pm_vec_clear(&e5);
    pm_vec_set(&e5, 5, 1);
    check(e0->stage == 5 && pm_vec_equal(&d, &e5), "STAGE pair differs in stage i only");
  }
  lat_init(&lat, 5, 4, 1);
  run_chip(&plan, 7, 8, &none, &lat, NULL, &res);
  check(res.err == 0 && res.eval_count == plan.num_evals, "healthy K=16 run takes every result");
  check(res.launch_edge[0] == 3, "first launch at E+1 = A+3");
  for (j = 1; j < plan.num_evals; j++) {
    if (res.launch_edge[j] - res.launch_edge[j - 1] != 8) ok = 0;
  }
  check(ok && res.max_period == 8, "launch to launch k+3 = EVAL_CYCLES+4 at the slowest timing");
  check(res.end_edge == res.valid_cycle[plan.num_evals - 1] + 4, "R = V+4");
  check(res.lat_min_seen == 5 && res.lat_max_seen == 5 && !(res.cause & 1u), "TIMING counts");
  st_result_free(&res);

  /* Limits at and one past, for each compared count, from limits that pass. */
  cfg.bias_low = 0;
  cfg.bias_high = 16;
  cfg.delay_low = 0;
  cfg.delay_high = 16;
  cfg.delay_margin = 0;
  cfg.cons_max = 16;
  st_plan_free(&plan);
  st_plan_build(&plan, &cfg);
  lat_init(&lat, 0, 4, 3);
  run_chip(&plan, 11, 12, &none, &lat, NULL, &res);
  {
    st_result_t base = res;
    st_plan_t p2;
    struct {
      int test;
      int *field;
      int at;
      int past;
    } lim[] = {
        {ST_TEST_TIMING, &cfg.lat_min, base.lat_min_seen, base.lat_min_seen + 1},
        {ST_TEST_TIMING, &cfg.lat_max, base.lat_max_seen, base.lat_max_seen - 1},
        {ST_TEST_BIAS, &cfg.bias_low, base.ones, base.ones + 1},
        {ST_TEST_BIAS, &cfg.bias_high, base.ones, base.ones - 1},
        {ST_TEST_CONS, &cfg.cons_max, base.bad, base.bad - 1},
        {ST_TEST_DELAY, &cfg.delay_low, base.unrel0 < base.unrel1 ? base.unrel0 : base.unrel1,
         (base.unrel0 < base.unrel1 ? base.unrel0 : base.unrel1) + 1},
        {ST_TEST_DELAY, &cfg.delay_high, base.unrel0 > base.unrel1 ? base.unrel0 : base.unrel1,
         (base.unrel0 > base.unrel1 ? base.unrel0 : base.unrel1) - 1},
        {ST_TEST_DELAY, &cfg.delay_margin, base.unrel1 - base.unrel0,
         base.unrel1 - base.unrel0 + 1},
    };
    size_t i;
    char what[128];
    for (i = 0; i < sizeof(lim) / sizeof(lim[0]); i++) {
      int keep = *lim[i].field;
      int pass_at;
      int fail_past;
      st_result_t r2;
      *lim[i].field = lim[i].at;
      st_plan_build(&p2, &cfg);
      lat_init(&lat, 0, 4, 3);
      run_chip(&p2, 11, 12, &none, &lat, NULL, &r2);
      pass_at = !(r2.cause & (1u << lim[i].test));
      st_result_free(&r2);
      fail_past = 1;
      if (lim[i].past >= 0) {
        *lim[i].field = lim[i].past;
        st_plan_free(&p2);
        st_plan_build(&p2, &cfg);
        lat_init(&lat, 0, 4, 3);
        run_chip(&p2, 11, 12, &none, &lat, NULL, &r2);
        fail_past = (r2.cause & (1u << lim[i].test)) != 0;
        st_result_free(&r2);
      }
      st_plan_free(&p2);
      *lim[i].field = keep;
      snprintf(what, sizeof(what), "%s limit %zu: passes at %d, fails one past", st_test_name(lim[i].test), i,
               lim[i].at);
      check(pass_at && fail_past, what);
    }
    /* STAGE: FLOOR at the smallest judged FLIPS passes, one more fails. */
    {
      int min_flips = 1 << 13;
      int stage;
      for (stage = cfg.stage_first; stage < 64; stage++) {
        int flips = (int)(base.result[stage] & 0x1FFFu);
        if (flips < min_flips) min_flips = flips;
      }
      cfg.stage_floor = min_flips;
      st_plan_build(&p2, &cfg);
      lat_init(&lat, 0, 4, 3);
      {
        st_result_t r2;
        run_chip(&p2, 11, 12, &none, &lat, NULL, &r2);
        check(!(r2.cause & 16u), "STAGE FLOOR at the smallest FLIPS passes");
        st_result_free(&r2);
        st_plan_free(&p2);
        cfg.stage_floor = min_flips + 1;
        st_plan_build(&p2, &cfg);
        lat_init(&lat, 0, 4, 3);
        run_chip(&p2, 11, 12, &none, &lat, NULL, &r2);
        check((r2.cause & 16u) && r2.stage_failed >= 1 && r2.stage_first_failed >= cfg.stage_first,
              "STAGE FLOOR one past fails");
        st_result_free(&r2);
        st_plan_free(&p2);
      }
      cfg.stage_floor = 1;
    }
    st_result_free(&res);
  }

  /* Errors: timeout, stuck, abort, conflict. */
  {
    st_events_t ev;
    lat_init(&lat, 4, 4, 1);
    lat.special_index = 40;
    lat.special_value = ST_DONE_NEVER;
    run_chip(&plan, 7, 8, &none, &lat, NULL, &res);
    check(res.err == ST_ERR_MACRO_TIMEOUT && res.eval_count == 40 &&
              res.err_test == ST_TEST_BIAS && res.latch_edge == res.launch_edge[40] + 4 + 3 &&
              res.end_edge == res.latch_edge + 1 && res.fail && !res.pass,
          "timeout: results before it, ERR_TEST, latch X+1 with X = L+EVAL_CYCLES+2");
    check(st_result_reg(&res, &cfg, ST_ADR_BIAS_COUNT) == 0 &&
              st_result_reg(&res, &cfg, ST_ADR_TIMING_COUNT) == 0 &&
              st_result_reg(&res, &cfg, ST_ADR_EVAL_COUNT) == 40,
          "an error releases no count; EVAL_COUNT readable");
    st_result_free(&res);
    lat.special_value = ST_DONE_STUCK;
    st_events_none(&ev);
    ev.done_stays_high = 1;
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == ST_ERR_MACRO_STUCK && res.release_blocked && !res.fail && !res.pass &&
              res.latch_edge == res.launch_edge[40] + 3,
          "stuck done at a launch: latch L+3, the run never ends");
    st_result_free(&res);
    ev.done_stays_high = 0;
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == ST_ERR_MACRO_STUCK && !res.release_blocked && res.fail && res.end_edge < 0,
          "stuck done at a launch that falls again: the run ends with fail");
    st_result_free(&res);
    lat_init(&lat, 3, 4, 1);
    st_events_none(&ev);
    ev.abort_cycle = 3 + 6 * 10 + 2; /* inside evaluation 10 */
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == ST_ERR_ABORTED && res.eval_count == 10 && res.err_test == ST_TEST_TIMING &&
              res.latch_edge == ev.abort_cycle + 1,
          "abort mid-evaluation");
    st_result_free(&res);
    st_events_none(&ev);
    ev.conflict_cycle = 1;
    ev.abort_cycle = -1;
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == 0, "a controller launch in ACQUIRE is no conflict");
    st_result_free(&res);
    ev.conflict_cycle = 3 + 6 * 50 + 1;
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == ST_ERR_CONFLICT && res.eval_count == 50 && res.err_test == ST_TEST_CONS,
          "conflict mid-evaluation");
    st_result_free(&res);
    st_events_none(&ev);
    ev.done_stuck_at_start = 1;
    run_chip(&plan, 7, 8, &none, &lat, &ev, &res);
    check(res.err == ST_ERR_MACRO_STUCK && res.latch_edge == 5 && res.end_edge == 6 && res.fail &&
              res.err_test == ST_TEST_NONE,
          "done stuck before the start: stuck-done count in ACQUIRE");
    st_result_free(&res);
  }
  st_plan_free(&plan);
}

/* ---- false-fail rate and fault matrix ---- */

/* Chips are independent: a few threads share them; results per index. */
typedef struct {
  void (*fn)(void *ctx, int index);
  void *ctx;
  int count;
  int next;
  pthread_mutex_t lock;
} par_t;

static void *par_worker(void *arg) {
  par_t *p = (par_t *)arg;
  for (;;) {
    int index;
    pthread_mutex_lock(&p->lock);
    index = p->next++;
    pthread_mutex_unlock(&p->lock);
    if (index >= p->count) return NULL;
    p->fn(p->ctx, index);
  }
}

static void par_for(int count, void (*fn)(void *ctx, int index), void *ctx) {
  pthread_t threads[MAX_THREADS];
  par_t p;
  int t;
  p.fn = fn;
  p.ctx = ctx;
  p.count = count;
  p.next = 0;
  pthread_mutex_init(&p.lock, NULL);
  for (t = 0; t < MAX_THREADS; t++) pthread_create(&threads[t], NULL, par_worker, &p);
  for (t = 0; t < MAX_THREADS; t++) pthread_join(threads[t], NULL);
  pthread_mutex_destroy(&p.lock);
}

typedef struct {
  const st_plan_t *plan;
  int n;
  uint32_t cause[FF_CHIPS_64 > FF_CHIPS_128 ? FF_CHIPS_64 : FF_CHIPS_128];
  int ok[FF_CHIPS_64 > FF_CHIPS_128 ? FF_CHIPS_64 : FF_CHIPS_128];
  int bad[FF_CHIPS_64 > FF_CHIPS_128 ? FF_CHIPS_64 : FF_CHIPS_128];
} ff_ctx_t;

static void ff_chip(void *arg, int c) {
  ff_ctx_t *x = (ff_ctx_t *)arg;
  st_fault_t none;
  st_result_t res;
  lat_src_t lat;
  st_fault_none(&none);
  lat_init(&lat, 0, 4, CHIP_BASE ^ (uint64_t)(c * 7 + x->n));
  run_chip(x->plan, CHIP_BASE + (uint64_t)c, 0x5E1F5EEDull + (uint64_t)c, &none, &lat, NULL, &res);
  x->ok[c] = res.pass && !res.err;
  x->cause[c] = res.cause;
  x->bad[c] = res.bad;
  st_result_free(&res);
}

static int false_fails(int n, int chips, int *worst_test_fails) {
  st_cfg_t cfg;
  st_plan_t plan;
  static ff_ctx_t x;
  int c;
  int fails = 0;
  st_cfg_reset(&cfg, n, 4);
  st_plan_build(&plan, &cfg);
  memset(&x, 0, sizeof(x));
  x.plan = &plan;
  x.n = n;
  par_for(chips, ff_chip, &x);
  memset(worst_test_fails, 0, sizeof(int) * ST_N_TESTS);
  for (c = 0; c < chips; c++) {
    int t;
    if (!x.ok[c]) fails++;
    for (t = 0; t < ST_N_TESTS; t++) {
      if (x.cause[c] & (1u << t)) worst_test_fails[t]++;
    }
    if (x.bad[c] != 0) check(0, "a healthy chip has BAD = 0");
  }
  st_plan_free(&plan);
  return fails;
}

typedef struct {
  const char *name;
  st_fault_t fault;
  int late;    /* cycles added to every latency */
  int never;   /* done never rises */
  int stuck;   /* done stuck high from the start */
  uint32_t must_fail;  /* tests the specification says catch it */
  uint32_t must_pass;  /* tests the specification says pass */
  int exp_err;
} fault_case_t;

typedef struct {
  const st_plan_t *plan;
  const fault_case_t *fc;
  uint32_t cause[MATRIX_CHIPS];
  int err[MATRIX_CHIPS];
  int err_test[MATRIX_CHIPS];
  long eval_count[MATRIX_CHIPS];
} mx_ctx_t;

static void mx_chip(void *arg, int c) {
  mx_ctx_t *x = (mx_ctx_t *)arg;
  const fault_case_t *fc = x->fc;
  st_result_t res;
  lat_src_t lat;
  st_events_t ev;
  st_events_none(&ev);
  lat_init(&lat, 0, 4, 0xFA17ull + (uint64_t)c);
  if (fc->late < 0) lat.fixed = 5;
  if (fc->late > 0) {
    lat.fixed = 5;
    lat.late = fc->late;
  }
  if (fc->never) lat.fixed = ST_DONE_NEVER;
  ev.done_stuck_at_start = fc->stuck;
  run_chip(x->plan, CHIP_BASE + 0x1000u + (uint64_t)c, 0xFA17F00Dull + (uint64_t)c, &fc->fault,
           &lat, &ev, &res);
  x->cause[c] = res.cause;
  x->err[c] = res.err;
  x->err_test[c] = res.err_test;
  x->eval_count[c] = res.eval_count;
  st_result_free(&res);
}

static void fault_matrix(void) {
  st_cfg_t cfg;
  st_plan_t plan;
  fault_case_t cases[24];
  int nc = 0;
  int i;
  st_cfg_reset(&cfg, 64, 4);
  st_plan_build(&plan, &cfg);
#define ADD(NAME, MF, MP)              \
  do {                                 \
    memset(&cases[nc], 0, sizeof(cases[nc])); \
    cases[nc].name = NAME;             \
    st_fault_none(&cases[nc].fault);   \
    cases[nc].must_fail = MF;          \
    cases[nc].must_pass = MP;          \
    nc++;                              \
  } while (0)
  ADD("healthy", 0x00, 0x1F);
  ADD("dead_stage_50", 0x10, 0x0F);
  cases[nc - 1].fault.dead_stage = 50;
  ADD("dead_stage_63_at_1", 0x10, 0x0F);
  cases[nc - 1].fault.dead_stage = 63;
  cases[nc - 1].fault.dead_value = 1;
  ADD("swap_r23", 0x04, 0x1B);
  cases[nc - 1].fault.swap_r23 = 1;
  ADD("r2_stuck_0", 0x1C, 0x03);
  cases[nc - 1].fault.stuck_r2 = 0;
  ADD("r3_stuck_1", 0x1C, 0x03);
  cases[nc - 1].fault.stuck_r3 = 1;
  ADD("r2_stuck_1", 0x10, 0x07);
  cases[nc - 1].fault.stuck_r2 = 1;
  ADD("r3_stuck_0", 0x10, 0x07);
  cases[nc - 1].fault.stuck_r3 = 0;
  ADD("dsel_stuck_0", 0x08, 0x17);
  cases[nc - 1].fault.stuck_dsel = 0;
  ADD("dsel_stuck_1", 0x08, 0x07);
  cases[nc - 1].fault.stuck_dsel = 1;
  ADD("offset_all_+24", 0x02, 0x04);
  cases[nc - 1].fault.offset_all = 24.0;
  ADD("offset_all_-24", 0x02, 0x04);
  cases[nc - 1].fault.offset_all = -24.0;
  ADD("offset_all_+8", 0x00, 0x04); /* BIAS on 99 % of chips: reported only */
  cases[nc - 1].fault.offset_all = 8.0;
  ADD("offset_r1_+8", 0x00, 0x1D); /* likewise */
  cases[nc - 1].fault.offset_r1 = 8.0;
  ADD("offset_r1_+14", 0x06, 0x01);
  cases[nc - 1].fault.offset_r1 = 14.0;
  ADD("done_late_window", 0x00, 0x1F);
  cases[nc - 1].late = -1; /* latencies at the slowest legal k */
  ADD("done_late", 0x00, 0x00);
  cases[nc - 1].late = 1;
  cases[nc - 1].exp_err = ST_ERR_MACRO_TIMEOUT;
  ADD("done_never", 0x00, 0x00);
  cases[nc - 1].never = 1;
  cases[nc - 1].exp_err = ST_ERR_MACRO_TIMEOUT;
  ADD("done_stuck", 0x00, 0x00);
  cases[nc - 1].stuck = 1;
  cases[nc - 1].exp_err = ST_ERR_MACRO_STUCK;
#undef ADD
  printf("fault/test matrix: chips failing each test of %d (N_STAGES 64, reset limits)\n",
         MATRIX_CHIPS);
  printf("  %-20s %6s %6s %6s %6s %6s  %s\n", "fault", "TIMING", "BIAS", "CONS", "DELAY", "STAGE",
         "errors");
  for (i = 0; i < nc; i++) {
    int tally[ST_N_TESTS] = {0, 0, 0, 0, 0};
    int errs = 0;
    int err_ok = 1;
    int c;
    int t;
    int ok = 1;
    {
      static mx_ctx_t x;
      x.plan = &plan;
      x.fc = &cases[i];
      par_for(MATRIX_CHIPS, mx_chip, &x);
      for (c = 0; c < MATRIX_CHIPS; c++) {
        if (x.err[c]) errs++;
        if (x.err[c] != cases[i].exp_err) err_ok = 0;
        if (cases[i].exp_err == ST_ERR_MACRO_TIMEOUT &&
            !(x.eval_count[c] == 0 && x.err_test[c] == ST_TEST_TIMING)) {
          err_ok = 0;
        }
        for (t = 0; t < ST_N_TESTS; t++) {
          if (x.cause[c] & (1u << t)) tally[t]++;
        }
      }
    }
    for (t = 0; t < ST_N_TESTS; t++) {
      if ((cases[i].must_fail & (1u << t)) && tally[t] != MATRIX_CHIPS) ok = 0;
      if ((cases[i].must_pass & (1u << t)) && tally[t] != 0) ok = 0;
    }
    printf("  %-20s %6d %6d %6d %6d %6d  %d\n", cases[i].name, tally[0], tally[1], tally[2],
           tally[3], tally[4], errs);
    printf("MEASURE selftest_fault_%s fails %d/%d/%d/%d/%d errors %d of %d chips target "
           "fail 0x%02x pass 0x%02x %s\n",
           cases[i].name, tally[0], tally[1], tally[2], tally[3], tally[4], errs, MATRIX_CHIPS,
           cases[i].must_fail, cases[i].must_pass, (ok && err_ok) ? "MET" : "MISSED");
    {
      char what[96];
      snprintf(what, sizeof(what), "fault %s caught and passed as section 10 says", cases[i].name);
      check(ok && err_ok, what);
    }
  }
  st_plan_free(&plan);
}

int main(void) {
  int tf[ST_N_TESTS];
  int ff;
  test_generator();
  test_fault_layer();
  test_plan_and_timeline();
  ff = false_fails(64, FF_CHIPS_64, tf);
  printf("MEASURE selftest_false_fail_n64 %d of %d chips (TIMING %d BIAS %d CONS %d DELAY %d "
         "STAGE %d) target 0 (about 1e-5 per run, specification section 9) %s\n",
         ff, FF_CHIPS_64, tf[0], tf[1], tf[2], tf[3], tf[4], ff == 0 ? "MET" : "MISSED");
  check(ff == 0, "no false fail at N=64");
  ff = false_fails(128, FF_CHIPS_128, tf);
  printf("MEASURE selftest_false_fail_n128 %d of %d chips (TIMING %d BIAS %d CONS %d DELAY %d "
         "STAGE %d) target 0 (below 1e-5 per run, specification section 9) %s\n",
         ff, FF_CHIPS_128, tf[0], tf[1], tf[2], tf[3], tf[4], ff == 0 ? "MET" : "MISSED");
  check(ff == 0, "no false fail at N=128");
  fault_matrix();
  if (failures != 0) {
    printf("%d passed, %d failed\n", 0, failures);
    printf("selftest model self-test: %d failures\n", failures);
    return 1;
  }
  printf("selftest model self-test passed\n");
  return 0;
}
