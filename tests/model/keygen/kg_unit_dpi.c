/*
 * DPI-C entry points of the key generator's sub-unit benches: the KDF message
 * layout, midstate and digests of the reference model on a w of the bench's
 * choosing, and a Chien-search reference written from the key generator
 * specification section 7.3 (the model's decoder has no entry point of it).
 */
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "kg_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static uint32_t unit_w[KG_RESP_WORDS_MAX];
static int unit_w_count;

/* Positions whose bits flip: p in 0 .. 254 with Lambda(alpha^-p) = 0,
   evaluated directly (Horner in x = alpha^-p), position 255 never. */
int kg_unit_chien(const svBitVecVal *lambda, svBitVecVal *flips) {
  uint8_t lam[KG_T + 1];
  int roots = 0;
  int k;
  int pos;
  for (k = 0; k <= KG_T; k++) lam[k] = (uint8_t)(lambda[k / 4] >> (8 * (k % 4)));
  for (k = 0; k < 8; k++) flips[k] = 0;
  for (pos = 0; pos < KG_N; pos++) {
    uint8_t x = kg_gf_pow_alpha(-pos);
    uint8_t value = 0;
    for (k = KG_T; k >= 0; k--) value = (uint8_t)(kg_gf_mul(value, x) ^ lam[k]);
    if (value == 0) {
      flips[pos / 32] |= (svBitVecVal)1u << (pos % 32);
      roots++;
    }
  }
  return roots;
}

/* Lambda(x) = Lambda_0 * prod (1 - alpha^p x) over the count positions given
   (distinct, 0 .. 254): a locator with roots at exactly those positions. */
void kg_unit_locator(int lambda_0, const svBitVecVal *positions, int count,
                     svBitVecVal *lambda) {
  uint8_t lam[KG_T + 1];
  int i;
  int k;
  memset(lam, 0, sizeof lam);
  lam[0] = (uint8_t)lambda_0;
  for (i = 0; i < count && i < KG_T; i++) {
    int pos = (int)((positions[i / 4] >> (8 * (i % 4))) & 0xFFu);
    uint8_t root_inv = kg_gf_pow_alpha(pos);
    for (k = KG_T; k >= 1; k--) lam[k] = (uint8_t)(lam[k] ^ kg_gf_mul(lam[k - 1], root_inv));
  }
  for (k = 0; k < 3; k++) lambda[k] = 0;
  for (k = 0; k <= KG_T; k++) lambda[k / 4] |= (svBitVecVal)lam[k] << (8 * (k % 4));
}

void kg_unit_w_clear(void) {
  memset(unit_w, 0, sizeof unit_w);
  unit_w_count = 0;
}

void kg_unit_w_push(int word) {
  if (unit_w_count < KG_RESP_WORDS_MAX) unit_w[unit_w_count++] = (uint32_t)word;
}

int kg_unit_suffix_check(int rep_len) { return (int)kg_suffix_check(rep_len); }

int kg_unit_suffix_key(int key_id) { return (int)kg_suffix_key((uint32_t)key_id); }

/* Word q of the padded message with this suffix (0 outside the message). */
int kg_unit_msg_word(int rep_len, int suffix, int q) {
  uint32_t words[16 * (KG_REP_LEN_MAX / 2 + 2)];
  int count;
  if (!kg_rep_len_legal(rep_len)) return 0;
  count = kg_kdf_words((uint32_t)suffix, unit_w, rep_len, words);
  return (q >= 0 && q < count) ? (int)words[q] : 0;
}

static void words_to_vec(const uint32_t h[8], svBitVecVal *vec) {
  int i;
  for (i = 0; i < 8; i++) vec[7 - i] = (svBitVecVal)h[i];
}

void kg_unit_midstate(int rep_len, svBitVecVal *v) {
  uint32_t h[8];
  kg_kdf_midstate(unit_w, rep_len, h);
  words_to_vec(h, v);
}

void kg_unit_digest(int rep_len, int suffix, svBitVecVal *digest) {
  uint32_t h[8];
  kg_kdf_digest((uint32_t)suffix, unit_w, rep_len, h);
  words_to_vec(h, digest);
}

#ifdef __cplusplus
}
#endif
