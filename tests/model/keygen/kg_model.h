/*
 * Reference model of puf_keygen: repetition code, BCH(255,191,t=8) over
 * GF(2^8), SHA-256, the KDF message layouts and the two command flows (key
 * generator specification sections 4, 7, 10 and 11).
 */
#ifndef KG_MODEL_H
#define KG_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define KG_N 255
#define KG_K 191
#define KG_T 8
#define KG_CW_BITS 256
#define KG_RNG_WORDS 6
#define KG_REP_LEN_MAX 15
#define KG_RESP_WORDS_MAX (8 * KG_REP_LEN_MAX)
#define KG_HELPER_WORDS_MAX (KG_RESP_WORDS_MAX + 3)
#define KG_GF_POLY 0x11Du
#define KG_BCH_G 0x6CE707E26B6F9977ull /* low 64 coefficients, x^64 implied */
#define KG_HEADER_MAGIC 0x4B47u
#define KG_FORMAT_VERSION 0x01u
#define KG_OUTER_FAIL 0xF

/* Error codes as in STATUS.ERR_CODE. */
enum {
  KG_ERR_NONE = 0,
  KG_ERR_HEADER = 1,
  KG_ERR_DECODE = 2,
  KG_ERR_CHECK = 3,
  KG_ERR_RESP_TIMEOUT = 4,
  KG_ERR_RNG_TIMEOUT = 5,
  KG_ERR_HEALTH = 6,
  KG_ERR_ABORTED = 7,
  KG_ERR_FRAMING = 8
};

/* Phases as STATUS.PHASE shows them. */
enum {
  KG_PH_IDLE = 0,
  KG_PH_HEADER = 1,
  KG_PH_RNG = 2,
  KG_PH_ENCODE = 3,
  KG_PH_RESP = 4,
  KG_PH_DECODE = 5,
  KG_PH_HASH_CHECK = 6,
  KG_PH_CHECK = 7,
  KG_PH_HASH_KEY = 8,
  KG_PH_START = 9 /* the start cycle only; never an end phase */
};

enum { KG_CMD_ENROLL = 0, KG_CMD_RECONSTRUCT = 1 };

/* 256-bit vector: bit i is bit i%64 of w[i/64]. */
typedef struct {
  uint64_t w[4];
} kg_bits256_t;

int kg_bit_get(const kg_bits256_t *v, int i);
void kg_bit_set(kg_bits256_t *v, int i, int value);

/* Derived constants of REP_LEN (specification section 2). */
int kg_rep_len_legal(int rep_len);
int kg_resp_words(int rep_len);
int kg_helper_words(int rep_len);
int kg_mid_blocks(int rep_len);
int kg_sha_blocks(int rep_len);
int kg_msg_bits(int rep_len);
uint32_t kg_header(int rep_len);

/* GF(2^8), polynomial basis, field polynomial 0x11D. */
uint8_t kg_gf_mul(uint8_t a, uint8_t b);
uint8_t kg_gf_pow_alpha(int e); /* alpha^e, any integer e */
uint8_t kg_gf_inv(uint8_t a);   /* a != 0 */

/* ---- inner code ------------------------------------------------------- */

/* Majority of one group: bit r of group_bits is group bit r (r < rep_len). */
int kg_rep_decode_group(uint32_t group_bits, int rep_len, int *disagreements);

/*
 * Rep(c) as RESP_WORDS words: bit b of the sequence (bit b%32 of word b/32)
 * is c_(b / rep_len).
 */
void kg_rep_encode(const kg_bits256_t *cw, int rep_len, uint32_t *words);

/*
 * Majority decode of y (RESP_WORDS words) into c'_0 .. c'_254 (c'_255 = 0);
 * returns INNER, the sum of the 255 groups' disagreements.
 */
int kg_rep_decode(const uint32_t *y, int rep_len, kg_bits256_t *cw);

/* ---- outer code ------------------------------------------------------- */

/* msg bit b = m_b (b < 191) -> parity bits c_0 .. c_63 (bit i = c_i). */
uint64_t kg_bch_parity(const kg_bits256_t *msg);
/* codeword c_0 .. c_254 (c_255 = 0) of message m_0 .. m_190 */
void kg_bch_encode(const kg_bits256_t *msg, kg_bits256_t *cw);

/* S_1 .. S_16 of c'_0 .. c'_254 (syn[j-1] = S_j). */
void kg_bch_syndromes(const kg_bits256_t *rx, uint8_t syn[16]);

/* State of the inversionless Berlekamp-Massey after one iteration. */
typedef struct {
  uint8_t delta;
  int update;
  int len;
  uint8_t lambda[KG_T + 1];
} kg_bm_iter_t;

/*
 * The binary inversionless Berlekamp-Massey of section 7.2 over S_1 .. S_15;
 * lambda[j] = Lambda_j and *len = L at the end; trace (may be NULL) gets
 * the state after each of the 8 iterations.
 */
void kg_bch_bm(const uint8_t syn[16], uint8_t lambda[KG_T + 1], int *len,
               kg_bm_iter_t trace[KG_T]);

typedef struct {
  uint8_t syn[16];
  uint8_t lambda[KG_T + 1];
  int len;        /* L */
  int roots;      /* flips made by the Chien search */
  int fail;       /* L > t or roots != L */
  int outer;      /* roots, or KG_OUTER_FAIL on failure */
  kg_bits256_t out; /* rx with the Chien search's flips (also on failure) */
} kg_bch_result_t;

/* Full decode of c'_0 .. c'_254 (bit 255 of rx is ignored). */
void kg_bch_decode(const kg_bits256_t *rx, kg_bch_result_t *res);

/* ---- SHA-256 (FIPS 180-4) --------------------------------------------- */

extern const uint32_t kg_sha256_iv[8];
/* One compression of a 64-byte block into state h[0..7] (H0 .. H7). */
void kg_sha256_block(uint32_t h[8], const uint8_t block[64]);
/* digest[0] is the first digest byte. */
void kg_sha256(const uint8_t *msg, size_t len, uint8_t digest[32]);

/* ---- KDF messages (section 4.5) --------------------------------------- */

/*
 * Padded message as 16 x SHA_BLOCKS big-endian words: the byte
 * swap of each w word, padding and length. Returns the number of words.
 */
int kg_kdf_words(uint32_t suffix, const uint32_t *w, int rep_len,
                 uint32_t *words);
uint32_t kg_suffix_check(int rep_len);
uint32_t kg_suffix_key(uint32_t key_id);
/* SHA-256 of the message with that suffix; digest words H0 .. H7. */
void kg_kdf_digest(uint32_t suffix, const uint32_t *w, int rep_len,
                   uint32_t digest[8]);
/* Midstate V: the chaining value after the MID_BLOCKS whole blocks of w
   (the IV at REP_LEN 1). */
void kg_kdf_midstate(const uint32_t *w, int rep_len, uint32_t v[8]);
/* The digest from V: the final block (last 8 w words, suffix, padding). */
void kg_kdf_final(const uint32_t v[8], uint32_t suffix, const uint32_t *w,
                  int rep_len, uint32_t digest[8]);

/* ---- command flows (sections 4.6, 10 and 11) -------------------------- */

/*
 * An alarm (KG_ERR_HEALTH) or abort (KG_ERR_ABORTED) that ends the command in
 * phase `phase`: in RNG and RESP after `transfers` words of that phase, in
 * the other phases before the phase's own result and buffer writes (except
 * the enrollment CHECK phase, entered after H0 was written). No effect when
 * the command ends before that point or never enters the phase.
 */
typedef struct {
  int code;  /* 0: none */
  int phase;
  int transfers;
} kg_event_t;

typedef struct {
  int rep_len;
  /* host-visible state */
  uint32_t helper[KG_HELPER_WORDS_MAX];
  uint32_t key_id;
  int key_valid;
  uint32_t key[8]; /* H0 .. H7: key_o[255:224] = key[0] */
  int err;
  int cmd;
  int end_phase; /* phase in which the last command ended */
  int inner;
  int outer;
  int irq_done;
  int irq_error;
  /* inputs of the next command */
  uint32_t rng[KG_RNG_WORDS];
  int num_rng;
  uint32_t resp[KG_RESP_WORDS_MAX];
  uint8_t resp_last[KG_RESP_WORDS_MAX]; /* resp_last_i of each word */
  int num_resp;
  kg_event_t event;
  /* results of the last command */
  int rng_taken;
  int resp_taken;
  int check_valid;
  uint32_t check[2];   /* H0, H1 of M_C computed by the command */
  kg_bits256_t cw;     /* c (enrollment: encoded; reconstruction: decoded) */
  kg_bits256_t cw_rx;  /* c' of a reconstruction */
  uint32_t w[KG_RESP_WORDS_MAX]; /* w as hashed */
  uint32_t midstate[8]; /* V of the last check hash (0 before one) */
  kg_bch_result_t dec;
} kg_model_t;

/* Returns 0, or -1 for an illegal REP_LEN. Helper buffer all 0. */
int kg_model_init(kg_model_t *m, int rep_len);
void kg_model_push_rng(kg_model_t *m, uint32_t word);
/* A response word with resp_last_i = 1, or with the flag given. */
void kg_model_push_resp(kg_model_t *m, uint32_t word);
void kg_model_push_resp_last(kg_model_t *m, uint32_t word, int last);
void kg_model_clear_streams(kg_model_t *m);
/* Runs one command on the queued stream words, then empties the queues and
 * the event; returns the error code. Fewer words than the command takes end
 * it with RNG_TIMEOUT or RESP_TIMEOUT after the last one supplied; a
 * RESP_WORDS-th response word without resp_last_i ends it with FRAMING. */
int kg_model_run(kg_model_t *m, int cmd);
void kg_model_key_clear(kg_model_t *m);
uint32_t kg_model_status(const kg_model_t *m);      /* STATUS while idle */
uint32_t kg_model_corrections(const kg_model_t *m); /* CORRECTIONS */

#ifdef __cplusplus
}
#endif

#endif
