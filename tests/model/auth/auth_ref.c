/* Reference of puf_auth's cryptography in C: see auth_ref.h. */
#include "auth_ref.h"

#include <string.h>

static const uint32_t sha_k[64] = {
    0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1, 0x923f82a4,
    0xab1c5ed5, 0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3, 0x72be5d74, 0x80deb1fe,
    0x9bdc06a7, 0xc19bf174, 0xe49b69c1, 0xefbe4786, 0x0fc19dc6, 0x240ca1cc, 0x2de92c6f,
    0x4a7484aa, 0x5cb0a9dc, 0x76f988da, 0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7,
    0xc6e00bf3, 0xd5a79147, 0x06ca6351, 0x14292967, 0x27b70a85, 0x2e1b2138, 0x4d2c6dfc,
    0x53380d13, 0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85, 0xa2bfe8a1, 0xa81a664b,
    0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070, 0x19a4c116,
    0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a, 0x5b9cca4f, 0x682e6ff3,
    0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208, 0x90befffa, 0xa4506ceb, 0xbef9a3f7,
    0xc67178f2};
static const uint32_t sha_iv[8] = {0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
                                   0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19};

static uint32_t ror32(uint32_t x, unsigned n) { return (x >> n) | (x << (32 - n)); }

void auth_sha256_compress(uint32_t state[8], const uint8_t block[64]) {
  uint32_t w[64];
  for (int t = 0; t < 16; t++)
    w[t] = ((uint32_t)block[4 * t] << 24) | ((uint32_t)block[4 * t + 1] << 16) |
           ((uint32_t)block[4 * t + 2] << 8) | block[4 * t + 3];
  for (int t = 16; t < 64; t++) {
    uint32_t s0 = ror32(w[t - 15], 7) ^ ror32(w[t - 15], 18) ^ (w[t - 15] >> 3);
    uint32_t s1 = ror32(w[t - 2], 17) ^ ror32(w[t - 2], 19) ^ (w[t - 2] >> 10);
    w[t] = w[t - 16] + s0 + w[t - 7] + s1;
  }
  uint32_t v[8];
  memcpy(v, state, sizeof v);
  for (int t = 0; t < 64; t++) {
    uint32_t e = v[4], a = v[0];
    uint32_t t1 = v[7] + (ror32(e, 6) ^ ror32(e, 11) ^ ror32(e, 25)) + ((e & v[5]) ^ (~e & v[6])) +
                  sha_k[t] + w[t];
    uint32_t t2 = (ror32(a, 2) ^ ror32(a, 13) ^ ror32(a, 22)) + ((a & v[1]) ^ (a & v[2]) ^ (v[1] & v[2]));
    memmove(&v[1], &v[0], 7 * sizeof(uint32_t));
    v[4] += t1;
    v[0] = t1 + t2;
  }
  for (int i = 0; i < 8; i++) state[i] += v[i];
}

static void state_bytes(const uint32_t s[8], uint8_t out[32]) {
  for (int i = 0; i < 8; i++) {
    out[4 * i] = (uint8_t)(s[i] >> 24);
    out[4 * i + 1] = (uint8_t)(s[i] >> 16);
    out[4 * i + 2] = (uint8_t)(s[i] >> 8);
    out[4 * i + 3] = (uint8_t)s[i];
  }
}

static void pad_midstate(const uint8_t *key, unsigned key_len, uint8_t pad, uint32_t mid[8]) {
  uint8_t block[64];
  memset(block, 0, sizeof block);
  memcpy(block, key, key_len);
  for (int i = 0; i < 64; i++) block[i] ^= pad;
  memcpy(mid, sha_iv, sizeof sha_iv);
  auth_sha256_compress(mid, block);
}

void auth_midstates(const uint8_t key[32], uint32_t mid_i[8], uint32_t mid_o[8]) {
  pad_midstate(key, 32, 0x36, mid_i);
  pad_midstate(key, 32, 0x5c, mid_o);
}

/* SHA-256 of a message continued from a midstate after prefix_blocks blocks. */
static void hash_from(uint32_t state[8], unsigned prefix_blocks, const uint8_t *msg, unsigned len,
                      uint8_t digest[32]) {
  uint8_t block[64];
  unsigned done = 0;
  uint64_t bits = ((uint64_t)prefix_blocks * 64 + len) * 8;
  while (len - done >= 64) {
    auth_sha256_compress(state, msg + done);
    done += 64;
  }
  unsigned rest = len - done;
  memset(block, 0, sizeof block);
  memcpy(block, msg + done, rest);
  block[rest] = 0x80;
  if (rest >= 56) {
    auth_sha256_compress(state, block);
    memset(block, 0, sizeof block);
  }
  for (int i = 0; i < 8; i++) block[63 - i] = (uint8_t)(bits >> (8 * i));
  auth_sha256_compress(state, block);
  state_bytes(state, digest);
}

void auth_hmac(const uint8_t *key, unsigned key_len, const uint8_t *msg, unsigned msg_len,
               uint8_t mac[32]) {
  uint32_t mid_i[8], mid_o[8];
  uint8_t inner[32];
  pad_midstate(key, key_len, 0x36, mid_i);
  pad_midstate(key, key_len, 0x5c, mid_o);
  hash_from(mid_i, 1, msg, msg_len, inner);
  hash_from(mid_o, 1, inner, 32, mac);
}

void auth_mac41(const uint8_t key[32], uint8_t domain, const uint8_t f1[16], const uint8_t f2[16],
                const uint8_t id_h[8], uint8_t mac[32]) {
  uint8_t msg[41];
  msg[0] = domain;
  memcpy(msg + 1, f1, 16);
  memcpy(msg + 17, f2, 16);
  memcpy(msg + 33, id_h, 8);
  auth_hmac(key, 32, msg, 41, mac);
}

uint32_t auth_lock_ticks(uint32_t n, uint32_t fail_limit, uint32_t lock_base,
                         uint32_t lock_shift_max) {
  if (n < fail_limit) return 0;
  uint32_t shift = n - fail_limit;
  if (shift > lock_shift_max) shift = lock_shift_max;
  return lock_base << shift;
}
