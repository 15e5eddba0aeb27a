"""Python rewrite of the puf_keygen reference model, from the key generator
specification (sections 4, 7, 10, 11 and 20), with other algorithms where the
specification leaves the choice open: the generator polynomial built from the
field's cyclotomic cosets, parity by polynomial division of integers, the
classical Berlekamp-Massey with inverses over all 16 syndromes, a root search
over every field element, and SHA-256 with its constants derived from the
primes' square and cube roots.

Bit vectors are Python ints, bit i = sequence bit i (c_i, m_b, w_b).
"""
from math import isqrt

N, K, T = 255, 191, 8
FIELD_POLY = 0x11D
SPEC_G = (1 << 64) | 0x6CE707E26B6F9977

ERR_NONE, ERR_HEADER, ERR_DECODE, ERR_CHECK = 0, 1, 2, 3
ERR_RESP_TIMEOUT, ERR_RNG_TIMEOUT, ERR_HEALTH, ERR_ABORTED = 4, 5, 6, 7
ERR_FRAMING = 8
PH_IDLE, PH_HEADER, PH_RNG, PH_ENCODE, PH_RESP, PH_DECODE = 0, 1, 2, 3, 4, 5
PH_HASH_CHECK, PH_CHECK, PH_HASH_KEY = 6, 7, 8
MASK32 = 0xFFFFFFFF


# ---------------------------------------------------------------- GF(2^8)

def gf_mul_slow(a, b):
    """Carry-less product reduced by the field polynomial."""
    prod = 0
    for i in range(8):
        if (b >> i) & 1:
            prod ^= a << i
    for deg in range(14, 7, -1):
        if (prod >> deg) & 1:
            prod ^= FIELD_POLY << (deg - 8)
    return prod


EXP = [1] * 510
for _i in range(1, 510):
    EXP[_i] = gf_mul_slow(EXP[_i - 1], 2)
LOG = {EXP[_i]: _i for _i in range(255)}


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gf_inv(a):
    return EXP[(255 - LOG[a]) % 255]


def alpha(e):
    return EXP[e % 255]


# ------------------------------------------------------------- BCH code

def clmul(a, b):
    out = 0
    while b:
        if b & 1:
            out ^= a
        a <<= 1
        b >>= 1
    return out


def poly_mod(a, m):
    dm = m.bit_length() - 1
    while a and a.bit_length() - 1 >= dm:
        a ^= m << (a.bit_length() - 1 - dm)
    return a


def minimal_poly(j):
    """Minimal polynomial of alpha^j: product over its cyclotomic coset."""
    coset, e = [], j % 255
    while e not in coset:
        coset.append(e)
        e = (2 * e) % 255
    coef = [1]  # coef[k] = coefficient of x^k, GF(2^8) values
    for e in coset:
        root = alpha(e)
        nxt = [0] * (len(coef) + 1)
        for k, c in enumerate(coef):
            nxt[k + 1] ^= c
            nxt[k] ^= gf_mul(c, root)
        coef = nxt
    assert all(c in (0, 1) for c in coef)
    return sum(c << k for k, c in enumerate(coef))


def generator_poly():
    seen, g = set(), 1
    for j in range(1, 2 * T + 1):
        mp = minimal_poly(j)
        if mp not in seen:
            seen.add(mp)
            g = clmul(g, mp)
    return g


G = generator_poly()


def bch_parity(msg):
    """x^64 m(x) mod g(x) for the 191 message bits m_0 .. m_190."""
    return poly_mod((msg & ((1 << K) - 1)) << 64, G)


def bch_encode(msg):
    msg &= (1 << K) - 1
    return (msg << 64) | bch_parity(msg)


def syndromes(rx):
    """S_1 .. S_16 of c'(x) by Horner's rule from the top coefficient."""
    out = []
    for j in range(1, 2 * T + 1):
        x, acc = alpha(j), 0
        for i in range(N - 1, -1, -1):
            acc = gf_mul(acc, x) ^ ((rx >> i) & 1)
        out.append(acc)
    return out


def bm_classical(syn):
    """Massey's algorithm with inverses over S_1 .. S_2t: (Lambda list, L)."""
    c, b = [1] + [0] * (2 * T), [1] + [0] * (2 * T)
    ell, m, bb = 0, 1, 1
    for n in range(2 * T):
        d = syn[n]
        for i in range(1, ell + 1):
            d ^= gf_mul(c[i], syn[n - i])
        if d == 0:
            m += 1
            continue
        coef = gf_mul(d, gf_inv(bb))
        old = list(c)
        for i in range(len(c) - m):
            c[i + m] ^= gf_mul(coef, b[i])
        if 2 * ell <= n:
            ell, b, bb, m = n + 1 - ell, old, d, 1
        else:
            m += 1
    return c, ell


def bm_spec_trace(syn):
    """The inversionless binary form of section 7.2; state after each iteration."""
    lam, bpoly = [1] + [0] * T, [0, 1] + [0] * (T - 1)
    ell, gamma, trace = 0, 1, []

    def s(k):
        return syn[k - 1] if k >= 1 else 0
    for i in range(T):
        delta = 0
        for j in range(T + 1):
            delta ^= gf_mul(lam[j], s(2 * i + 1 - j))
        new = [gf_mul(gamma, lam[j]) ^ gf_mul(delta, bpoly[j]) for j in range(T + 1)]
        update = delta != 0 and ell <= i
        if update:
            bpoly = [0, 0] + lam[:T - 1]
            ell, gamma = 2 * i + 1 - ell, delta
        else:
            bpoly = [0, 0] + bpoly[:T - 1]
        lam = new
        trace.append(dict(delta=delta, update=int(update), len=ell, lam=list(lam)))
    return trace


def bch_decode(rx):
    """(fail, corrected word, corrections) of c'_0 .. c'_254."""
    rx &= (1 << N) - 1
    lam, ell = bm_classical(syndromes(rx))
    if ell > T:
        return True, rx, None
    positions = []
    for p in range(N):
        x, acc = alpha(-p), 0
        for k in range(ell, -1, -1):
            acc = gf_mul(acc, x) ^ lam[k]
        if acc == 0:
            positions.append(p)
    if len(positions) != ell:
        return True, rx, None
    for p in positions:
        rx ^= 1 << p
    return False, rx, ell


# ------------------------------------------------------------ inner code

def rep_group(bits, rep_len):
    ones = bin(bits & ((1 << rep_len) - 1)).count("1")
    return int(2 * ones > rep_len), min(ones, rep_len - ones)


def words_to_int(words):
    return sum((w & MASK32) << (32 * j) for j, w in enumerate(words))


def int_to_words(value, count):
    return [(value >> (32 * j)) & MASK32 for j in range(count)]


def rep_expand(cw, rep_len):
    out = 0
    for b in range(256 * rep_len):
        if (cw >> (b // rep_len)) & 1:
            out |= 1 << b
    return out


def rep_decode(y, rep_len):
    cw, inner = 0, 0
    for g in range(N):
        bit, dis = rep_group(y >> (g * rep_len), rep_len)
        cw |= bit << g
        inner += dis
    return cw, inner


# --------------------------------------------------------------- SHA-256

def _primes(count):
    found, n = [], 2
    while len(found) < count:
        if all(n % p for p in found):
            found.append(n)
        n += 1
    return found


def _icbrt(n):
    x = 1 << ((n.bit_length() + 2) // 3)
    while True:
        y = (2 * x + n // (x * x)) // 3
        if y >= x:
            break
        x = y
    while x * x * x > n:
        x -= 1
    while (x + 1) ** 3 <= n:
        x += 1
    return x


SHA_K = [_icbrt(p << 96) & MASK32 for p in _primes(64)]
SHA_IV = [isqrt(p << 64) & MASK32 for p in _primes(8)]


def _rotr(x, n):
    return ((x >> n) | (x << (32 - n))) & MASK32


def sha256_compress(state, block):
    w = [int.from_bytes(block[4 * t:4 * t + 4], "big") for t in range(16)]
    for t in range(16, 64):
        s0 = _rotr(w[t - 15], 7) ^ _rotr(w[t - 15], 18) ^ (w[t - 15] >> 3)
        s1 = _rotr(w[t - 2], 17) ^ _rotr(w[t - 2], 19) ^ (w[t - 2] >> 10)
        w.append((w[t - 16] + s0 + w[t - 7] + s1) & MASK32)
    a, b, c, d, e, f, g, h = state
    for t in range(64):
        t1 = (h + (_rotr(e, 6) ^ _rotr(e, 11) ^ _rotr(e, 25)) + ((e & f) ^ (~e & g))
              + SHA_K[t] + w[t]) & MASK32
        t2 = ((_rotr(a, 2) ^ _rotr(a, 13) ^ _rotr(a, 22)) + ((a & b) ^ (a & c) ^ (b & c))) & MASK32
        a, b, c, d, e, f, g, h = (t1 + t2) & MASK32, a, b, c, (d + t1) & MASK32, e, f, g
    return [(x + y) & MASK32 for x, y in zip(state, (a, b, c, d, e, f, g, h))]


def sha256(data):
    data = bytes(data)
    padded = data + b"\x80" + b"\x00" * ((55 - len(data)) % 64) + (8 * len(data)).to_bytes(8, "big")
    state = list(SHA_IV)
    for off in range(0, len(padded), 64):
        state = sha256_compress(state, padded[off:off + 64])
    return b"".join(x.to_bytes(4, "big") for x in state)


# ------------------------------------------------------ messages and flows

def resp_words(rep_len):
    return 8 * rep_len


def header(rep_len):
    return 0x4B470100 | rep_len


def midstate(rep_len, w_words):
    """Chaining value after the (rep_len - 1) / 2 whole 64-byte blocks of w."""
    data = w_bytes(w_words)
    state = list(SHA_IV)
    for blk in range((rep_len - 1) // 2):
        state = sha256_compress(state, data[64 * blk:64 * blk + 64])
    return b"".join(x.to_bytes(4, "big") for x in state)


def w_bytes(w_words):
    # byte 4j+k = bits 8k .. 8k+7 of word j
    return b"".join((w & MASK32).to_bytes(4, "little") for w in w_words)


def msg_check(rep_len, w_words):
    return w_bytes(w_words) + bytes([0x01, 0x01, rep_len, 0x00])


def msg_key(key_id, w_words):
    return w_bytes(w_words) + bytes([0x02, (key_id >> 16) & 0xFF, (key_id >> 8) & 0xFF, key_id & 0xFF])


class Keygen:
    """Transaction model of one puf_keygen instance (helper buffer, KEY_ID)."""

    def __init__(self, rep_len):
        assert rep_len % 2 == 1 and 1 <= rep_len <= 15
        self.rep_len = rep_len
        self.helper = [0] * (resp_words(rep_len) + 3)
        self.key_id = 0
        self.key = None
        self.err = 0
        self.cmd = 0
        self.inner = self.outer = 0
        self.end_phase = 0
        self.rng_taken = self.resp_taken = 0
        self.check = None

    def status(self):
        return ((self.key is not None) << 1) | (self.cmd << 2) | (self.err << 4)

    def corrections(self):
        return (self.inner & 0xFFFF) | ((self.outer & 0xF) << 16)

    def run(self, cmd, rng, resp, event=None, lasts=None):
        """event: (code, phase, transfers) or None; lasts: resp_last_i of each
        response word (all 1 when None). Returns the error code."""
        self.lasts = [1] * len(resp) if lasts is None else list(lasts)
        self.cmd, self.err, self.inner, self.outer = cmd, 0, 0, 0
        self.rng_taken = self.resp_taken = 0
        self.key, self.check = None, None
        self.event = event
        flow = self._enroll if cmd == 0 else self._reconstruct
        err, phase = flow(list(rng), list(resp))
        self.err, self.end_phase = err, phase
        if err and cmd == 0:
            self.helper[0] = 0
        return err

    def _hit(self, phase, transfers=None):
        ev = self.event
        if ev is None or ev[0] == 0 or ev[1] != phase:
            return False
        return phase not in (PH_RNG, PH_RESP) or ev[2] == transfers

    def _last_mask(self):
        return MASK32 >> self.rep_len

    def _enroll(self, rng, resp):
        rl, rw = self.rep_len, resp_words(self.rep_len)
        self.helper[0] = 0
        msg = 0
        for j in range(6):
            if self._hit(PH_RNG, j):
                return self.event[0], PH_RNG
            if j >= len(rng):
                return ERR_RNG_TIMEOUT, PH_RNG
            msg |= (rng[j] & MASK32) << (32 * j)
            self.rng_taken += 1
        if self._hit(PH_ENCODE):
            return self.event[0], PH_ENCODE
        cw = bch_encode(msg & ((1 << K) - 1))
        rep = int_to_words(rep_expand(cw, rl), rw)
        w = []
        for j in range(rw):
            if self._hit(PH_RESP, j):
                return self.event[0], PH_RESP
            if j >= len(resp):
                return ERR_RESP_TIMEOUT, PH_RESP
            self.resp_taken += 1
            if j == rw - 1 and not self.lasts[j]:
                return ERR_FRAMING, PH_RESP
            word = resp[j] & (self._last_mask() if j == rw - 1 else MASK32)
            w.append(word)
            self.helper[1 + j] = word ^ rep[j]
        if self._hit(PH_HASH_CHECK):
            return self.event[0], PH_HASH_CHECK
        digest = sha256(msg_check(rl, w))
        self.check = (int.from_bytes(digest[0:4], "big"), int.from_bytes(digest[4:8], "big"))
        self.helper[rw + 1] = self.check[0]
        if self._hit(PH_CHECK):
            return self.event[0], PH_CHECK
        self.helper[rw + 2] = self.check[1]
        if self._hit(PH_HASH_KEY):
            return self.event[0], PH_HASH_KEY
        self.key = sha256(msg_key(self.key_id, w))
        self.helper[0] = header(rl)
        self.cw = cw
        return ERR_NONE, PH_HASH_KEY

    def _reconstruct(self, rng, resp):
        rl, rw = self.rep_len, resp_words(self.rep_len)
        if self._hit(PH_HEADER):
            return self.event[0], PH_HEADER
        if self.helper[0] != header(rl):
            return ERR_HEADER, PH_HEADER
        y = []
        for j in range(rw):
            if self._hit(PH_RESP, j):
                return self.event[0], PH_RESP
            if j >= len(resp):
                return ERR_RESP_TIMEOUT, PH_RESP
            self.resp_taken += 1
            if j == rw - 1 and not self.lasts[j]:
                return ERR_FRAMING, PH_RESP
            y.append((resp[j] ^ self.helper[1 + j]) & MASK32)
        if self._hit(PH_DECODE):
            return self.event[0], PH_DECODE
        received, inner = rep_decode(words_to_int(y), rl)
        fail, cw, corrections = bch_decode(received)
        self.inner = inner
        self.outer = 0xF if fail else corrections
        if fail:
            return ERR_DECODE, PH_DECODE
        rep = int_to_words(rep_expand(cw, rl), rw)
        w = [self.helper[1 + j] ^ rep[j] for j in range(rw)]
        w[-1] &= self._last_mask()
        if self._hit(PH_HASH_CHECK):
            return self.event[0], PH_HASH_CHECK
        digest = sha256(msg_check(rl, w))
        self.check = (int.from_bytes(digest[0:4], "big"), int.from_bytes(digest[4:8], "big"))
        if self._hit(PH_CHECK):
            return self.event[0], PH_CHECK
        if self.check != (self.helper[rw + 1], self.helper[rw + 2]):
            return ERR_CHECK, PH_CHECK
        if self._hit(PH_HASH_KEY):
            return self.event[0], PH_HASH_KEY
        self.key = sha256(msg_key(self.key_id, w))
        self.cw = cw
        return ERR_NONE, PH_HASH_KEY
