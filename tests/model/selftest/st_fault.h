/*
 * Fault layer of the self-test model over the controller's delay model: the
 * macro faults that puf_selftest must find, applied to one evaluation of
 * pm_delay_dt and the same noise stream (one Gaussian per evaluation).
 */
#ifndef ST_FAULT_H
#define ST_FAULT_H

#include "../puf_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Faults of the macro's result path; every knob off is the healthy macro. */
typedef struct {
  int dead_stage;       /* -1: none; else this challenge bit has no effect */
  int dead_value;       /* the value that stage acts on instead (0 or 1) */
  int swap_r23;         /* 1: the r2 and r3 lines are swapped */
  int stuck_r2;         /* -1: none; else r2 reads this constant */
  int stuck_r3;         /* -1: none; else r3 reads this constant */
  int stuck_dsel;       /* -1: none; 0: always delay 10, 1: always delay 12 */
  double offset_r1;     /* input offset of arbiter 1: r1 = (t + offset > 0) */
  double offset_all;    /* offset at the end of both chains, seen by all three */
} st_fault_t;

/* Done timing of one evaluation as the self-test's synchronizers see it. */
enum {
  ST_DONE_NEVER = -1, /* done never rises: a timeout */
  ST_DONE_STUCK = -2  /* done already high at launch */
};

typedef struct {
  pm_delay_t delay;
  st_fault_t fault;
  long evals; /* evaluations drawn so far */
} st_macro_t;

void st_fault_none(st_fault_t *f);
/* pm_delay_dt's value bit for bit, without its cache, faster */
double st_fast_dt(const pm_delay_t *d, const pm_vec_t *chal);
int st_fault_is_none(const st_fault_t *f);
void st_macro_init(st_macro_t *m, int n, uint64_t chip_seed,
                   uint64_t noise_seed, double sigma_noise,
                   const st_fault_t *fault);
/*
 * One evaluation at delay select dsel (0: 10, 1: 12): draws one Gaussian
 * from the noise stream. *healthy gets what the macro without faults
 * returns (pm_delay_eval's result draw for draw), *faulty what this macro
 * returns. Either pointer may be NULL.
 */
void st_macro_eval(st_macro_t *m, const pm_vec_t *chal, int dsel,
                   pm_result_t *healthy, pm_result_t *faulty);

#ifdef __cplusplus
}
#endif

#endif
