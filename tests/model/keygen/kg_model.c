/*
 * Reference model of puf_keygen (key generator specification sections 4, 7,
 * 10 and 11): a transaction-level model of the command flows over the code,
 * hash and message definitions.
 */
#include "kg_model.h"

#include <string.h>

/* ------------------------------------------------------------------------ */
/* bit vectors and derived constants                                        */
/* ------------------------------------------------------------------------ */

int kg_bit_get(const kg_bits256_t *v, int i) {
  return (int)((v->w[i >> 6] >> (i & 63)) & 1u);
}

void kg_bit_set(kg_bits256_t *v, int i, int value) {
  uint64_t mask = 1ull << (i & 63);
  if (value) {
    v->w[i >> 6] |= mask;
  } else {
    v->w[i >> 6] &= ~mask;
  }
}

int kg_rep_len_legal(int rep_len) {
  return rep_len >= 1 && rep_len <= KG_REP_LEN_MAX && (rep_len & 1) == 1;
}

int kg_resp_words(int rep_len) { return 8 * rep_len; }
int kg_helper_words(int rep_len) { return 8 * rep_len + 3; }
int kg_mid_blocks(int rep_len) { return (rep_len - 1) / 2; }
int kg_sha_blocks(int rep_len) { return kg_mid_blocks(rep_len) + 1; }
int kg_msg_bits(int rep_len) { return 32 * (kg_resp_words(rep_len) + 1); }

uint32_t kg_header(int rep_len) {
  return (KG_HEADER_MAGIC << 16) | (KG_FORMAT_VERSION << 8) |
         ((uint32_t)rep_len & 0xFFu);
}

/* ------------------------------------------------------------------------ */
/* GF(2^8)                                                                  */
/* ------------------------------------------------------------------------ */

static uint8_t g_exp[255];
static int g_log[256];
static int g_tables_ready = 0;

static void gf_tables(void) {
  unsigned x = 1;
  int i;
  if (g_tables_ready) return;
  for (i = 0; i < 256; i++) g_log[i] = -1;
  for (i = 0; i < 255; i++) {
    g_exp[i] = (uint8_t)x;
    g_log[x] = i;
    x <<= 1;
    if (x & 0x100u) x ^= KG_GF_POLY;
  }
  g_tables_ready = 1;
}

uint8_t kg_gf_mul(uint8_t a, uint8_t b) {
  gf_tables();
  if (a == 0 || b == 0) return 0;
  return g_exp[(g_log[a] + g_log[b]) % 255];
}

uint8_t kg_gf_pow_alpha(int e) {
  int r = e % 255;
  gf_tables();
  if (r < 0) r += 255;
  return g_exp[r];
}

uint8_t kg_gf_inv(uint8_t a) {
  gf_tables();
  if (a == 0) return 0;
  return g_exp[(255 - g_log[a]) % 255];
}

/* ------------------------------------------------------------------------ */
/* inner code                                                               */
/* ------------------------------------------------------------------------ */

int kg_rep_decode_group(uint32_t group_bits, int rep_len, int *disagreements) {
  int ones = 0;
  int r;
  for (r = 0; r < rep_len; r++) ones += (int)((group_bits >> r) & 1u);
  if (disagreements != NULL) {
    *disagreements = ones < rep_len - ones ? ones : rep_len - ones;
  }
  return 2 * ones > rep_len;
}

void kg_rep_encode(const kg_bits256_t *cw, int rep_len, uint32_t *words) {
  int nwords = kg_resp_words(rep_len);
  int b;
  memset(words, 0, (size_t)nwords * sizeof(uint32_t));
  for (b = 0; b < 32 * nwords; b++) {
    if (kg_bit_get(cw, b / rep_len)) words[b >> 5] |= 1u << (b & 31);
  }
}

int kg_rep_decode(const uint32_t *y, int rep_len, kg_bits256_t *cw) {
  int inner = 0;
  int g;
  memset(cw, 0, sizeof(*cw));
  for (g = 0; g < KG_N; g++) {
    uint32_t bits = 0;
    int r;
    int dis;
    for (r = 0; r < rep_len; r++) {
      int b = g * rep_len + r;
      bits |= ((y[b >> 5] >> (b & 31)) & 1u) << r;
    }
    kg_bit_set(cw, g, kg_rep_decode_group(bits, rep_len, &dis));
    inner += dis;
  }
  return inner;
}

/* ------------------------------------------------------------------------ */
/* BCH(255,191)                                                             */
/* ------------------------------------------------------------------------ */

/* Division of x^64 m(x) by g(x), highest degree first (c_255 = 0 included). */
uint64_t kg_bch_parity(const kg_bits256_t *msg) {
  uint64_t r = 0;
  int pos;
  for (pos = 255; pos >= 64; pos--) {
    int b = pos - 64 < KG_K ? kg_bit_get(msg, pos - 64) : 0;
    int f = b ^ (int)(r >> 63);
    r = (r << 1) ^ (f ? KG_BCH_G : 0);
  }
  return r;
}

void kg_bch_encode(const kg_bits256_t *msg, kg_bits256_t *cw) {
  uint64_t parity = kg_bch_parity(msg);
  int b;
  memset(cw, 0, sizeof(*cw));
  cw->w[0] = parity;
  for (b = 0; b < KG_K; b++) kg_bit_set(cw, 64 + b, kg_bit_get(msg, b));
}

void kg_bch_syndromes(const kg_bits256_t *rx, uint8_t syn[16]) {
  int j;
  int i;
  gf_tables();
  for (j = 1; j <= 16; j++) {
    uint8_t s = 0;
    for (i = 0; i < KG_N; i++) {
      if (kg_bit_get(rx, i)) s ^= g_exp[(i * j) % 255];
    }
    syn[j - 1] = s;
  }
}

void kg_bch_bm(const uint8_t syn[16], uint8_t lambda[KG_T + 1], int *len,
               kg_bm_iter_t trace[KG_T]) {
  uint8_t lam[KG_T + 1];
  uint8_t bb[KG_T + 1];
  uint8_t next[KG_T + 1];
  uint8_t gamma = 1;
  int ell = 0;
  int i;
  int j;
  memset(lam, 0, sizeof(lam));
  memset(bb, 0, sizeof(bb));
  lam[0] = 1;
  bb[1] = 1;
  for (i = 0; i < KG_T; i++) {
    uint8_t delta = 0;
    int update;
    for (j = 0; j <= KG_T; j++) {
      int k = 2 * i + 1 - j;
      if (k >= 1) delta ^= kg_gf_mul(lam[j], syn[k - 1]);
    }
    for (j = 0; j <= KG_T; j++) {
      next[j] = kg_gf_mul(gamma, lam[j]) ^ kg_gf_mul(delta, bb[j]);
    }
    update = delta != 0 && ell <= i;
    /* B = x^2 Lambda or x^2 B, coefficients above x^8 dropped */
    for (j = KG_T; j >= 0; j--) {
      uint8_t src = j >= 2 ? (update ? lam[j - 2] : bb[j - 2]) : 0;
      bb[j] = src;
    }
    if (update) {
      ell = 2 * i + 1 - ell;
      gamma = delta;
    }
    memcpy(lam, next, sizeof(lam));
    if (trace != NULL) {
      trace[i].delta = delta;
      trace[i].update = update;
      trace[i].len = ell;
      memcpy(trace[i].lambda, lam, sizeof(lam));
    }
  }
  memcpy(lambda, lam, sizeof(lam));
  *len = ell;
}

void kg_bch_decode(const kg_bits256_t *rx, kg_bch_result_t *res) {
  int p;
  int k;
  memset(res, 0, sizeof(*res));
  kg_bch_syndromes(rx, res->syn);
  kg_bch_bm(res->syn, res->lambda, &res->len, NULL);
  res->out = *rx;
  kg_bit_set(&res->out, 255, 0);
  for (p = 0; p < KG_N; p++) {
    uint8_t e = res->lambda[0];
    for (k = 1; k <= KG_T; k++) {
      e ^= kg_gf_mul(res->lambda[k], kg_gf_pow_alpha(-k * p));
    }
    if (e == 0) {
      kg_bit_set(&res->out, p, !kg_bit_get(&res->out, p));
      res->roots++;
    }
  }
  res->fail = res->len > KG_T || res->roots != res->len;
  res->outer = res->fail ? KG_OUTER_FAIL : res->roots;
}

/* ------------------------------------------------------------------------ */
/* SHA-256, FIPS 180-4 ("Secure Hash Standard (SHS)") Sections 4.1.2, 4.2.2, */
/* 5.1.1, 5.3.3 and 6.2                                                      */
/* ------------------------------------------------------------------------ */

const uint32_t kg_sha256_iv[8] = {0x6a09e667u, 0xbb67ae85u, 0x3c6ef372u,
                                  0xa54ff53au, 0x510e527fu, 0x9b05688cu,
                                  0x1f83d9abu, 0x5be0cd19u};

static const uint32_t g_sha_k[64] = {
    0x428a2f98u, 0x71374491u, 0xb5c0fbcfu, 0xe9b5dba5u, 0x3956c25bu,
    0x59f111f1u, 0x923f82a4u, 0xab1c5ed5u, 0xd807aa98u, 0x12835b01u,
    0x243185beu, 0x550c7dc3u, 0x72be5d74u, 0x80deb1feu, 0x9bdc06a7u,
    0xc19bf174u, 0xe49b69c1u, 0xefbe4786u, 0x0fc19dc6u, 0x240ca1ccu,
    0x2de92c6fu, 0x4a7484aau, 0x5cb0a9dcu, 0x76f988dau, 0x983e5152u,
    0xa831c66du, 0xb00327c8u, 0xbf597fc7u, 0xc6e00bf3u, 0xd5a79147u,
    0x06ca6351u, 0x14292967u, 0x27b70a85u, 0x2e1b2138u, 0x4d2c6dfcu,
    0x53380d13u, 0x650a7354u, 0x766a0abbu, 0x81c2c92eu, 0x92722c85u,
    0xa2bfe8a1u, 0xa81a664bu, 0xc24b8b70u, 0xc76c51a3u, 0xd192e819u,
    0xd6990624u, 0xf40e3585u, 0x106aa070u, 0x19a4c116u, 0x1e376c08u,
    0x2748774cu, 0x34b0bcb5u, 0x391c0cb3u, 0x4ed8aa4au, 0x5b9cca4fu,
    0x682e6ff3u, 0x748f82eeu, 0x78a5636fu, 0x84c87814u, 0x8cc70208u,
    0x90befffau, 0xa4506cebu, 0xbef9a3f7u, 0xc67178f2u};

static uint32_t rotr(uint32_t x, int n) { return (x >> n) | (x << (32 - n)); }

void kg_sha256_block(uint32_t h[8], const uint8_t block[64]) {
  uint32_t w[64];
  uint32_t a, b, c, d, e, f, g, hh;
  int t;
  for (t = 0; t < 16; t++) {
    w[t] = ((uint32_t)block[4 * t] << 24) | ((uint32_t)block[4 * t + 1] << 16) |
           ((uint32_t)block[4 * t + 2] << 8) | (uint32_t)block[4 * t + 3];
  }
  for (t = 16; t < 64; t++) {
    uint32_t s0 = rotr(w[t - 15], 7) ^ rotr(w[t - 15], 18) ^ (w[t - 15] >> 3);
    uint32_t s1 = rotr(w[t - 2], 17) ^ rotr(w[t - 2], 19) ^ (w[t - 2] >> 10);
    w[t] = s1 + w[t - 7] + s0 + w[t - 16];
  }
  a = h[0];
  b = h[1];
  c = h[2];
  d = h[3];
  e = h[4];
  f = h[5];
  g = h[6];
  hh = h[7];
  for (t = 0; t < 64; t++) {
    uint32_t big_s1 = rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25);
    uint32_t ch = (e & f) ^ (~e & g);
    uint32_t t1 = hh + big_s1 + ch + g_sha_k[t] + w[t];
    uint32_t big_s0 = rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22);
    uint32_t maj = (a & b) ^ (a & c) ^ (b & c);
    uint32_t t2 = big_s0 + maj;
    hh = g;
    g = f;
    f = e;
    e = d + t1;
    d = c;
    c = b;
    b = a;
    a = t1 + t2;
  }
  h[0] += a;
  h[1] += b;
  h[2] += c;
  h[3] += d;
  h[4] += e;
  h[5] += f;
  h[6] += g;
  h[7] += hh;
}

void kg_sha256(const uint8_t *msg, size_t len, uint8_t digest[32]) {
  uint32_t h[8];
  uint8_t block[64];
  size_t done = 0;
  uint64_t bits = (uint64_t)len * 8u;
  size_t rest;
  int i;
  memcpy(h, kg_sha256_iv, sizeof(h));
  while (len - done >= 64) {
    kg_sha256_block(h, msg + done);
    done += 64;
  }
  rest = len - done;
  memset(block, 0, sizeof(block));
  if (rest > 0) memcpy(block, msg + done, rest);
  block[rest] = 0x80;
  if (rest >= 56) {
    kg_sha256_block(h, block);
    memset(block, 0, sizeof(block));
  }
  for (i = 0; i < 8; i++) block[56 + i] = (uint8_t)(bits >> (56 - 8 * i));
  kg_sha256_block(h, block);
  for (i = 0; i < 32; i++) digest[i] = (uint8_t)(h[i / 4] >> (24 - 8 * (i % 4)));
}

/* ------------------------------------------------------------------------ */
/* KDF messages                                                             */
/* ------------------------------------------------------------------------ */

static uint32_t bswap32(uint32_t x) {
  return (x >> 24) | ((x >> 8) & 0xFF00u) | ((x << 8) & 0xFF0000u) | (x << 24);
}

uint32_t kg_suffix_check(int rep_len) {
  return (0x01u << 24) | (KG_FORMAT_VERSION << 16) |
         (((uint32_t)rep_len & 0xFFu) << 8);
}

uint32_t kg_suffix_key(uint32_t key_id) {
  return (0x02u << 24) | (key_id & 0xFFFFFFu);
}

int kg_kdf_words(uint32_t suffix, const uint32_t *w, int rep_len,
                 uint32_t *words) {
  int rw = kg_resp_words(rep_len);
  int total = 16 * kg_sha_blocks(rep_len);
  int q;
  memset(words, 0, (size_t)total * sizeof(uint32_t));
  for (q = 0; q < rw; q++) words[q] = bswap32(w[q]);
  words[rw] = suffix;
  words[rw + 1] = 0x80000000u;
  words[total - 1] = (uint32_t)kg_msg_bits(rep_len);
  return total;
}

static void words_to_block(const uint32_t *words, uint8_t block[64]) {
  int q;
  for (q = 0; q < 16; q++) {
    uint32_t x = words[q];
    block[4 * q] = (uint8_t)(x >> 24);
    block[4 * q + 1] = (uint8_t)(x >> 16);
    block[4 * q + 2] = (uint8_t)(x >> 8);
    block[4 * q + 3] = (uint8_t)x;
  }
}

void kg_kdf_digest(uint32_t suffix, const uint32_t *w, int rep_len,
                   uint32_t digest[8]) {
  uint32_t words[16 * 8];
  uint8_t block[64];
  int n = kg_kdf_words(suffix, w, rep_len, words);
  int blk;
  memcpy(digest, kg_sha256_iv, 8 * sizeof(uint32_t));
  for (blk = 0; blk < n / 16; blk++) {
    words_to_block(words + 16 * blk, block);
    kg_sha256_block(digest, block);
  }
}

void kg_kdf_midstate(const uint32_t *w, int rep_len, uint32_t v[8]) {
  uint32_t words[16 * 8];
  uint8_t block[64];
  int blk;
  kg_kdf_words(0, w, rep_len, words);
  memcpy(v, kg_sha256_iv, 8 * sizeof(uint32_t));
  for (blk = 0; blk < kg_mid_blocks(rep_len); blk++) {
    words_to_block(words + 16 * blk, block);
    kg_sha256_block(v, block);
  }
}

void kg_kdf_final(const uint32_t v[8], uint32_t suffix, const uint32_t *w,
                  int rep_len, uint32_t digest[8]) {
  uint32_t words[16 * 8];
  uint8_t block[64];
  kg_kdf_words(suffix, w, rep_len, words);
  memcpy(digest, v, 8 * sizeof(uint32_t));
  words_to_block(words + 16 * kg_mid_blocks(rep_len), block);
  kg_sha256_block(digest, block);
}

/* ------------------------------------------------------------------------ */
/* command flows                                                            */
/* ------------------------------------------------------------------------ */

int kg_model_init(kg_model_t *m, int rep_len) {
  memset(m, 0, sizeof(*m));
  if (!kg_rep_len_legal(rep_len)) return -1;
  m->rep_len = rep_len;
  return 0;
}

void kg_model_push_rng(kg_model_t *m, uint32_t word) {
  if (m->num_rng < KG_RNG_WORDS) m->rng[m->num_rng++] = word;
}

void kg_model_push_resp_last(kg_model_t *m, uint32_t word, int last) {
  if (m->num_resp < KG_RESP_WORDS_MAX) {
    m->resp_last[m->num_resp] = (uint8_t)(last != 0);
    m->resp[m->num_resp++] = word;
  }
}

void kg_model_push_resp(kg_model_t *m, uint32_t word) {
  kg_model_push_resp_last(m, word, 1);
}

void kg_model_clear_streams(kg_model_t *m) {
  m->num_rng = 0;
  m->num_resp = 0;
}

void kg_model_key_clear(kg_model_t *m) {
  m->key_valid = 0;
  memset(m->key, 0, sizeof(m->key));
}

/* The injected alarm or abort hits at this point of the flow. */
static int event_at(const kg_model_t *m, int phase, int transfers) {
  return m->event.code != 0 && m->event.phase == phase &&
         (m->event.transfers == transfers ||
          (phase != KG_PH_RNG && phase != KG_PH_RESP));
}

/* Bits at and above W_BITS (the top REP_LEN bits of the last word) to 0. */
static uint32_t last_word_mask(int rep_len) {
  return 0xFFFFFFFFu >> rep_len;
}

static int finish(kg_model_t *m, int phase, int err) {
  m->end_phase = phase;
  m->err = err;
  m->irq_done = err == KG_ERR_NONE;
  m->irq_error = err != KG_ERR_NONE;
  if (err != KG_ERR_NONE && m->cmd == KG_CMD_ENROLL) m->helper[0] = 0;
  m->num_rng = 0;
  m->num_resp = 0;
  memset(&m->event, 0, sizeof(m->event));
  return err;
}

#define EVENT_CHECK(ph, n)                                         \
  do {                                                             \
    if (event_at(m, (ph), (n))) return finish(m, (ph), m->event.code); \
  } while (0)

static void reform_w(kg_model_t *m) {
  uint32_t rep[KG_RESP_WORDS_MAX];
  int rw = kg_resp_words(m->rep_len);
  int j;
  kg_rep_encode(&m->cw, m->rep_len, rep);
  for (j = 0; j < rw; j++) m->w[j] = m->helper[1 + j] ^ rep[j];
  m->w[rw - 1] &= last_word_mask(m->rep_len);
}

/* Both digests from the midstate of the shared whole blocks of w. */
static void hash_check(kg_model_t *m) {
  uint32_t d[8];
  kg_kdf_midstate(m->w, m->rep_len, m->midstate);
  kg_kdf_final(m->midstate, kg_suffix_check(m->rep_len), m->w, m->rep_len, d);
  m->check[0] = d[0];
  m->check[1] = d[1];
  m->check_valid = 1;
}

static int enroll(kg_model_t *m) {
  int rep_len = m->rep_len;
  int rw = kg_resp_words(rep_len);
  uint32_t rep[KG_RESP_WORDS_MAX];
  kg_bits256_t msg;
  int j;
  m->helper[0] = 0;
  memset(&msg, 0, sizeof(msg));
  for (j = 0; j < KG_RNG_WORDS; j++) {
    EVENT_CHECK(KG_PH_RNG, j);
    if (j >= m->num_rng) return finish(m, KG_PH_RNG, KG_ERR_RNG_TIMEOUT);
    msg.w[j / 2] |= (uint64_t)m->rng[j] << (32 * (j % 2));
    m->rng_taken++;
  }
  kg_bit_set(&msg, 191, 0);
  EVENT_CHECK(KG_PH_ENCODE, 0);
  kg_bch_encode(&msg, &m->cw);
  kg_rep_encode(&m->cw, rep_len, rep);
  for (j = 0; j < rw; j++) {
    EVENT_CHECK(KG_PH_RESP, j);
    if (j >= m->num_resp) return finish(m, KG_PH_RESP, KG_ERR_RESP_TIMEOUT);
    m->resp_taken++;
    /* the command's last word must end a committed group */
    if (j == rw - 1 && !m->resp_last[j]) {
      memset(m->w, 0, sizeof(m->w));
      return finish(m, KG_PH_RESP, KG_ERR_FRAMING);
    }
    m->w[j] = m->resp[j];
    if (j == rw - 1) m->w[j] &= last_word_mask(rep_len);
    m->helper[1 + j] = m->w[j] ^ rep[j];
  }
  EVENT_CHECK(KG_PH_HASH_CHECK, 0);
  hash_check(m);
  m->helper[rw + 1] = m->check[0];
  EVENT_CHECK(KG_PH_CHECK, 0);
  m->helper[rw + 2] = m->check[1];
  EVENT_CHECK(KG_PH_HASH_KEY, 0);
  kg_kdf_final(m->midstate, kg_suffix_key(m->key_id), m->w, rep_len, m->key);
  m->key_valid = 1;
  m->helper[0] = kg_header(rep_len);
  return finish(m, KG_PH_HASH_KEY, KG_ERR_NONE);
}

static int reconstruct(kg_model_t *m) {
  int rep_len = m->rep_len;
  int rw = kg_resp_words(rep_len);
  uint32_t y[KG_RESP_WORDS_MAX];
  int inner;
  int j;
  EVENT_CHECK(KG_PH_HEADER, 0);
  if (m->helper[0] != kg_header(rep_len)) {
    return finish(m, KG_PH_HEADER, KG_ERR_HEADER);
  }
  for (j = 0; j < rw; j++) {
    EVENT_CHECK(KG_PH_RESP, j);
    if (j >= m->num_resp) return finish(m, KG_PH_RESP, KG_ERR_RESP_TIMEOUT);
    m->resp_taken++;
    if (j == rw - 1 && !m->resp_last[j]) {
      return finish(m, KG_PH_RESP, KG_ERR_FRAMING);
    }
    y[j] = m->resp[j] ^ m->helper[1 + j];
  }
  EVENT_CHECK(KG_PH_DECODE, 0);
  inner = kg_rep_decode(y, rep_len, &m->cw_rx);
  kg_bch_decode(&m->cw_rx, &m->dec);
  m->inner = inner;
  m->outer = m->dec.outer;
  if (m->dec.fail) return finish(m, KG_PH_DECODE, KG_ERR_DECODE);
  m->cw = m->dec.out;
  reform_w(m);
  EVENT_CHECK(KG_PH_HASH_CHECK, 0);
  hash_check(m);
  EVENT_CHECK(KG_PH_CHECK, 0);
  if (m->check[0] != m->helper[rw + 1] || m->check[1] != m->helper[rw + 2]) {
    return finish(m, KG_PH_CHECK, KG_ERR_CHECK);
  }
  EVENT_CHECK(KG_PH_HASH_KEY, 0);
  kg_kdf_final(m->midstate, kg_suffix_key(m->key_id), m->w, rep_len, m->key);
  m->key_valid = 1;
  return finish(m, KG_PH_HASH_KEY, KG_ERR_NONE);
}

int kg_model_run(kg_model_t *m, int cmd) {
  /* a start clears ERR_CODE, CORRECTIONS and the key port */
  m->cmd = cmd == KG_CMD_RECONSTRUCT ? KG_CMD_RECONSTRUCT : KG_CMD_ENROLL;
  m->err = KG_ERR_NONE;
  m->inner = 0;
  m->outer = 0;
  m->rng_taken = 0;
  m->resp_taken = 0;
  m->check_valid = 0;
  memset(m->check, 0, sizeof(m->check));
  memset(&m->cw, 0, sizeof(m->cw));
  memset(&m->cw_rx, 0, sizeof(m->cw_rx));
  memset(m->w, 0, sizeof(m->w));
  memset(m->midstate, 0, sizeof(m->midstate));
  memset(&m->dec, 0, sizeof(m->dec));
  kg_model_key_clear(m);
  return m->cmd == KG_CMD_ENROLL ? enroll(m) : reconstruct(m);
}

uint32_t kg_model_status(const kg_model_t *m) {
  return ((uint32_t)(m->key_valid & 1) << 1) | ((uint32_t)(m->cmd & 1) << 2) |
         (((uint32_t)m->err & 0xFu) << 4);
}

uint32_t kg_model_corrections(const kg_model_t *m) {
  return ((uint32_t)m->inner & 0xFFFFu) | (((uint32_t)m->outer & 0xFu) << 16);
}
