/* Reference of puf_auth's cryptography in C (authentication specification,
 * section 6): SHA-256 compression (FIPS 180-4), the HMAC engine's midstates
 * and two-block MAC over a 32-byte K and a 41-byte message, and the lockout
 * length of section 9.2. Cross-checked against Python's hmac module. */
#ifndef AUTH_REF_H
#define AUTH_REF_H
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

void auth_sha256_compress(uint32_t state[8], const uint8_t block[64]);
void auth_midstates(const uint8_t key[32], uint32_t mid_i[8], uint32_t mid_o[8]);
/* HMAC-SHA-256 of a 32-byte key over domain | f1 (16) | f2 (16) | id_h (8). */
void auth_mac41(const uint8_t key[32], uint8_t domain, const uint8_t f1[16],
                const uint8_t f2[16], const uint8_t id_h[8], uint8_t mac[32]);
/* HMAC-SHA-256 with a key of at most 64 bytes over any message. */
void auth_hmac(const uint8_t *key, unsigned key_len, const uint8_t *msg,
               unsigned msg_len, uint8_t mac[32]);
uint32_t auth_lock_ticks(uint32_t n, uint32_t fail_limit, uint32_t lock_base,
                         uint32_t lock_shift_max);

#ifdef __cplusplus
}
#endif
#endif
