/*
 * SystemVerilog DPI-C entry points of the puf_keygen reference model (key
 * generator specification section 20). A bit [N-1:0] argument is an array of
 * 32-bit svBitVecVal words, vector bit i in bit i%32 of word i/32.
 *
 *   chandle kg_dpi_new(int rep_len);               // null for an illegal REP_LEN
 *   void    kg_dpi_free(chandle h);
 *   void    kg_dpi_set_key_id(chandle h, int key_id);
 *   void    kg_dpi_write_helper(chandle h, int i, int word);
 *   int     kg_dpi_read_helper(chandle h, int i);
 *   void    kg_dpi_push_rng(chandle h, int word);
 *   void    kg_dpi_push_resp(chandle h, int word);     // resp_last_i = 1
 *   void    kg_dpi_push_resp_last(chandle h, int word, int last);
 *   void    kg_dpi_set_event(chandle h, int code, int phase, int transfers);
 *   int     kg_dpi_run(chandle h, int cmd);        // 0 ENROLL, 1 RECONSTRUCT
 *   int     kg_dpi_err(chandle h);                 int kg_dpi_end_phase(chandle h);
 *   int     kg_dpi_status(chandle h);              int kg_dpi_corrections(chandle h);
 *   int     kg_dpi_inner(chandle h);               int kg_dpi_outer(chandle h);
 *   int     kg_dpi_irq_done(chandle h);            int kg_dpi_irq_error(chandle h);
 *   int     kg_dpi_rng_taken(chandle h);           int kg_dpi_resp_taken(chandle h);
 *   int     kg_dpi_key_valid(chandle h);
 *   void    kg_dpi_key(chandle h, output bit [255:0] key);
 *   void    kg_dpi_key_clear(chandle h);
 *   int     kg_dpi_check_valid(chandle h);
 *   int     kg_dpi_check_word(chandle h, int i);   // 0: H0, 1: H1 of M_C
 *   void    kg_dpi_codeword(chandle h, output bit [255:0] cw);
 *   void    kg_dpi_received(chandle h, output bit [255:0] cw);
 *   int     kg_dpi_w_word(chandle h, int j);
 *   int     kg_dpi_msg_word(chandle h, int msg, int q);  // 0 M_C, 1 M_K
 *   void    kg_dpi_midstate(chandle h, output bit [255:0] v);  // of w
 *
 *   void    kg_dpi_sha256_clear();
 *   void    kg_dpi_sha256_byte(int value);
 *   void    kg_dpi_sha256_digest(output bit [255:0] digest);
 *   void    kg_dpi_sha256_block(input bit [255:0] state_in,
 *                               input bit [511:0] block,
 *                               output bit [255:0] state_out);
 *   void    kg_dpi_bch_encode(input bit [190:0] msg, output bit [63:0] parity);
 *   void    kg_dpi_bch_syndromes(input bit [254:0] rx, output bit [127:0] syn);
 *   void    kg_dpi_bch_bm(input bit [127:0] syn, int iter,
 *                         output bit [71:0] lambda, output int len,
 *                         output int delta, output int update);
 *   int     kg_dpi_bch_decode(input bit [254:0] rx, output bit [254:0] corrected,
 *                             output int roots, output int len);  // 1: failure
 *   int     kg_dpi_rep_decode(int group_bits, int rep_len,
 *                             output int disagreements);
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "kg_model.h"
#include "svdpi.h"

#define KG_DPI_SHA_MAX 65536

static kg_model_t *dpi_model(void *h) { return (kg_model_t *)h; }

static void vec_to_bits(const svBitVecVal *v, int nbits, kg_bits256_t *out) {
  int i;
  memset(out, 0, sizeof(*out));
  for (i = 0; i < nbits; i++) {
    kg_bit_set(out, i, (int)((v[i >> 5] >> (i & 31)) & 1u));
  }
}

static void bits_to_vec(const kg_bits256_t *b, int nbits, svBitVecVal *v) {
  int i;
  for (i = 0; i < (nbits + 31) / 32; i++) v[i] = 0;
  for (i = 0; i < nbits; i++) {
    if (kg_bit_get(b, i)) v[i >> 5] |= (svBitVecVal)1u << (i & 31);
  }
}

/* H0 .. H7 into bit [255:0] with H0 in bits 255:224. */
static void state_to_vec(const uint32_t h[8], svBitVecVal *v) {
  int i;
  for (i = 0; i < 8; i++) v[7 - i] = (svBitVecVal)h[i];
}

#ifdef __cplusplus
extern "C" {
#endif

void *kg_dpi_new(int rep_len) {
  kg_model_t *m = (kg_model_t *)calloc(1, sizeof(kg_model_t));
  if (m == NULL) return NULL;
  if (kg_model_init(m, rep_len) != 0) {
    free(m);
    return NULL;
  }
  return m;
}

void kg_dpi_free(void *h) { free(h); }

void kg_dpi_set_key_id(void *h, int key_id) {
  if (h != NULL) dpi_model(h)->key_id = (uint32_t)key_id & 0xFFFFFFu;
}

void kg_dpi_write_helper(void *h, int i, int word) {
  kg_model_t *m = dpi_model(h);
  if (m != NULL && i >= 0 && i < kg_helper_words(m->rep_len)) {
    m->helper[i] = (uint32_t)word;
  }
}

int kg_dpi_read_helper(void *h, int i) {
  kg_model_t *m = dpi_model(h);
  if (m == NULL || i < 0 || i >= kg_helper_words(m->rep_len)) return 0;
  return (int)m->helper[i];
}

void kg_dpi_push_rng(void *h, int word) {
  if (h != NULL) kg_model_push_rng(dpi_model(h), (uint32_t)word);
}

void kg_dpi_push_resp(void *h, int word) {
  if (h != NULL) kg_model_push_resp(dpi_model(h), (uint32_t)word);
}

void kg_dpi_push_resp_last(void *h, int word, int last) {
  if (h != NULL) kg_model_push_resp_last(dpi_model(h), (uint32_t)word, last);
}

void kg_dpi_set_event(void *h, int code, int phase, int transfers) {
  kg_model_t *m = dpi_model(h);
  if (m == NULL) return;
  m->event.code = code;
  m->event.phase = phase;
  m->event.transfers = transfers;
}

int kg_dpi_run(void *h, int cmd) {
  if (h == NULL) return -1;
  return kg_model_run(dpi_model(h), cmd);
}

int kg_dpi_err(void *h) { return h != NULL ? dpi_model(h)->err : -1; }
int kg_dpi_end_phase(void *h) { return h != NULL ? dpi_model(h)->end_phase : 0; }

int kg_dpi_status(void *h) {
  return h != NULL ? (int)kg_model_status(dpi_model(h)) : 0;
}

int kg_dpi_corrections(void *h) {
  return h != NULL ? (int)kg_model_corrections(dpi_model(h)) : 0;
}

int kg_dpi_inner(void *h) { return h != NULL ? dpi_model(h)->inner : 0; }
int kg_dpi_outer(void *h) { return h != NULL ? dpi_model(h)->outer : 0; }
int kg_dpi_irq_done(void *h) { return h != NULL ? dpi_model(h)->irq_done : 0; }
int kg_dpi_irq_error(void *h) { return h != NULL ? dpi_model(h)->irq_error : 0; }
int kg_dpi_rng_taken(void *h) { return h != NULL ? dpi_model(h)->rng_taken : 0; }
int kg_dpi_resp_taken(void *h) { return h != NULL ? dpi_model(h)->resp_taken : 0; }
int kg_dpi_key_valid(void *h) { return h != NULL ? dpi_model(h)->key_valid : 0; }

void kg_dpi_key(void *h, svBitVecVal *key) {
  uint32_t zero[8] = {0};
  state_to_vec(h != NULL ? dpi_model(h)->key : zero, key);
}

void kg_dpi_key_clear(void *h) {
  if (h != NULL) kg_model_key_clear(dpi_model(h));
}

int kg_dpi_check_valid(void *h) {
  return h != NULL ? dpi_model(h)->check_valid : 0;
}

int kg_dpi_check_word(void *h, int i) {
  if (h == NULL || i < 0 || i > 1) return 0;
  return (int)dpi_model(h)->check[i];
}

void kg_dpi_codeword(void *h, svBitVecVal *cw) {
  kg_bits256_t zero;
  memset(&zero, 0, sizeof(zero));
  bits_to_vec(h != NULL ? &dpi_model(h)->cw : &zero, 256, cw);
}

void kg_dpi_received(void *h, svBitVecVal *cw) {
  kg_bits256_t zero;
  memset(&zero, 0, sizeof(zero));
  bits_to_vec(h != NULL ? &dpi_model(h)->cw_rx : &zero, 256, cw);
}

int kg_dpi_w_word(void *h, int j) {
  kg_model_t *m = dpi_model(h);
  if (m == NULL || j < 0 || j >= kg_resp_words(m->rep_len)) return 0;
  return (int)m->w[j];
}

int kg_dpi_msg_word(void *h, int msg, int q) {
  kg_model_t *m = dpi_model(h);
  uint32_t words[16 * 8];
  int n;
  if (m == NULL) return 0;
  n = kg_kdf_words(msg ? kg_suffix_key(m->key_id) : kg_suffix_check(m->rep_len),
                   m->w, m->rep_len, words);
  if (q < 0 || q >= n) return 0;
  return (int)words[q];
}

/* V after the whole blocks of the current w (the IV at REP_LEN 1). */
void kg_dpi_midstate(void *h, svBitVecVal *v) {
  kg_model_t *m = dpi_model(h);
  uint32_t state[8] = {0};
  if (m != NULL) kg_kdf_midstate(m->w, m->rep_len, state);
  state_to_vec(state, v);
}

/* ---- unit-level entry points ---- */

static uint8_t g_sha_buf[KG_DPI_SHA_MAX];
static size_t g_sha_len = 0;

void kg_dpi_sha256_clear(void) { g_sha_len = 0; }

void kg_dpi_sha256_byte(int value) {
  if (g_sha_len < KG_DPI_SHA_MAX) g_sha_buf[g_sha_len++] = (uint8_t)value;
}

void kg_dpi_sha256_digest(svBitVecVal *digest) {
  uint8_t d[32];
  uint32_t h[8];
  int i;
  kg_sha256(g_sha_buf, g_sha_len, d);
  for (i = 0; i < 8; i++) {
    h[i] = ((uint32_t)d[4 * i] << 24) | ((uint32_t)d[4 * i + 1] << 16) |
           ((uint32_t)d[4 * i + 2] << 8) | (uint32_t)d[4 * i + 3];
  }
  state_to_vec(h, digest);
}

/* block[511:504] is the block's first byte (W_0 in bits 511:480). */
void kg_dpi_sha256_block(const svBitVecVal *state_in, const svBitVecVal *block,
                         svBitVecVal *state_out) {
  uint32_t h[8];
  uint8_t bytes[64];
  int i;
  for (i = 0; i < 8; i++) h[i] = (uint32_t)state_in[7 - i];
  for (i = 0; i < 16; i++) {
    uint32_t w = (uint32_t)block[15 - i];
    bytes[4 * i] = (uint8_t)(w >> 24);
    bytes[4 * i + 1] = (uint8_t)(w >> 16);
    bytes[4 * i + 2] = (uint8_t)(w >> 8);
    bytes[4 * i + 3] = (uint8_t)w;
  }
  kg_sha256_block(h, bytes);
  state_to_vec(h, state_out);
}

/* msg bit b = m_b; parity bit i = c_i */
void kg_dpi_bch_encode(const svBitVecVal *msg, svBitVecVal *parity) {
  kg_bits256_t m;
  uint64_t p;
  vec_to_bits(msg, KG_K, &m);
  p = kg_bch_parity(&m);
  parity[0] = (svBitVecVal)(uint32_t)p;
  parity[1] = (svBitVecVal)(uint32_t)(p >> 32);
}

/* S_j in syn[8(j-1) +: 8] */
void kg_dpi_bch_syndromes(const svBitVecVal *rx, svBitVecVal *syn) {
  kg_bits256_t r;
  uint8_t s[16];
  int j;
  vec_to_bits(rx, KG_N, &r);
  kg_bch_syndromes(&r, s);
  for (j = 0; j < 4; j++) syn[j] = 0;
  for (j = 0; j < 16; j++) syn[j / 4] |= (svBitVecVal)s[j] << (8 * (j % 4));
}

/* State after iteration iter (0 .. 7); Lambda_j in lambda[8j +: 8]. */
void kg_dpi_bch_bm(const svBitVecVal *syn, int iter, svBitVecVal *lambda,
                   int *len, int *delta, int *update) {
  uint8_t s[16];
  uint8_t lam[KG_T + 1];
  kg_bm_iter_t trace[KG_T];
  int ell;
  int j;
  for (j = 0; j < 16; j++) s[j] = (uint8_t)(syn[j / 4] >> (8 * (j % 4)));
  kg_bch_bm(s, lam, &ell, trace);
  for (j = 0; j < 3; j++) lambda[j] = 0;
  if (iter < 0 || iter >= KG_T) {
    *len = 0;
    *delta = 0;
    *update = 0;
    return;
  }
  for (j = 0; j <= KG_T; j++) {
    lambda[j / 4] |= (svBitVecVal)trace[iter].lambda[j] << (8 * (j % 4));
  }
  *len = trace[iter].len;
  *delta = trace[iter].delta;
  *update = trace[iter].update;
}

int kg_dpi_bch_decode(const svBitVecVal *rx, svBitVecVal *corrected, int *roots,
                      int *len) {
  kg_bits256_t r;
  kg_bch_result_t res;
  vec_to_bits(rx, KG_N, &r);
  kg_bch_decode(&r, &res);
  bits_to_vec(&res.out, KG_N, corrected);
  *roots = res.roots;
  *len = res.len;
  return res.fail;
}

int kg_dpi_rep_decode(int group_bits, int rep_len, int *disagreements) {
  if (!kg_rep_len_legal(rep_len)) {
    *disagreements = 0;
    return 0;
  }
  return kg_rep_decode_group((uint32_t)group_bits, rep_len, disagreements);
}

#ifdef __cplusplus
}
#endif
