/*
 * Command-line driver of the reference model: the measurements of the
 * specification's section 14 (noise tuning, response reliability and
 * evaluation cost per vote mode as section 17.4 defines them, GSAC) and a
 * program runner.
 */
#define _GNU_SOURCE

#include <math.h>
#include <pthread.h>
#include <sched.h>
#include <stdatomic.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>
#include <unistd.h>

#include "puf_model.h"

#define N_BITS 64
#define POLY64 0x1Bu /* x^64 + x^4 + x^3 + x + 1, the paper's Section 5 */

/* bare-arbiter reliability of the paper's Table 2 at alpha 0.1 */
#define TARGET_BARE_PCT 95.81
#define TARGET_RESP_REL 0.95
#define TARGET_EVAL_RATIO 0.35
#define TARGET_GSAC_DEV 0.05
#define V_CAP 1023
#define DEFAULT_MAX_VOTES 7 /* the RTL's default MAX_VOTES */

static double now_s(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

static double elapsed_s(double start) { return now_s() - start; }

static int popcount32(uint32_t x) {
  int c = 0;
  while (x) {
    x &= x - 1;
    c++;
  }
  return c;
}

static pm_vec_t random_challenge(uint64_t *state, int n) {
  pm_vec_t c;
  pm_vec_t mask = pm_vec_mask(n);
  do {
    c.w[0] = pm_splitmix64(state) & mask.w[0];
    c.w[1] = pm_splitmix64(state) & mask.w[1];
  } while (pm_vec_is_zero(&c));
  return c;
}

/* ------------------------------------------------------------------------ */
/* tuning the noise to the bare arbiter's reliability                       */
/* ------------------------------------------------------------------------ */

#define TUNE_CHIPS 200
#define TUNE_CHALS 500

/* two noisy r1 evaluations of the same challenge agree; n = 64 */
static double bare_reliability(double sigma) {
  long agree = 0;
  long total = 0;
  int chip;
  for (chip = 0; chip < TUNE_CHIPS; chip++) {
    pm_delay_t d;
    uint64_t cs = 0x5EED0000ull + (uint64_t)chip;
    int k;
    pm_delay_init(&d, N_BITS, 0xC41B0000ull + (uint64_t)chip,
                  0x0015E000ull + (uint64_t)chip, sigma);
    for (k = 0; k < TUNE_CHALS; k++) {
      pm_vec_t c = random_challenge(&cs, N_BITS);
      pm_result_t a;
      pm_result_t b;
      pm_delay_eval(&d, &c, 12, &a);
      pm_delay_eval(&d, &c, 12, &b);
      agree += (a.r1 == b.r1);
      total++;
    }
  }
  return (double)agree / (double)total;
}

static double tune_sigma(void) {
  double lo = 0.0;
  double hi = 16.0;
  double target = TARGET_BARE_PCT / 100.0;
  double sigma;
  double rel;
  int it;
  double t0 = now_s();
  for (it = 0; it < 40; it++) {
    double mid = 0.5 * (lo + hi);
    if (bare_reliability(mid) > target) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  sigma = 0.5 * (lo + hi);
  rel = bare_reliability(sigma);
  printf("INFO tune: sigma_noise %.6f (weights sigma 1, n = %d, %d chips x %d "
         "challenges, %.1f s)\n",
         sigma, N_BITS, TUNE_CHIPS, TUNE_CHALS, elapsed_s(t0));
  printf("MEASURE bare_arbiter_reliability_pct %.3f target %.2f %s\n",
         100.0 * rel, TARGET_BARE_PCT,
         fabs(100.0 * rel - TARGET_BARE_PCT) < 0.05 ? "MET" : "MISSED");
  printf("MEASURE tuned_sigma_noise %.6f target bisection %s\n", sigma,
         fabs(100.0 * rel - TARGET_BARE_PCT) < 0.05 ? "MET" : "MISSED");
  return sigma;
}

/* ------------------------------------------------------------------------ */
/* response reliability per vote mode (specification section 17.4)          */
/* ------------------------------------------------------------------------ */

#define REL_MAX_CHIPS 1024
#define REL_MAX_THREADS 256
#define TARGET_STD_ERR 0.003

/* the sample of section 17.4: 128 chips x 24 challenges, 3,072 pairs */
static int g_rel_chips = 128;
static int g_rel_chals = 24;
static int g_threads = 1;
static int g_max_votes = V_CAP; /* MAX_VOTES of the modelled controller */
static atomic_long g_run_errors; /* model runs that ended in an error */

typedef struct {
  double reliability; /* mean fraction of agreeing response bits */
  double evals;       /* mean evaluations per response */
  double std_err;     /* standard error over the pairs */
  double std_err_chip; /* standard error over the per-chip means */
  long pairs;
} rel_point_t;

static void load_response_program(pm_run_t *r, int mode, int early, int votes) {
  pm_run_set_prog(r, 0, pm_enc_poly());
  pm_run_set_prog(r, 1, pm_enc_seed());
  pm_run_set_prog(r, 2, pm_enc_dsel(12));
  pm_run_set_prog(r, 3, pm_enc_vote(mode, early, votes));
  pm_run_set_prog(r, 4, pm_enc_stage1());
  pm_run_set_prog(r, 5, pm_enc_stage2(N_BITS));
  pm_run_set_prog(r, 6, pm_enc_push());
  pm_run_set_prog(r, 7, pm_enc_halt());
}

static void load_challenge(pm_run_t *r, const pm_vec_t *c) {
  int k;
  for (k = 0; k < (N_BITS + 31) / 32; k++) {
    pm_run_set_chal_word(r, k, pm_vec_word(c, k));
  }
}

static int run_response(pm_run_t *r, uint32_t *w0, uint32_t *w1) {
  pm_run_exec(r);
  if (r->err != PM_ERR_NONE || r->num_words != 2) {
    printf("INFO model run error %s\n", pm_err_name(r->err));
    atomic_fetch_add(&g_run_errors, 1);
    return 0;
  }
  *w0 = r->words[0];
  *w1 = r->words[1];
  return 1;
}

/* per-chip sums, combined in chip order so that the result does not depend
   on the number of threads */
typedef struct {
  int mode;
  int early;
  int votes;
  double sigma;
  int next_chip;
  pthread_mutex_t lock;
  double agree[REL_MAX_CHIPS];
  double agree_sq[REL_MAX_CHIPS];
  double evals[REL_MAX_CHIPS];
  long pairs[REL_MAX_CHIPS];
} rel_job_t;

/* Chip c, challenge k: two runs with noise seeds 2^20 (c+1) + 2k and + 1. */
static void reliability_chip(rel_job_t *job, int chip) {
  pm_run_t *r = pm_run_new(N_BITS, g_max_votes, 8, 8,
                           0xA11CE000ull + (uint64_t)chip, 0, job->sigma);
  pm_fast_delay_t fast;
  uint64_t cs = 0xC4A11000ull + (uint64_t)chip;
  int k;
  job->agree[chip] = 0.0;
  job->agree_sq[chip] = 0.0;
  job->evals[chip] = 0.0;
  job->pairs[chip] = 0;
  if (r == NULL) {
    atomic_fetch_add(&g_run_errors, 1);
    return;
  }
  r->record_evals = 0;
  pm_fast_delay_init(&fast, &r->delay_model);
  pm_run_set_oracle(r, pm_fast_delay_oracle, &fast);
  pm_run_set_poly_word(r, 0, POLY64);
  load_response_program(r, job->mode, job->early, job->votes);
  for (k = 0; k < g_rel_chals; k++) {
    pm_vec_t c = random_challenge(&cs, N_BITS);
    uint32_t a0 = 0;
    uint32_t a1 = 0;
    uint32_t b0 = 0;
    uint32_t b1 = 0;
    double evals;
    load_challenge(r, &c);
    r->noise_seed = 0x100000ull * (uint64_t)(chip + 1) + 2u * (uint64_t)k;
    if (!run_response(r, &a0, &a1)) continue;
    evals = (double)r->eval_count;
    r->noise_seed += 1;
    if (!run_response(r, &b0, &b1)) continue;
    evals += (double)r->eval_count;
    {
      double a = (double)(N_BITS - popcount32(a0 ^ b0) - popcount32(a1 ^ b1)) /
                 (double)N_BITS;
      job->agree[chip] += a;
      job->agree_sq[chip] += a * a;
    }
    job->evals[chip] += evals;
    job->pairs[chip]++;
  }
  pm_run_free(r);
}

static void *reliability_worker(void *arg) {
  rel_job_t *job = (rel_job_t *)arg;
  for (;;) {
    int chip;
    pthread_mutex_lock(&job->lock);
    chip = job->next_chip++;
    pthread_mutex_unlock(&job->lock);
    if (chip >= g_rel_chips) break;
    reliability_chip(job, chip);
  }
  return NULL;
}

/* cores this process may run on, as the operating system reports them */
static int os_core_count(void) {
  cpu_set_t set;
  long online;
  CPU_ZERO(&set);
  if (sched_getaffinity(0, sizeof(set), &set) == 0 && CPU_COUNT(&set) > 0) {
    return CPU_COUNT(&set);
  }
  online = sysconf(_SC_NPROCESSORS_ONLN);
  return online > 0 ? (int)online : 1;
}

static long g_points = 0; /* reliability points evaluated */

static rel_point_t response_reliability(int mode, int early, int votes,
                                        double sigma) {
  static rel_job_t job;
  pthread_t tid[REL_MAX_THREADS];
  int started = 0;
  rel_point_t p;
  double agree = 0.0;
  double agree_sq = 0.0;
  double evals = 0.0;
  double chip_sum = 0.0;
  double chip_sq = 0.0;
  int chips = 0;
  long pairs = 0;
  int i;
  job.mode = mode;
  job.early = early;
  job.votes = votes;
  job.sigma = sigma;
  job.next_chip = 0;
  pthread_mutex_init(&job.lock, NULL);
  for (i = 0; i < g_threads && i < REL_MAX_THREADS; i++) {
    if (pthread_create(&tid[started], NULL, reliability_worker, &job) == 0) {
      started++;
    }
  }
  if (started == 0) reliability_worker(&job);
  for (i = 0; i < started; i++) pthread_join(tid[i], NULL);
  pthread_mutex_destroy(&job.lock);
  for (i = 0; i < g_rel_chips; i++) {
    agree += job.agree[i];
    agree_sq += job.agree_sq[i];
    evals += job.evals[i];
    pairs += job.pairs[i];
    if (job.pairs[i] > 0) {
      double mean = job.agree[i] / (double)job.pairs[i];
      chip_sum += mean;
      chip_sq += mean * mean;
      chips++;
    }
  }
  g_points++;
  p.pairs = pairs;
  p.reliability = pairs ? agree / (double)pairs : 0.0;
  p.evals = pairs ? evals / (2.0 * (double)pairs) : 0.0;
  p.std_err = 0.0;
  p.std_err_chip = 0.0;
  if (pairs > 1) {
    double var = (agree_sq - agree * agree / (double)pairs) /
                 (double)(pairs - 1);
    p.std_err = var > 0.0 ? sqrt(var / (double)pairs) : 0.0;
  }
  if (chips > 1) {
    double var = (chip_sq - chip_sum * chip_sum / (double)chips) /
                 (double)(chips - 1);
    p.std_err_chip = var > 0.0 ? sqrt(var / (double)chips) : 0.0;
  }
  return p;
}

typedef struct {
  int reached;
  int votes;
  int points;
  rel_point_t point;
} vote_search_t;

/* reliability points of one search, by half index (V - 1) / 2 */
typedef struct {
  int mode;
  int early;
  double sigma;
  int points;
  int cached[V_CAP / 2 + 1];
  rel_point_t cache[V_CAP / 2 + 1];
} search_cache_t;

static double reliability_at(search_cache_t *c, int half) {
  if (!c->cached[half]) {
    c->cache[half] =
        response_reliability(c->mode, c->early, 2 * half + 1, c->sigma);
    c->cached[half] = 1;
    c->points++;
  }
  return c->cache[half].reliability;
}

/*
 * Smallest odd V <= V_CAP whose reliability reaches 95 %: V = 2^k - 1 for
 * k = 1, 2, ... until one reaches it (or V_CAP does not: not reached), then
 * bisection over the odd V between the last miss and that hit until they are
 * adjacent odd numbers. The result reaches 95 % and V - 2 does not.
 */
static vote_search_t find_min_votes(int mode, int early, double sigma) {
  static search_cache_t c;
  vote_search_t s;
  int lo = -1; /* half index of the largest miss, -1: none */
  int hi = -1; /* half index of the smallest hit */
  int votes;
  memset(&c, 0, sizeof(c));
  c.mode = mode;
  c.early = early;
  c.sigma = sigma;
  for (votes = 1;; votes = 2 * votes + 1) {
    int half = (votes - 1) / 2;
    if (reliability_at(&c, half) >= TARGET_RESP_REL) {
      hi = half;
      break;
    }
    lo = half;
    if (votes >= V_CAP) break;
  }
  s.points = c.points;
  if (hi < 0) {
    s.reached = 0;
    s.votes = V_CAP;
    s.point = c.cache[V_CAP / 2];
    return s;
  }
  while (hi - lo > 1) {
    int mid = lo + (hi - lo) / 2;
    if (reliability_at(&c, mid) >= TARGET_RESP_REL) {
      hi = mid;
    } else {
      lo = mid;
    }
  }
  s.points = c.points;
  s.reached = 1;
  s.votes = 2 * hi + 1;
  s.point = c.cache[hi];
  return s;
}

static const char *mode_name(int mode) {
  switch (mode) {
    case PM_VOTE_OFF: return "off";
    case PM_VOTE_UNRELIABLE: return "unreliable";
    case PM_VOTE_ALL: return "all";
    case PM_VOTE_SCREENED: return "screened";
    default: return "pure";
  }
}

#define REL_MODES 4

/* final-response reliability at V = 7 in a controller built with the
   default MAX_VOTES 7 (a VOTE op above it is ILLEGAL_OP), same sample;
   reported figures, no target */
static void measure_default_votes(double sigma) {
  static const int modes[REL_MODES] = {PM_VOTE_UNRELIABLE, PM_VOTE_ALL,
                                       PM_VOTE_PURE, PM_VOTE_SCREENED};
  const int v = DEFAULT_MAX_VOTES;
  rel_point_t p;
  int early;
  int m;
  double t0 = now_s();
  g_max_votes = DEFAULT_MAX_VOTES;
  p = response_reliability(PM_VOTE_OFF, 0, v, sigma);
  printf("MEASURE v7_reliability_off %.4f MAX_VOTES %d V %d, %.1f evaluations "
         "per response (early exit does not apply)\n",
         p.reliability, DEFAULT_MAX_VOTES, v, p.evals);
  for (early = 1; early >= 0; early--) {
    for (m = 0; m < REL_MODES; m++) {
      p = response_reliability(modes[m], early, v, sigma);
      printf("MEASURE v7_reliability_%s_e%d %.4f MAX_VOTES %d V %d, %.1f "
             "evaluations per response\n",
             mode_name(modes[m]), early, p.reliability, DEFAULT_MAX_VOTES, v,
             p.evals);
    }
  }
  g_max_votes = V_CAP;
  printf("INFO reliability at V %d (MAX_VOTES %d): 9 points (%.1f s)\n", v,
         DEFAULT_MAX_VOTES, elapsed_s(t0));
}

static void measure_reliability(double sigma) {
  /* PURE first: every other mode's ratio is to it */
  static const int modes[REL_MODES] = {PM_VOTE_PURE, PM_VOTE_ALL,
                                       PM_VOTE_SCREENED, PM_VOTE_UNRELIABLE};
  vote_search_t res[2][REL_MODES];
  int early;
  int m;
  double t0 = now_s();
  printf("INFO reliability sample: %d chips x %d challenges = %d response "
         "pairs, delay 12, sigma_noise %.6f, %d threads\n",
         g_rel_chips, g_rel_chals, g_rel_chips * g_rel_chals, sigma,
         g_threads);
  {
    rel_point_t off = response_reliability(PM_VOTE_OFF, 0, 1, sigma);
    printf("INFO reliability without voting (mode off): %.4f, %.1f "
           "evaluations per response\n",
           off.reliability, off.evals);
  }
  for (early = 1; early >= 0; early--) {
    for (m = 0; m < REL_MODES; m++) {
      double t1 = now_s();
      vote_search_t *s = &res[early][m];
      const char *name = mode_name(modes[m]);
      *s = find_min_votes(modes[m], early, sigma);
      printf("MEASURE rel95_votes_%s_e%d %d target reach_95pct_at_V<=%d %s\n",
             name, early, s->votes, V_CAP, s->reached ? "MET" : "MISSED");
      printf("MEASURE rel95_reliability_%s_e%d %.4f target >=%.2f %s\n", name,
             early, s->point.reliability, TARGET_RESP_REL,
             s->point.reliability >= TARGET_RESP_REL ? "MET" : "MISSED");
      printf("MEASURE rel95_evals_per_response_%s_e%d %.1f\n", name, early,
             s->point.evals);
      if (s->reached) {
        printf("MEASURE rel95_std_err_%s_e%d %.4f target <=%.3f %s\n", name,
               early, s->point.std_err, TARGET_STD_ERR,
               s->point.std_err <= TARGET_STD_ERR ? "MET" : "MISSED");
      }
      printf("INFO %s E=%d: V %d, %ld pairs, standard error %.4f over pairs, "
             "%.4f over chip means; %d points searched (%.1f s)\n",
             name, early, s->votes, s->point.pairs, s->point.std_err,
             s->point.std_err_chip, s->points, elapsed_s(t1));
    }
    for (m = 1; m < REL_MODES; m++) {
      const vote_search_t *pure = &res[early][0];
      const vote_search_t *s = &res[early][m];
      double ratio = pure->point.evals > 0.0 ? s->point.evals /
                                                   pure->point.evals
                                             : 0.0;
      int met = pure->reached && s->reached && ratio < TARGET_EVAL_RATIO;
      if (!s->reached) {
        printf("INFO %s E=%d does not reach 95 %% at V <= %d: its ratio uses "
               "its evaluations at V = %d\n",
               mode_name(modes[m]), early, V_CAP, V_CAP);
      }
      if (!pure->reached) {
        printf("INFO pure E=%d does not reach 95 %% at V <= %d: the ratios "
               "use its evaluations at V = %d\n",
               early, V_CAP, V_CAP);
      }
      printf("MEASURE rel95_eval_ratio_%s_vs_pure_e%d %.4f target <%.2f %s\n",
             mode_name(modes[m]), early, ratio, TARGET_EVAL_RATIO,
             met ? "MET" : "MISSED");
    }
  }
  measure_default_votes(sigma);
  printf("MEASURE reliability_pairs %d target >=3072 %s\n",
         g_rel_chips * g_rel_chals,
         g_rel_chips * g_rel_chals >= 3072 ? "MET" : "MISSED");
  printf("MEASURE reliability_time_s %.1f threads %d points %ld\n",
         elapsed_s(t0), g_threads, g_points);
}

/* ------------------------------------------------------------------------ */
/* GSAC                                                                     */
/* ------------------------------------------------------------------------ */

#define GSAC_CHALS 100
#define GSAC_CHIPS 10

static void measure_gsac(void) {
  pm_run_t *runs[GSAC_CHIPS];
  uint64_t rs = 0x65AC0000ull;
  double overall = 0.0;
  double worst_dev = 0.0;
  int worst_flips = 0;
  int flips;
  int i;
  double t0 = now_s();
  for (i = 0; i < GSAC_CHIPS; i++) {
    runs[i] = pm_run_new(N_BITS, 1, 8, 8, 0x65AC1000ull + (uint64_t)i, 1, 0.0);
    runs[i]->record_evals = 0;
    pm_run_set_poly_word(runs[i], 0, POLY64);
    load_response_program(runs[i], PM_VOTE_OFF, 0, 1);
  }
  printf("INFO gsac flip probability per flip count (noise off, delay 12, "
         "mode off, %d challenges each):\n",
         GSAC_CHALS);
  for (flips = 2; flips <= N_BITS; flips++) {
    double sum = 0.0;
    int j;
    for (j = 0; j < GSAC_CHALS; j++) {
      pm_run_t *r = runs[j % GSAC_CHIPS];
      pm_vec_t c = random_challenge(&rs, N_BITS);
      pm_vec_t c2;
      int order[N_BITS];
      uint32_t a0 = 0;
      uint32_t a1 = 0;
      uint32_t b0 = 0;
      uint32_t b1 = 0;
      int k;
      do {
        /* flips distinct random positions: partial Fisher-Yates */
        for (k = 0; k < N_BITS; k++) order[k] = k;
        for (k = 0; k < flips; k++) {
          int pick = k + (int)(pm_splitmix64(&rs) % (uint64_t)(N_BITS - k));
          int tmp = order[k];
          order[k] = order[pick];
          order[pick] = tmp;
        }
        c2 = c;
        for (k = 0; k < flips; k++) pm_vec_flip(&c2, order[k]);
      } while (pm_vec_is_zero(&c2));
      load_challenge(r, &c);
      run_response(r, &a0, &a1);
      load_challenge(r, &c2);
      run_response(r, &b0, &b1);
      sum += (double)(popcount32(a0 ^ b0) + popcount32(a1 ^ b1)) /
             (double)N_BITS;
    }
    sum /= (double)GSAC_CHALS;
    overall += sum;
    if (fabs(sum - 0.5) > worst_dev) {
      worst_dev = fabs(sum - 0.5);
      worst_flips = flips;
    }
    printf("%s%2d:%.3f", ((flips - 2) % 8 == 0) ? "INFO  " : "  ", flips, sum);
    if ((flips - 2) % 8 == 7 || flips == N_BITS) printf("\n");
  }
  overall /= (double)(N_BITS - 1);
  printf("MEASURE gsac_mean_flip_probability %.4f target 0.5+-%.2f %s\n",
         overall, TARGET_GSAC_DEV,
         fabs(overall - 0.5) <= TARGET_GSAC_DEV ? "MET" : "MISSED");
  printf("MEASURE gsac_worst_deviation %.4f target <=%.2f %s\n", worst_dev,
         TARGET_GSAC_DEV, worst_dev <= TARGET_GSAC_DEV ? "MET" : "MISSED");
  printf("INFO gsac worst at %d flipped bits; %.1f s\n", worst_flips,
         elapsed_s(t0));
  for (i = 0; i < GSAC_CHIPS; i++) pm_run_free(runs[i]);
}

/* ------------------------------------------------------------------------ */
/* program runner                                                           */
/* ------------------------------------------------------------------------ */

/* '#' starts a comment; one hexadecimal word per line */
static int load_program_file(const char *path, uint32_t *prog, int max_words) {
  FILE *f = fopen(path, "r");
  char line[256];
  int count = 0;
  if (f == NULL) return -1;
  while (fgets(line, sizeof(line), f) != NULL) {
    char *hash = strchr(line, '#');
    char *end;
    unsigned long v;
    char *p = line;
    if (hash != NULL) *hash = '\0';
    while (*p == ' ' || *p == '\t') p++;
    if (*p == '\0' || *p == '\n' || *p == '\r') continue;
    v = strtoul(p, &end, 16);
    if (end == p || count >= max_words) {
      fclose(f);
      return -1;
    }
    prog[count++] = (uint32_t)v;
  }
  fclose(f);
  return count;
}

static void set_hex_reg(pm_run_t *r, const char *hex, int poly) {
  /* hexadecimal number, least significant word last in the string */
  size_t len = strlen(hex);
  int word = 0;
  while (len > 0 && word < 4) {
    size_t take = len >= 8 ? 8 : len;
    char buf[9];
    uint32_t v;
    memcpy(buf, hex + len - take, take);
    buf[take] = '\0';
    v = (uint32_t)strtoul(buf, NULL, 16);
    if (poly) {
      pm_run_set_poly_word(r, word, v);
    } else {
      pm_run_set_chal_word(r, word, v);
    }
    len -= take;
    word++;
  }
}

static int cmd_run(int argc, char **argv) {
  uint32_t prog[PM_MAX_PROG];
  int n = 64;
  int max_votes = 7;
  int fifo = 8;
  int depth = 32;
  unsigned long long chip = 1;
  unsigned long long noise = 2;
  double sigma = 0.0;
  const char *chal = "0123456789ABCDEF";
  const char *poly = "1B";
  const char *file = NULL;
  int count;
  int i;
  pm_run_t *r;
  for (i = 0; i < argc; i++) {
    if (i + 1 < argc && strcmp(argv[i], "--n") == 0) {
      n = atoi(argv[++i]);
    } else if (i + 1 < argc && strcmp(argv[i], "--max-votes") == 0) {
      max_votes = atoi(argv[++i]);
    } else if (i + 1 < argc && strcmp(argv[i], "--fifo") == 0) {
      fifo = atoi(argv[++i]);
    } else if (i + 1 < argc && strcmp(argv[i], "--depth") == 0) {
      depth = atoi(argv[++i]);
    } else if (i + 1 < argc && strcmp(argv[i], "--chip") == 0) {
      chip = strtoull(argv[++i], NULL, 0);
    } else if (i + 1 < argc && strcmp(argv[i], "--noise") == 0) {
      noise = strtoull(argv[++i], NULL, 0);
    } else if (i + 1 < argc && strcmp(argv[i], "--sigma") == 0) {
      sigma = atof(argv[++i]);
    } else if (i + 1 < argc && strcmp(argv[i], "--chal") == 0) {
      chal = argv[++i];
    } else if (i + 1 < argc && strcmp(argv[i], "--poly") == 0) {
      poly = argv[++i];
    } else {
      file = argv[i];
    }
  }
  if (file == NULL) {
    fprintf(stderr, "run: program file missing\n");
    return 2;
  }
  count = load_program_file(file, prog, PM_MAX_PROG);
  if (count < 0) {
    fprintf(stderr, "run: cannot read %s\n", file);
    return 2;
  }
  r = pm_run_new(n, max_votes, fifo, depth, chip, noise, sigma);
  if (r == NULL) {
    fprintf(stderr, "run: bad parameters\n");
    return 2;
  }
  for (i = 0; i < count && i < depth; i++) pm_run_set_prog(r, i, prog[i]);
  set_hex_reg(r, chal, 0);
  set_hex_reg(r, poly, 1);
  pm_run_exec(r);
  printf("err %d %s err_pc %d eval_count %ld reliable_count %ld words %d\n",
         r->err, pm_err_name(r->err), r->err_pc, r->eval_count,
         r->reliable_count, r->num_words);
  for (i = 0; i < r->num_words; i++) printf("word %d %08x\n", i, r->words[i]);
  pm_run_free(r);
  return 0;
}

static void usage(void) {
  fprintf(stderr,
          "usage: puf_cli measure | tune | reliability [sigma [chips chals]] | gsac\n"
          "       puf_cli run PROGRAM [--n N] [--chal HEX] [--poly HEX]\n"
          "               [--chip SEED] [--noise SEED] [--sigma S]\n"
          "               [--max-votes V] [--fifo D] [--depth D]\n");
}

int main(int argc, char **argv) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  if (argc < 2) {
    usage();
    return 2;
  }
  g_threads = os_core_count();
  if (getenv("PM_THREADS") != NULL) g_threads = atoi(getenv("PM_THREADS"));
  if (g_threads < 1) g_threads = 1;
  if (g_threads > REL_MAX_THREADS) g_threads = REL_MAX_THREADS;
  if (strcmp(argv[1], "measure") == 0) {
    double sigma = tune_sigma();
    measure_reliability(sigma);
    measure_gsac();
    {
      long errors = atomic_load(&g_run_errors);
      printf("MEASURE model_run_errors %ld target 0 %s\n", errors,
             errors ? "MISSED" : "MET");
    }
    return 0;
  }
  if (strcmp(argv[1], "tune") == 0) {
    tune_sigma();
    return 0;
  }
  if (strcmp(argv[1], "reliability") == 0) {
    double sigma = argc > 2 ? atof(argv[2]) : tune_sigma();
    if (argc > 4) {
      g_rel_chips = atoi(argv[3]);
      g_rel_chals = atoi(argv[4]);
      if (g_rel_chips < 1) g_rel_chips = 1;
      if (g_rel_chips > REL_MAX_CHIPS) g_rel_chips = REL_MAX_CHIPS;
      if (g_rel_chals < 1) g_rel_chals = 1;
    }
    measure_reliability(sigma);
    return 0;
  }
  if (strcmp(argv[1], "gsac") == 0) {
    measure_gsac();
    return 0;
  }
  if (strcmp(argv[1], "run") == 0) return cmd_run(argc - 2, argv + 2);
  usage();
  return 2;
}
