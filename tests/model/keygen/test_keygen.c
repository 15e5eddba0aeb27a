/*
 * Self-test of the puf_keygen reference model: SHA-256 on the standard's
 * examples, the field and the code constants, BCH within and beyond t, the
 * worked examples of the key generator specification section 4.7, and both
 * command flows with every error case.
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kg_model.h"

static int g_passed = 0;
static int g_failed = 0;

#define CHECK(cond, ...)                                \
  do {                                                  \
    if (cond) {                                         \
      g_passed++;                                       \
    } else {                                            \
      g_failed++;                                       \
      printf("  check failed (line %d): ", __LINE__);   \
      printf(__VA_ARGS__);                              \
      printf("\n");                                     \
    }                                                   \
  } while (0)

/* splitmix64, fixed seeds */
static uint64_t g_rng_state = 0x4B4731u;

static uint64_t rnd64(void) {
  uint64_t z;
  g_rng_state += 0x9E3779B97F4A7C15ull;
  z = g_rng_state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int rnd_below(int n) { return (int)(rnd64() % (uint64_t)n); }

static int hex_digest_eq(const uint8_t d[32], const char *hex) {
  char buf[65];
  int i;
  for (i = 0; i < 32; i++) snprintf(buf + 2 * i, 3, "%02x", d[i]);
  return strcmp(buf, hex) == 0;
}

static int key_eq_hex(const uint32_t key[8], const char *hex) {
  char buf[65];
  int i;
  for (i = 0; i < 8; i++) snprintf(buf + 8 * i, 9, "%08x", key[i]);
  return strcmp(buf, hex) == 0;
}

/* ------------------------------------------------------------------------ */

/*
 * Digests from "Secure Hash Standard (SHS)" (FIPS 180-4), NIST's example
 * values for SHA-256: "One Block Message Sample" and "Two Block Message
 * Sample"; the one-million-'a' digest from "Secure Hash Standard" (FIPS
 * 180-2), Appendix B.3, "SHA-256 Example (Long Message)".
 */
static void test_sha256(void) {
  const char *two = "abcdbcdecdefdefgefghfghighijhijkijkljklmklmnlmnomnopnopq";
  uint8_t d[32];
  uint8_t *million;
  printf("sha256\n");
  kg_sha256((const uint8_t *)"abc", 3, d);
  CHECK(hex_digest_eq(d, "ba7816bf8f01cfea414140de5dae2223b00361a396177a9cb410ff61f20015ad"),
        "abc");
  kg_sha256((const uint8_t *)two, strlen(two), d);
  CHECK(hex_digest_eq(d, "248d6a61d20638b8e5c026930c3e6039a33ce45964ff2167f6ecedd419db06c1"),
        "two-block message");
  million = (uint8_t *)malloc(1000000);
  memset(million, 'a', 1000000);
  kg_sha256(million, 1000000, d);
  free(million);
  CHECK(hex_digest_eq(d, "cdc76e5c9914fb9281a1c7e284d73e67f1809a48a497200e046d39ccc7112cd0"),
        "one million a");
}

/* ------------------------------------------------------------------------ */

/* binary polynomial product, bit i = coefficient of x^i */
static void poly2_mul(const uint64_t a[2], uint64_t b, uint64_t out[2]) {
  int i;
  out[0] = 0;
  out[1] = 0;
  for (i = 0; i < 64; i++) {
    if ((b >> i) & 1u) {
      out[0] ^= a[0] << i;
      out[1] ^= (a[1] << i) | (i ? a[0] >> (64 - i) : 0);
    }
  }
}

/* minimal polynomial of alpha^j: product of (x + alpha^(j 2^k)) over the coset */
static unsigned min_poly(int j) {
  uint8_t coef[10];
  int coset[8];
  int n = 0;
  int e = j % 255;
  int i;
  int k;
  unsigned out = 0;
  do {
    coset[n++] = e;
    e = (2 * e) % 255;
  } while (e != j % 255);
  memset(coef, 0, sizeof(coef));
  coef[0] = 1;
  for (i = 0; i < n; i++) {
    uint8_t root = kg_gf_pow_alpha(coset[i]);
    for (k = i + 1; k >= 1; k--) coef[k] = coef[k - 1] ^ kg_gf_mul(coef[k], root);
    coef[0] = kg_gf_mul(coef[0], root);
  }
  for (k = 0; k <= n; k++) {
    if (coef[k] > 1) return 0xFFFFFFFFu; /* not binary: error */
    out |= (unsigned)coef[k] << k;
  }
  return out;
}

static void test_field_and_generator(void) {
  static const unsigned table[8] = {0x11D, 0x177, 0x1F3, 0x169,
                                    0x1BD, 0x1E7, 0x12B, 0x1D7};
  uint64_t g[2] = {1, 0};
  uint64_t next[2];
  int order = 0;
  uint8_t x = 1;
  int i;
  printf("field and generator\n");
  do {
    x = kg_gf_mul(x, 2);
    order++;
  } while (x != 1 && order < 300);
  CHECK(order == 255, "order of alpha %d", order);
  CHECK(kg_gf_pow_alpha(255) == 1, "alpha^255");
  CHECK(kg_gf_pow_alpha(-1) == 0x8E && kg_gf_pow_alpha(254) == 0x8E,
        "alpha^-1 = %02X", kg_gf_pow_alpha(-1));
  for (i = 1; i < 256; i++) {
    if (kg_gf_mul((uint8_t)i, kg_gf_inv((uint8_t)i)) != 1) break;
  }
  CHECK(i == 256, "inverse of %d", i);
  for (i = 0; i < 8; i++) {
    unsigned mp = min_poly(2 * i + 1);
    CHECK(mp == table[i], "m%d = %X, table %X", 2 * i + 1, mp, table[i]);
    poly2_mul(g, table[i], next);
    g[0] = next[0];
    g[1] = next[1];
  }
  CHECK(g[1] == 1 && g[0] == KG_BCH_G, "g(x) = %llx_%016llx",
        (unsigned long long)g[1], (unsigned long long)g[0]);
}

/* ------------------------------------------------------------------------ */

static void random_msg(kg_bits256_t *msg) {
  memset(msg, 0, sizeof(*msg));
  msg->w[0] = rnd64();
  msg->w[1] = rnd64();
  msg->w[2] = rnd64() & ((1ull << 63) - 1); /* bits 0 .. 190 */
}

static int bits_equal(const kg_bits256_t *a, const kg_bits256_t *b) {
  return memcmp(a, b, sizeof(*a)) == 0;
}

static void flip_random(kg_bits256_t *v, int count) {
  int done = 0;
  int used[KG_N];
  memset(used, 0, sizeof(used));
  while (done < count) {
    int p = rnd_below(KG_N);
    if (used[p]) continue;
    used[p] = 1;
    kg_bit_set(v, p, !kg_bit_get(v, p));
    done++;
  }
}

static int distance(const kg_bits256_t *a, const kg_bits256_t *b) {
  int d = 0;
  int i;
  for (i = 0; i < 4; i++) d += __builtin_popcountll(a->w[i] ^ b->w[i]);
  return d;
}

static int is_codeword(const kg_bits256_t *c) {
  uint8_t s[16];
  int j;
  kg_bch_syndromes(c, s);
  for (j = 0; j < 16; j++) {
    if (s[j] != 0) return 0;
  }
  return kg_bit_get(c, 255) == 0;
}

static void test_bch_examples(void) {
  kg_bits256_t msg;
  kg_bits256_t cw;
  printf("bch encoder examples (section 4.2)\n");
  memset(&msg, 0, sizeof(msg));
  kg_bit_set(&msg, 0, 1);
  kg_bch_encode(&msg, &cw);
  CHECK(cw.w[0] == 0x6CE707E26B6F9977ull && cw.w[1] == 1 && cw.w[2] == 0 &&
            cw.w[3] == 0,
        "m_0 = 1: c = g(x)");
  memset(&msg, 0, sizeof(msg));
  kg_bit_set(&msg, 190, 1);
  CHECK(kg_bch_parity(&msg) == 0xB67383F135B7CCBBull, "m_190 = 1: parity %016llx",
        (unsigned long long)kg_bch_parity(&msg));
}

static void test_bch_random(void) {
  int trial;
  int within_ok = 0;
  int beyond_fail = 0;
  int beyond_other = 0;
  int beyond_bad = 0;
  int syn_square_bad = 0;
  printf("bch random: 0..t and t+1..2t errors\n");
  for (trial = 0; trial < 900; trial++) {
    kg_bits256_t msg;
    kg_bits256_t cw;
    kg_bits256_t rx;
    kg_bch_result_t res;
    int nerr = trial % 9; /* 0 .. t */
    int j;
    random_msg(&msg);
    kg_bch_encode(&msg, &cw);
    if (!is_codeword(&cw)) {
      CHECK(0, "encoded word has a nonzero syndrome");
      continue;
    }
    rx = cw;
    flip_random(&rx, nerr);
    kg_bch_decode(&rx, &res);
    for (j = 1; j <= 8; j++) {
      if (res.syn[2 * j - 1] != kg_gf_mul(res.syn[j - 1], res.syn[j - 1])) {
        syn_square_bad++;
      }
    }
    if (!res.fail && bits_equal(&res.out, &cw) && res.outer == nerr &&
        res.len == nerr) {
      within_ok++;
    } else {
      CHECK(0, "trial %d, %d errors: fail %d outer %d", trial, nerr, res.fail,
            res.outer);
    }
  }
  CHECK(within_ok == 900, "%d of 900 within t decoded", within_ok);
  CHECK(syn_square_bad == 0, "S_2j != S_j^2 in %d cases", syn_square_bad);
  for (trial = 0; trial < 800; trial++) {
    kg_bits256_t msg;
    kg_bits256_t cw;
    kg_bits256_t rx;
    kg_bch_result_t res;
    int nerr = KG_T + 1 + trial % KG_T; /* t+1 .. 2t */
    random_msg(&msg);
    kg_bch_encode(&msg, &cw);
    rx = cw;
    flip_random(&rx, nerr);
    kg_bch_decode(&rx, &res);
    if (res.fail) {
      beyond_fail++;
      CHECK(res.outer == KG_OUTER_FAIL, "failure outer %d", res.outer);
    } else if (!bits_equal(&res.out, &cw) && is_codeword(&res.out) &&
               distance(&res.out, &rx) == res.outer && res.outer <= KG_T) {
      beyond_other++;
    } else {
      beyond_bad++;
    }
  }
  printf("  beyond t: %d failures, %d other codewords, %d wrong\n", beyond_fail,
         beyond_other, beyond_bad);
  CHECK(beyond_bad == 0, "%d beyond-t results neither failure nor another codeword",
        beyond_bad);
}

static void test_decode_example(void) {
  static const uint8_t syn_exp[16] = {0x9E, 0x5A, 0x6D, 0x94, 0x84, 0xE8,
                                      0xB4, 0x1E, 0x67, 0x03, 0x06, 0xEA,
                                      0xB2, 0x6A, 0x09, 0x49};
  static const uint8_t delta_exp[8] = {0x9E, 0x89, 0xF6, 0, 0, 0, 0, 0};
  static const int update_exp[8] = {1, 1, 1, 0, 0, 0, 0, 0};
  static const int len_exp[8] = {1, 2, 3, 3, 3, 3, 3, 3};
  static const uint8_t lam_exp[5][4] = {{0x01, 0x9E, 0x00, 0x00},
                                        {0x9E, 0x5A, 0x89, 0x00},
                                        {0xB2, 0xB6, 0xA4, 0xA0},
                                        {0x17, 0xE8, 0xC2, 0x3D},
                                        {0x5D, 0x19, 0x36, 0x72}};
  kg_bits256_t msg;
  kg_bits256_t cw;
  kg_bits256_t rx;
  kg_bch_result_t res;
  kg_bm_iter_t trace[KG_T];
  uint8_t lam[KG_T + 1];
  uint8_t scaled[4];
  int ell;
  int i;
  int j;
  printf("decode example (section 4.7)\n");
  memset(&msg, 0, sizeof(msg));
  kg_bit_set(&msg, 0, 1);
  kg_bch_encode(&msg, &cw);
  rx = cw;
  kg_bit_set(&rx, 0, !kg_bit_get(&rx, 0));
  kg_bit_set(&rx, 100, !kg_bit_get(&rx, 100));
  kg_bit_set(&rx, 254, !kg_bit_get(&rx, 254));
  kg_bch_decode(&rx, &res);
  CHECK(memcmp(res.syn, syn_exp, 16) == 0, "syndromes");
  kg_bch_bm(res.syn, lam, &ell, trace);
  for (i = 0; i < 8; i++) {
    CHECK(trace[i].delta == delta_exp[i], "iteration %d delta %02X", i, trace[i].delta);
    CHECK(trace[i].update == update_exp[i], "iteration %d update %d", i, trace[i].update);
    CHECK(trace[i].len == len_exp[i], "iteration %d L %d", i, trace[i].len);
    for (j = 4; j <= KG_T; j++) {
      CHECK(trace[i].lambda[j] == 0, "iteration %d Lambda_%d", i, j);
    }
  }
  for (i = 0; i < 4; i++) {
    CHECK(memcmp(trace[i].lambda, lam_exp[i], 4) == 0, "iteration %d Lambda", i);
  }
  memcpy(scaled, lam_exp[3], 4);
  for (i = 4; i <= 6; i++) {
    for (j = 0; j < 4; j++) scaled[j] = kg_gf_mul(scaled[j], 0xF6);
    CHECK(memcmp(trace[i].lambda, scaled, 4) == 0, "iteration %d: scaled by F6", i);
  }
  CHECK(memcmp(trace[7].lambda, lam_exp[4], 4) == 0, "iteration 7 Lambda");
  CHECK(!res.fail && res.roots == 3 && res.len == 3 && res.outer == 3,
        "roots %d L %d", res.roots, res.len);
  CHECK(bits_equal(&res.out, &cw), "corrected to g(x)");
}

/* ------------------------------------------------------------------------ */

static void test_repetition(void) {
  kg_bits256_t cw;
  kg_bits256_t back;
  uint32_t words[KG_RESP_WORDS_MAX];
  int dis;
  int ok;
  int g;
  int rep_len;
  printf("repetition\n");
  CHECK(kg_rep_decode_group(0x3, 3, &dis) == 1 && dis == 1, "011");
  CHECK(kg_rep_decode_group(0x1, 3, &dis) == 0 && dis == 1, "001");
  CHECK(kg_rep_decode_group(0x7, 3, &dis) == 1 && dis == 0, "111");
  CHECK(kg_rep_decode_group(0x1, 1, &dis) == 1 && dis == 0, "1 at REP_LEN 1");
  CHECK(kg_rep_decode_group(0x7FFF, 15, &dis) == 1 && dis == 0, "15 ones");
  CHECK(kg_rep_decode_group(0x00FF, 15, &dis) == 1 && dis == 7, "8 of 15");
  CHECK(kg_rep_decode_group(0x007F, 15, &dis) == 0 && dis == 7, "7 of 15");
  /* section 4.7, REP_LEN 3 */
  memset(&cw, 0, sizeof(cw));
  cw.w[0] = rnd64();
  cw.w[1] = rnd64();
  cw.w[2] = rnd64();
  cw.w[3] = rnd64() & ~(1ull << 63);
  kg_rep_encode(&cw, 3, words);
  ok = 1;
  for (g = 0; g <= 9; g++) {
    int r;
    for (r = 0; r < 3; r++) {
      ok &= (int)((words[0] >> (3 * g + r)) & 1u) == kg_bit_get(&cw, g);
    }
  }
  ok &= (int)((words[0] >> 30) & 1u) == kg_bit_get(&cw, 10);
  ok &= (int)((words[0] >> 31) & 1u) == kg_bit_get(&cw, 10);
  ok &= (int)(words[1] & 1u) == kg_bit_get(&cw, 10);
  ok &= (int)((words[1] >> 1) & 1u) == kg_bit_get(&cw, 11);
  ok &= (int)((words[1] >> 31) & 1u) == kg_bit_get(&cw, 21);
  CHECK(ok, "REP_LEN 3 word layout");
  /* group 10 spans the word boundary: two of its copies flipped in word 0 */
  words[0] ^= 3u << 30;
  words[1] ^= 1u << 4; /* one copy of c_11 */
  {
    int inner = kg_rep_decode(words, 3, &back);
    kg_bits256_t expect = cw;
    kg_bit_set(&expect, 10, !kg_bit_get(&cw, 10));
    kg_bit_set(&expect, 255, 0);
    CHECK(bits_equal(&back, &expect) && inner == 2, "boundary group: inner %d", inner);
  }
  for (rep_len = 1; rep_len <= 15; rep_len += 2) {
    kg_rep_encode(&cw, rep_len, words);
    kg_rep_decode(words, rep_len, &back);
    {
      kg_bits256_t expect = cw;
      kg_bit_set(&expect, 255, 0);
      CHECK(bits_equal(&back, &expect), "REP_LEN %d round trip", rep_len);
    }
  }
}

/* ------------------------------------------------------------------------ */

static uint32_t lcg_next(uint32_t x) { return 1664525u * x + 1013904223u; }

static void test_kdf_layout(void) {
  uint32_t w[KG_RESP_WORDS_MAX];
  uint32_t words[16 * 8];
  uint32_t digest[8];
  uint8_t bytes[4 + 4 * KG_RESP_WORDS_MAX];
  uint8_t d[32];
  int rep_len;
  int ok_all = 1;
  printf("kdf layout\n");
  for (rep_len = 1; rep_len <= 15; rep_len += 2) {
    int rw = kg_resp_words(rep_len);
    int j;
    int n;
    int ok;
    uint32_t key_id = (uint32_t)rnd64() & 0xFFFFFFu;
    for (j = 0; j < rw; j++) w[j] = (uint32_t)rnd64();
    n = kg_kdf_words(kg_suffix_check(rep_len), w, rep_len, words);
    ok = n == 16 * kg_sha_blocks(rep_len) && words[rw + 1] == 0x80000000u &&
         words[n - 1] == (uint32_t)(32 + 256 * rep_len);
    for (j = rw + 2; j < n - 1; j++) ok &= words[j] == 0;
    CHECK(ok, "REP_LEN %d padding words", rep_len);
    ok = words[rw] == kg_suffix_check(rep_len);
    for (j = 0; j < rw; j++) {
      ok &= words[j] == ((w[j] >> 24) | ((w[j] >> 8) & 0xFF00u) |
                         ((w[j] << 8) & 0xFF0000u) | (w[j] << 24));
    }
    CHECK(ok, "REP_LEN %d w words byte swapped, then the suffix word", rep_len);
    /* byte layout of section 4.5 (the w bytes, then four message bytes)
       through the byte-string SHA-256 */
    for (j = 0; j < 4 * rw; j++) bytes[j] = (uint8_t)(w[j / 4] >> (8 * (j % 4)));
    bytes[4 * rw] = 0x02;
    bytes[4 * rw + 1] = (uint8_t)(key_id >> 16);
    bytes[4 * rw + 2] = (uint8_t)(key_id >> 8);
    bytes[4 * rw + 3] = (uint8_t)key_id;
    kg_sha256(bytes, (size_t)(4 + 4 * rw), d);
    kg_kdf_digest(kg_suffix_key(key_id), w, rep_len, digest);
    for (j = 0; j < 32; j++) {
      ok_all &= d[j] == (uint8_t)(digest[j / 4] >> (24 - 8 * (j % 4)));
    }
    bytes[4 * rw] = 0x01;
    bytes[4 * rw + 1] = 0x01;
    bytes[4 * rw + 2] = (uint8_t)rep_len;
    bytes[4 * rw + 3] = 0x00;
    kg_sha256(bytes, (size_t)(4 + 4 * rw), d);
    kg_kdf_digest(kg_suffix_check(rep_len), w, rep_len, digest);
    for (j = 0; j < 32; j++) {
      ok_all &= d[j] == (uint8_t)(digest[j / 4] >> (24 - 8 * (j % 4)));
    }
  }
  CHECK(ok_all, "word layout digest equals byte layout digest");
  CHECK(kg_suffix_check(5) == 0x01010500u, "M_C suffix at 5");
  CHECK(kg_suffix_key(0xA5C3u) == 0x0200A5C3u, "M_K suffix of KEY_ID 0x00A5C3");
  CHECK(kg_msg_bits(5) == 0x520, "MSG_BITS at 5");
}

static void load_streams(kg_model_t *m, const uint32_t *rng, const uint32_t *resp,
                         int nresp) {
  int j;
  kg_model_clear_streams(m);
  for (j = 0; j < KG_RNG_WORDS; j++) kg_model_push_rng(m, rng[j]);
  for (j = 0; j < nresp; j++) kg_model_push_resp(m, resp[j]);
}

static void test_end_to_end_rep1(void) {
  static const uint32_t rng[6] = {0x3C88596C, 0x5E8885DB, 0x8116017E,
                                  0xB4733AC5, 0x0CF06D60, 0x5E98C13F};
  static const uint32_t resp[8] = {0x3CA1BF79, 0x75C0E284, 0x305F0C13,
                                   0xBDED2256, 0xB78DF5BD, 0x1E02BBF8,
                                   0x34AF4EF7, 0x78EB5FEA};
  static const uint32_t helper_exp[11] = {
      0x4B470101, 0x6305D708, 0xD0B2D739, 0x0CD7557F, 0xE365A78D, 0x369BF4C3,
      0xAA71813D, 0x385F2397, 0x26739ED5, 0x95A04097, 0x7076D60D};
  static const uint32_t mc_exp[4] = {0x79BFA13C, 0x84E2C075, 0x130C5F30,
                                     0x5622EDBD};
  static kg_model_t m;
  uint32_t words[16 * 8];
  uint32_t v[8];
  uint32_t flipped[8];
  int i;
  int err;
  printf("end to end, REP_LEN 1 (section 4.7)\n");
  kg_model_init(&m, 1);
  m.key_id = 0x00A5C3;
  load_streams(&m, rng, resp, 8);
  err = kg_model_run(&m, KG_CMD_ENROLL);
  CHECK(err == KG_ERR_NONE, "enroll err %d", err);
  CHECK(m.cw.w[0] == 0xA57235BD5FA46871ull, "parity %016llx",
        (unsigned long long)m.cw.w[0]);
  for (i = 0; i < 11; i++) {
    CHECK(m.helper[i] == helper_exp[i], "helper %d = %08X", i, m.helper[i]);
  }
  CHECK(m.key_valid && key_eq_hex(m.key, "12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855"),
        "enroll key");
  kg_kdf_words(kg_suffix_check(1), m.w, 1, words);
  CHECK(memcmp(words, mc_exp, sizeof(mc_exp)) == 0 && words[8] == 0x01010100u &&
            words[9] == 0x80000000u && words[15] == 0x120,
        "M_C words 0 .. 3, 8, 9 and 15");
  kg_kdf_midstate(m.w, 1, v);
  CHECK(memcmp(v, kg_sha256_iv, sizeof(v)) == 0, "midstate at REP_LEN 1 is the IV");
  CHECK(m.rng_taken == 6 && m.resp_taken == 8, "words taken");
  CHECK(kg_model_status(&m) == 0x2 && m.irq_done && !m.irq_error, "status %X",
        kg_model_status(&m));
  memcpy(flipped, resp, sizeof(flipped));
  flipped[0] ^= 0xFF;
  load_streams(&m, rng, flipped, 8);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_NONE && m.inner == 0 && m.outer == 8, "reconstruct err %d inner %d outer %d",
        err, m.inner, m.outer);
  CHECK(kg_model_corrections(&m) == 0x80000, "CORRECTIONS %X", kg_model_corrections(&m));
  CHECK(m.key_valid && key_eq_hex(m.key, "12ab873885d566acf8693073ddb7313b541d541c4c4c04ed90625288c9f51855"),
        "reconstructed key");
  CHECK(kg_model_status(&m) == 0x6, "status %X", kg_model_status(&m));
  m.key_id = 1;
  load_streams(&m, rng, flipped, 8);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_NONE && key_eq_hex(m.key, "0134a12e30755f7f1d42b123e41a0085e3688354222838636f973ccc4a84101b"),
        "KEY_ID 1");
  /* nine flipped bits: beyond t */
  flipped[1] ^= 1;
  load_streams(&m, rng, flipped, 8);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_DECODE || err == KG_ERR_CHECK, "nine errors: err %d", err);
  CHECK(!m.key_valid, "no key after nine errors");
}

static void test_end_to_end_rep5(void) {
  static const uint32_t helper_lo[4] = {0x4B470105, 0xC351BF66, 0x7A40E283,
                                        0x4C5F0BED};
  static const uint32_t helper_hi[4] = {0x26FBAEE8, 0x0460FE75, 0xC355C98A,
                                        0x6319A305};
  static const uint32_t mid_exp[8] = {0x0D135B98, 0xDC3962C7, 0x5D2186BE,
                                      0xEC012E3F, 0x49C6A6B0, 0x9FE21F82,
                                      0xA693D4B2, 0x4B421F91};
  uint32_t v[8];
  uint32_t digest[8];
  static const int flips[] = {0, 1, 2, 3, 4, 5, 6, 7, 100, 1000, 1274};
  static kg_model_t m;
  uint32_t rng[6];
  uint32_t resp[40];
  uint32_t x = 1;
  int i;
  int err;
  printf("end to end, REP_LEN 5 (section 4.7)\n");
  for (i = 0; i < 6; i++) {
    x = lcg_next(x);
    rng[i] = x;
  }
  CHECK(rng[0] == 0x3C88596C && rng[5] == 0x5E98C13F, "rng words from the LCG");
  x = 2;
  for (i = 0; i < 40; i++) {
    x = lcg_next(x);
    resp[i] = x;
  }
  kg_model_init(&m, 5);
  m.key_id = 0x00A5C3;
  load_streams(&m, rng, resp, 40);
  err = kg_model_run(&m, KG_CMD_ENROLL);
  CHECK(err == KG_ERR_NONE, "enroll err %d", err);
  for (i = 0; i < 4; i++) {
    CHECK(m.helper[i] == helper_lo[i], "helper %d = %08X", i, m.helper[i]);
    CHECK(m.helper[39 + i] == helper_hi[i], "helper %d = %08X", 39 + i, m.helper[39 + i]);
  }
  CHECK(key_eq_hex(m.key, "e1991dbe3a70f2b7837fb6a2c4662b45d9daa27080be76d636ddcfabec33f825"),
        "enroll key");
  kg_kdf_midstate(m.w, 5, v);
  CHECK(memcmp(v, mid_exp, sizeof(v)) == 0 && memcmp(v, m.midstate, sizeof(v)) == 0,
        "midstate V after the two whole blocks");
  kg_kdf_digest(kg_suffix_check(5), m.w, 5, digest);
  CHECK(key_eq_hex(digest, "c355c98a6319a3055f66769122ec876abdbac80f36082bdbb881628a04e0aa49"),
        "digest of M_C");
  kg_kdf_digest(kg_suffix_key(0x00A5C3), m.w, 5, digest);
  CHECK(memcmp(digest, m.key, sizeof(digest)) == 0,
        "key from the midstate equals SHA-256 of the whole of M_K");
  CHECK((m.helper[40] >> 27) == 0, "top REP_LEN bits of helper word 40");
  for (i = 0; i < (int)(sizeof(flips) / sizeof(flips[0])); i++) {
    resp[flips[i] / 32] ^= 1u << (flips[i] % 32);
  }
  load_streams(&m, rng, resp, 40);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_NONE && m.inner == 5 && m.outer == 2,
        "reconstruct err %d inner %d outer %d", err, m.inner, m.outer);
  CHECK(key_eq_hex(m.key, "e1991dbe3a70f2b7837fb6a2c4662b45d9daa27080be76d636ddcfabec33f825"),
        "reconstructed key");
  m.key_id = 1;
  load_streams(&m, rng, resp, 40);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_NONE && key_eq_hex(m.key, "b9f5d3585ca2ebceb1343d84678a25171555a376fe92ea3fe326490c29314528"),
        "KEY_ID 1");
}

/* ------------------------------------------------------------------------ */

typedef struct {
  uint32_t rng[6];
  uint32_t resp[KG_RESP_WORDS_MAX];
} stream_t;

static void random_stream(stream_t *s, int rep_len) {
  int j;
  for (j = 0; j < 6; j++) s->rng[j] = (uint32_t)rnd64();
  for (j = 0; j < kg_resp_words(rep_len); j++) s->resp[j] = (uint32_t)rnd64();
}

/* Enrollment then reconstruction with `nflip` random response bits flipped. */
static void test_flows_all_rep_len(void) {
  static kg_model_t m;
  stream_t s;
  uint32_t key[8];
  int rep_len;
  printf("enroll and reconstruct, every REP_LEN\n");
  for (rep_len = 1; rep_len <= 15; rep_len += 2) {
    int rw = kg_resp_words(rep_len);
    int trial;
    kg_model_init(&m, rep_len);
    m.key_id = (uint32_t)rnd64() & 0xFFFFFFu;
    random_stream(&s, rep_len);
    load_streams(&m, s.rng, s.resp, rw);
    CHECK(kg_model_run(&m, KG_CMD_ENROLL) == 0, "REP_LEN %d enroll", rep_len);
    CHECK(m.helper[0] == kg_header(rep_len), "REP_LEN %d header", rep_len);
    memcpy(key, m.key, sizeof(key));
    for (trial = 0; trial < 4; trial++) {
      uint32_t resp[KG_RESP_WORDS_MAX];
      int k;
      memcpy(resp, s.resp, sizeof(resp));
      for (k = 0; k < 6; k++) {
        int b = rnd_below(255 * rep_len);
        resp[b / 32] ^= 1u << (b % 32);
      }
      load_streams(&m, s.rng, resp, rw);
      CHECK(kg_model_run(&m, KG_CMD_RECONSTRUCT) == 0 &&
                memcmp(key, m.key, sizeof(key)) == 0,
            "REP_LEN %d trial %d: err %d", rep_len, trial, m.err);
    }
    /* bits at and above W_BITS do not matter */
    {
      uint32_t resp[KG_RESP_WORDS_MAX];
      memcpy(resp, s.resp, sizeof(resp));
      resp[rw - 1] ^= ~(0xFFFFFFFFu >> rep_len);
      load_streams(&m, s.rng, resp, rw);
      CHECK(kg_model_run(&m, KG_CMD_RECONSTRUCT) == 0 && m.inner == 0 &&
                m.outer == 0 && memcmp(key, m.key, sizeof(key)) == 0,
            "REP_LEN %d: dummy group ignored", rep_len);
    }
  }
}

static void test_errors(void) {
  static kg_model_t m;
  static kg_model_t fresh;
  stream_t s;
  uint32_t saved[KG_HELPER_WORDS_MAX];
  int rep_len = 5;
  int rw = kg_resp_words(rep_len);
  int err;
  int j;
  printf("error cases\n");
  kg_model_init(&m, rep_len);
  random_stream(&s, rep_len);
  load_streams(&m, s.rng, s.resp, rw);
  CHECK(kg_model_run(&m, KG_CMD_ENROLL) == 0, "enroll");
  memcpy(saved, m.helper, sizeof(saved));

  /* HEADER: magic, version, REP_LEN */
  {
    static const uint32_t bad[4] = {0x4B460105, 0x4B470205, 0x4B470103, 0x00000000};
    for (j = 0; j < 4; j++) {
      m.helper[0] = bad[j];
      load_streams(&m, s.rng, s.resp, rw);
      err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
      CHECK(err == KG_ERR_HEADER && m.resp_taken == 0 && m.end_phase == KG_PH_HEADER &&
                !m.key_valid && kg_model_corrections(&m) == 0,
            "header %08X: err %d", bad[j], err);
    }
    memcpy(m.helper, saved, sizeof(saved));
  }
  /* DECODE: 12 groups wrong */
  {
    uint32_t resp[KG_RESP_WORDS_MAX];
    memcpy(resp, s.resp, sizeof(resp));
    for (j = 0; j < 5 * 12; j++) resp[j / 32] ^= 1u << (j % 32); /* groups 0 .. 11 */
    load_streams(&m, s.rng, resp, rw);
    err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
    CHECK(err == KG_ERR_DECODE || err == KG_ERR_CHECK, "12 wrong groups: err %d", err);
    if (err == KG_ERR_DECODE) {
      CHECK(m.outer == KG_OUTER_FAIL && (kg_model_corrections(&m) >> 16) == 0xF &&
                !m.key_valid && m.end_phase == KG_PH_DECODE,
            "DECODE: CORRECTIONS %X", kg_model_corrections(&m));
    }
    CHECK(kg_model_status(&m) == (0x4u | ((uint32_t)err << 4)), "status %X",
          kg_model_status(&m));
    CHECK(m.irq_error && !m.irq_done, "ERROR interrupt cause");
  }
  /* CHECK: a changed check word; and a helper bit that the decoder cannot see */
  m.helper[rw + 2] ^= 0x00010000u;
  load_streams(&m, s.rng, s.resp, rw);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_CHECK && !m.key_valid && m.end_phase == KG_PH_CHECK,
        "changed check word: err %d", err);
  memcpy(m.helper, saved, sizeof(saved));
  m.helper[rw + 1] ^= 1u;
  load_streams(&m, s.rng, s.resp, rw);
  CHECK(kg_model_run(&m, KG_CMD_RECONSTRUCT) == KG_ERR_CHECK, "changed H0 word");
  memcpy(m.helper, saved, sizeof(saved));
  /* RESP_TIMEOUT in both commands */
  load_streams(&m, s.rng, s.resp, 17);
  err = kg_model_run(&m, KG_CMD_RECONSTRUCT);
  CHECK(err == KG_ERR_RESP_TIMEOUT && m.resp_taken == 17 && m.end_phase == KG_PH_RESP,
        "reconstruct resp timeout: err %d", err);
  CHECK(memcmp(m.helper, saved, sizeof(saved)) == 0, "reconstruction keeps the buffer");
  load_streams(&m, s.rng, s.resp, 0);
  CHECK(kg_model_run(&m, KG_CMD_RECONSTRUCT) == KG_ERR_RESP_TIMEOUT && m.resp_taken == 0,
        "no response word");
  load_streams(&m, s.rng, s.resp, rw - 1);
  err = kg_model_run(&m, KG_CMD_ENROLL);
  CHECK(err == KG_ERR_RESP_TIMEOUT && m.resp_taken == rw - 1 && m.helper[0] == 0 &&
            !m.key_valid,
        "enroll resp timeout: err %d", err);
  load_streams(&m, s.rng, s.resp, rw);
  CHECK(kg_model_run(&m, KG_CMD_RECONSTRUCT) == KG_ERR_HEADER,
        "helper of a failed enrollment is rejected");
  /* RNG_TIMEOUT */
  kg_model_clear_streams(&m);
  for (j = 0; j < 4; j++) kg_model_push_rng(&m, s.rng[j]);
  for (j = 0; j < rw; j++) kg_model_push_resp(&m, s.resp[j]);
  err = kg_model_run(&m, KG_CMD_ENROLL);
  CHECK(err == KG_ERR_RNG_TIMEOUT && m.rng_taken == 4 && m.resp_taken == 0 &&
            m.end_phase == KG_PH_RNG && m.helper[0] == 0,
        "rng timeout: err %d", err);
  /* HEALTH and ABORTED at every phase of both commands */
  {
    static const int enroll_phases[] = {KG_PH_RNG, KG_PH_ENCODE, KG_PH_RESP,
                                        KG_PH_HASH_CHECK, KG_PH_CHECK, KG_PH_HASH_KEY};
    static const int recon_phases[] = {KG_PH_HEADER, KG_PH_RESP, KG_PH_DECODE,
                                       KG_PH_HASH_CHECK, KG_PH_CHECK, KG_PH_HASH_KEY};
    int code;
    int k;
    for (code = KG_ERR_HEALTH; code <= KG_ERR_ABORTED; code++) {
      for (k = 0; k < 6; k++) {
        int transfers = enroll_phases[k] == KG_PH_RNG ? 3 : 7;
        kg_model_init(&fresh, rep_len);
        memcpy(fresh.helper, saved, sizeof(saved));
        load_streams(&fresh, s.rng, s.resp, rw);
        fresh.event.code = code;
        fresh.event.phase = enroll_phases[k];
        fresh.event.transfers = transfers;
        err = kg_model_run(&fresh, KG_CMD_ENROLL);
        CHECK(err == code && fresh.end_phase == enroll_phases[k] && fresh.helper[0] == 0 &&
                  !fresh.key_valid && fresh.irq_error,
              "enroll event %d in phase %d: err %d", code, enroll_phases[k], err);
        if (enroll_phases[k] == KG_PH_RNG) {
          CHECK(fresh.rng_taken == 3 && fresh.resp_taken == 0, "rng words taken");
        }
        if (enroll_phases[k] == KG_PH_RESP) {
          CHECK(fresh.resp_taken == 7, "resp words taken");
        }
        kg_model_init(&fresh, rep_len);
        memcpy(fresh.helper, saved, sizeof(saved));
        /* one outvoted bit and one wrong group: INNER 1, OUTER 1 */
        s.resp[0] ^= 0x3E1u;
        load_streams(&fresh, s.rng, s.resp, rw);
        s.resp[0] ^= 0x3E1u;
        fresh.event.code = code;
        fresh.event.phase = recon_phases[k];
        fresh.event.transfers = 7;
        err = kg_model_run(&fresh, KG_CMD_RECONSTRUCT);
        CHECK(err == code && fresh.end_phase == recon_phases[k] && !fresh.key_valid &&
                  memcmp(fresh.helper, saved, sizeof(saved)) == 0,
              "reconstruct event %d in phase %d: err %d", code, recon_phases[k], err);
        CHECK(kg_model_corrections(&fresh) ==
                  (recon_phases[k] <= KG_PH_DECODE ? 0u : 0x10001u),
              "CORRECTIONS after event in phase %d: %X", recon_phases[k],
              kg_model_corrections(&fresh));
      }
    }
    /* an event beats the timeout of the same transfer; an event in a phase
     * the command does not reach does nothing */
    kg_model_init(&fresh, rep_len);
    load_streams(&fresh, s.rng, s.resp, 5);
    fresh.event.code = KG_ERR_ABORTED;
    fresh.event.phase = KG_PH_RESP;
    fresh.event.transfers = 5;
    CHECK(kg_model_run(&fresh, KG_CMD_ENROLL) == KG_ERR_ABORTED, "abort over timeout");
    kg_model_init(&fresh, rep_len);
    load_streams(&fresh, s.rng, s.resp, rw);
    fresh.event.code = KG_ERR_HEALTH;
    fresh.event.phase = KG_PH_HEADER;
    CHECK(kg_model_run(&fresh, KG_CMD_ENROLL) == KG_ERR_NONE, "HEADER event in enrollment");
    CHECK(fresh.event.code == 0, "event consumed");
  }
  /* FRAMING: the last word without resp_last_i, earlier words either way */
  {
    uint32_t before[KG_HELPER_WORDS_MAX];
    int last_flags[3] = {0, 1, 0};
    int k;
    for (k = 0; k < 3; k++) {
      /* a previous good record, then an enrollment whose last word lacks last */
      kg_model_init(&fresh, rep_len);
      load_streams(&fresh, s.rng, s.resp, rw);
      CHECK(kg_model_run(&fresh, KG_CMD_ENROLL) == 0, "enroll before FRAMING");
      memcpy(before, fresh.helper, sizeof(before));
      kg_model_clear_streams(&fresh);
      for (j = 0; j < KG_RNG_WORDS; j++) kg_model_push_rng(&fresh, s.rng[j] ^ 0x5A5A5A5Au);
      for (j = 0; j < rw; j++) {
        int last = j == rw - 1 ? 0 : (k == 1 ? 1 : (j % 8 == 7 || j == 3));
        kg_model_push_resp_last(&fresh, s.resp[j] ^ (uint32_t)j, last);
      }
      err = kg_model_run(&fresh, KG_CMD_ENROLL);
      CHECK(err == KG_ERR_FRAMING && fresh.end_phase == KG_PH_RESP && fresh.resp_taken == rw &&
                !fresh.key_valid && !fresh.check_valid && fresh.irq_error &&
                kg_model_corrections(&fresh) == 0,
            "enrollment FRAMING (%d): err %d", k, err);
      CHECK(fresh.helper[0] == 0 && fresh.helper[rw] == before[rw] &&
                fresh.helper[rw + 1] == before[rw + 1] && fresh.helper[rw + 2] == before[rw + 2] &&
                fresh.helper[1] != before[1],
            "enrollment FRAMING: words 1 .. RESP_WORDS-1 written, the last word and the "
            "check words not, word 0 cleared");
      CHECK(kg_model_status(&fresh) == ((uint32_t)KG_ERR_FRAMING << 4), "STATUS after FRAMING %X",
            kg_model_status(&fresh));
      /* reconstruction: FRAMING, nothing decoded, buffer unchanged */
      memcpy(fresh.helper, before, sizeof(before));
      kg_model_clear_streams(&fresh);
      for (j = 0; j < rw; j++) {
        kg_model_push_resp_last(&fresh, s.resp[j], j == rw - 1 ? last_flags[k] : (j & 1));
      }
      err = kg_model_run(&fresh, KG_CMD_RECONSTRUCT);
      if (last_flags[k]) {
        CHECK(err == KG_ERR_NONE && fresh.key_valid, "last word with last, earlier toggling");
      } else {
        CHECK(err == KG_ERR_FRAMING && fresh.resp_taken == rw && !fresh.key_valid &&
                  kg_model_corrections(&fresh) == 0 && fresh.end_phase == KG_PH_RESP &&
                  memcmp(fresh.helper, before, sizeof(before)) == 0,
              "reconstruction FRAMING: err %d", err);
      }
    }
    /* an alarm or abort when the unflagged last word transfers wins over
       FRAMING and drops the word */
    for (k = KG_ERR_HEALTH; k <= KG_ERR_ABORTED; k++) {
      kg_model_init(&fresh, rep_len);
      memcpy(fresh.helper, saved, sizeof(saved));
      kg_model_clear_streams(&fresh);
      for (j = 0; j < rw; j++) kg_model_push_resp_last(&fresh, s.resp[j], j != rw - 1);
      fresh.event.code = k;
      fresh.event.phase = KG_PH_RESP;
      fresh.event.transfers = rw - 1;
      err = kg_model_run(&fresh, KG_CMD_RECONSTRUCT);
      CHECK(err == k && fresh.resp_taken == rw - 1, "event %d over FRAMING: err %d", k, err);
    }
  }
  /* key clear */
  kg_model_init(&fresh, rep_len);
  load_streams(&fresh, s.rng, s.resp, rw);
  kg_model_run(&fresh, KG_CMD_ENROLL);
  CHECK(fresh.key_valid, "key valid");
  kg_model_key_clear(&fresh);
  CHECK(!fresh.key_valid && fresh.key[0] == 0 && fresh.key[7] == 0 &&
            kg_model_status(&fresh) == 0,
        "key cleared");
  CHECK(kg_model_init(&fresh, 4) == -1 && kg_model_init(&fresh, 17) == -1 &&
            kg_model_init(&fresh, 0) == -1,
        "illegal REP_LEN refused");
}

int main(void) {
  test_sha256();
  test_field_and_generator();
  test_bch_examples();
  test_bch_random();
  test_decode_example();
  test_repetition();
  test_kdf_layout();
  test_end_to_end_rep1();
  test_end_to_end_rep5();
  test_flows_all_rep_len();
  test_errors();
  printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
