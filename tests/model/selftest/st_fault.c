/*
 * Fault layer over the controller's delay model (see st_fault.h). The
 * healthy result repeats pm_delay_eval's arithmetic on the same draw.
 */
#include "st_fault.h"

#include <string.h>

void st_fault_none(st_fault_t *f) {
  memset(f, 0, sizeof(*f));
  f->dead_stage = -1;
  f->stuck_r2 = -1;
  f->stuck_r3 = -1;
  f->stuck_dsel = -1;
}

int st_fault_is_none(const st_fault_t *f) {
  return f->dead_stage < 0 && !f->swap_r23 && f->stuck_r2 < 0 &&
         f->stuck_r3 < 0 && f->stuck_dsel < 0 && f->offset_r1 == 0.0 &&
         f->offset_all == 0.0;
}

void st_macro_init(st_macro_t *m, int n, uint64_t chip_seed,
                   uint64_t noise_seed, double sigma_noise,
                   const st_fault_t *fault) {
  pm_delay_init(&m->delay, n, chip_seed, noise_seed, sigma_noise);
  if (fault != NULL) {
    m->fault = *fault;
  } else {
    st_fault_none(&m->fault);
  }
  m->evals = 0;
}

/*
 * pm_delay_dt's sum, term for term in the same order: phi(l) is +-1, so
 * w(l) * phi(l) is exactly +-w(l) and the sum rounds as pm_delay_dt's does
 * (the model self-test compares the two bit for bit). phi(l) is the parity
 * of challenge bits l .. n-1, taken from a prefix-XOR scan of each word.
 */
static uint64_t prefix_xor(uint64_t x) {
  x ^= x << 1;
  x ^= x << 2;
  x ^= x << 4;
  x ^= x << 8;
  x ^= x << 16;
  x ^= x << 32;
  return x;
}

double st_fast_dt(const pm_delay_t *d, const pm_vec_t *chal) {
  uint64_t pre0 = prefix_xor(chal->w[0]);
  uint64_t pre1 = prefix_xor(chal->w[1]) ^ (0 - (pre0 >> 63)); /* over bits 0 .. 127 */
  int n = d->n;
  int total = (int)(((n <= 64) ? (pre0 >> (n - 1)) : (pre1 >> (n - 65))) & 1u);
  double dt = 0.0;
  int l;
  for (l = 0; l <= n; l++) {
    /* parity of bits l .. n-1 = total ^ parity of bits 0 .. l-1 */
    uint64_t below = 0;
    uint64_t bits;
    double term;
    if (l > 0) below = ((l <= 64) ? (pre0 >> (l - 1)) : (pre1 >> (l - 65))) & 1u;
    if (l == n) below = (uint64_t)total; /* phi(n) = 1 */
    /* negation by the sign bit: exact, and without a branch on random data */
    memcpy(&bits, &d->weight[l], sizeof(bits));
    bits ^= (((uint64_t)total ^ below) & 1u) << 63;
    memcpy(&term, &bits, sizeof(term));
    dt += term;
  }
  return dt;
}

void st_macro_eval(st_macro_t *m, const pm_vec_t *chal, int dsel,
                   pm_result_t *healthy, pm_result_t *faulty) {
  const st_fault_t *f = &m->fault;
  double dt = st_fast_dt(&m->delay, chal);
  double z = pm_gauss(&m->delay.noise_state);
  double noise = m->delay.sigma_noise * z;
  double delay = dsel ? 12.0 : 10.0;
  m->evals++;
  if (healthy != NULL) {
    double t = dt + noise;
    healthy->r1 = (t > 0.0);
    healthy->r2 = (t + delay > 0.0);
    healthy->r3 = (t - delay > 0.0);
  }
  if (faulty != NULL) {
    pm_vec_t chal_seen = *chal;
    double dt_seen;
    double t;
    int r2;
    int r3;
    if (f->dead_stage >= 0) pm_vec_set(&chal_seen, f->dead_stage, f->dead_value);
    dt_seen = (f->dead_stage >= 0) ? st_fast_dt(&m->delay, &chal_seen) : dt;
    if (f->stuck_dsel >= 0) delay = f->stuck_dsel ? 12.0 : 10.0;
    t = dt_seen + noise + f->offset_all;
    faulty->r1 = (t + f->offset_r1 > 0.0);
    r2 = (t + delay > 0.0);
    r3 = (t - delay > 0.0);
    if (f->swap_r23) {
      int keep = r2;
      r2 = r3;
      r3 = keep;
    }
    if (f->stuck_r2 >= 0) r2 = f->stuck_r2;
    if (f->stuck_r3 >= 0) r3 = f->stuck_r3;
    faulty->r2 = r2;
    faulty->r3 = r3;
  }
}
