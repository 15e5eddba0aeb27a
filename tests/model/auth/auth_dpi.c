/* DPI-C entry points of the puf_auth reference (auth_ref.c) for the benches.
 * A 256-bit argument is byte 0 in bits 255:248 (svBitVecVal word 7 holds
 * bits 255:224); a 128-bit nonce and the 64-bit ID_H likewise. */
#include <stdint.h>

#include "auth_ref.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

static void vec_to_bytes(const svBitVecVal *vec, unsigned nbytes, uint8_t *out) {
  for (unsigned i = 0; i < nbytes; i++) {
    unsigned bit = 8 * (nbytes - 1 - i);
    out[i] = (uint8_t)(vec[bit / 32] >> (bit % 32));
  }
}

static void bytes_to_vec(const uint8_t *in, unsigned nbytes, svBitVecVal *vec) {
  for (unsigned w = 0; w < nbytes / 4; w++) vec[w] = 0;
  for (unsigned i = 0; i < nbytes; i++) {
    unsigned bit = 8 * (nbytes - 1 - i);
    vec[bit / 32] |= (svBitVecVal)in[i] << (bit % 32);
  }
}

static void state_to_vec(const uint32_t s[8], svBitVecVal *vec) {
  for (int i = 0; i < 8; i++) vec[7 - i] = s[i];
}

/* HMAC-SHA-256 with key K over domain | f1 | f2 | id_h (section 6.1). */
void auth_dpi_mac(int domain, const svBitVecVal *f1, const svBitVecVal *f2,
                  const svBitVecVal *id_h, const svBitVecVal *key, svBitVecVal *mac) {
  uint8_t k[32], a[16], b[16], id[8], m[32];
  vec_to_bytes(key, 32, k);
  vec_to_bytes(f1, 16, a);
  vec_to_bytes(f2, 16, b);
  vec_to_bytes(id_h, 8, id);
  auth_mac41(k, (uint8_t)domain, a, b, id, m);
  bytes_to_vec(m, 32, mac);
}

/* MID_I and MID_O of K (section 6.2), H0 in bits 255:224. */
void auth_dpi_midstates(const svBitVecVal *key, svBitVecVal *mid_i, svBitVecVal *mid_o) {
  uint8_t k[32];
  uint32_t si[8], so[8];
  vec_to_bytes(key, 32, k);
  auth_midstates(k, si, so);
  state_to_vec(si, mid_i);
  state_to_vec(so, mid_o);
}

/* Lockout length in ticks after the n-th consecutive counting failure. */
int auth_dpi_lock_ticks(int n, int fail_limit, int lock_base, int lock_shift_max) {
  return (int)auth_lock_ticks((uint32_t)n, (uint32_t)fail_limit, (uint32_t)lock_base,
                              (uint32_t)lock_shift_max);
}

#ifdef __cplusplus
}
#endif
