"""Reference model of puf_auth (authentication specification), both roles.

HMAC-SHA-256 from Python's hmac and hashlib modules (FIPS 198-1); a plain
SHA-256 compression function written to FIPS 180-4 gives the HMAC engine's
midstates and inner digest. Message layouts, MAC inputs, codes, the HEAD's
decision table, the ARM's steps and the lockout arithmetic follow the
specification's sections 4 to 10.
"""
import hashlib
import hmac
import struct

# Section 4: type and domain bytes.
T_CHAL, T_RESP, T_CONF, T_RESULT = 0x11, 0x12, 0x13, 0x14
T_PROV_REQ, T_PROV_KEY = 0x21, 0x22
D1, D2, D3 = 0xD1, 0xD2, 0xD3

# Section 5: the one length of each type.
LENGTHS = {T_CHAL: 17, T_RESP: 57, T_CONF: 33, T_RESULT: 2,
           T_PROV_REQ: 1, T_PROV_KEY: 41}

# Section 9.1: codes and whether each counts towards the lockout.
OK, MAC, FORMAT, LINK, TIMEOUT_MSG, TIMEOUT_RNG, TIMEOUT_KEY = range(7)
NOKEY, LOCKED, ALARM, SELFTEST, PROV_DENIED, REFUSED, ABORT = range(7, 14)
COUNTS = {MAC, FORMAT, LINK, TIMEOUT_MSG, TIMEOUT_RNG, TIMEOUT_KEY,
          PROV_DENIED, REFUSED}

# Section 9.2: reset values of LOCK_CFG; one tick is 1,024 cycles.
FAIL_LIMIT_RESET, LOCK_SHIFT_MAX_RESET, LOCK_BASE_RESET = 3, 6, 0x0100
TICK_CYCLES = 1024


# ---------------------------------------------------------------- SHA-256
_K = [
    0x428a2f98, 0x71374491, 0xb5c0fbcf, 0xe9b5dba5, 0x3956c25b, 0x59f111f1,
    0x923f82a4, 0xab1c5ed5, 0xd807aa98, 0x12835b01, 0x243185be, 0x550c7dc3,
    0x72be5d74, 0x80deb1fe, 0x9bdc06a7, 0xc19bf174, 0xe49b69c1, 0xefbe4786,
    0x0fc19dc6, 0x240ca1cc, 0x2de92c6f, 0x4a7484aa, 0x5cb0a9dc, 0x76f988da,
    0x983e5152, 0xa831c66d, 0xb00327c8, 0xbf597fc7, 0xc6e00bf3, 0xd5a79147,
    0x06ca6351, 0x14292967, 0x27b70a85, 0x2e1b2138, 0x4d2c6dfc, 0x53380d13,
    0x650a7354, 0x766a0abb, 0x81c2c92e, 0x92722c85, 0xa2bfe8a1, 0xa81a664b,
    0xc24b8b70, 0xc76c51a3, 0xd192e819, 0xd6990624, 0xf40e3585, 0x106aa070,
    0x19a4c116, 0x1e376c08, 0x2748774c, 0x34b0bcb5, 0x391c0cb3, 0x4ed8aa4a,
    0x5b9cca4f, 0x682e6ff3, 0x748f82ee, 0x78a5636f, 0x84c87814, 0x8cc70208,
    0x90befffa, 0xa4506ceb, 0xbef9a3f7, 0xc67178f2]
SHA256_IV = [0x6a09e667, 0xbb67ae85, 0x3c6ef372, 0xa54ff53a,
             0x510e527f, 0x9b05688c, 0x1f83d9ab, 0x5be0cd19]
_M32 = 0xFFFFFFFF


def _ror(x, n):
    return ((x >> n) | (x << (32 - n))) & _M32


def sha256_compress(state, block):
    """FIPS 180-4 section 6.2.2 on one 64-byte block; state is 8 words."""
    assert len(block) == 64 and len(state) == 8
    w = list(struct.unpack(">16I", block))
    for t in range(16, 64):
        s0 = _ror(w[t - 15], 7) ^ _ror(w[t - 15], 18) ^ (w[t - 15] >> 3)
        s1 = _ror(w[t - 2], 17) ^ _ror(w[t - 2], 19) ^ (w[t - 2] >> 10)
        w.append((w[t - 16] + s0 + w[t - 7] + s1) & _M32)
    a, b, c, d, e, f, g, h = state
    for t in range(64):
        t1 = (h + (_ror(e, 6) ^ _ror(e, 11) ^ _ror(e, 25))
              + ((e & f) ^ (~e & g)) + _K[t] + w[t]) & _M32
        t2 = ((_ror(a, 2) ^ _ror(a, 13) ^ _ror(a, 22))
              + ((a & b) ^ (a & c) ^ (b & c))) & _M32
        a, b, c, d, e, f, g, h = (t1 + t2) & _M32, a, b, c, (d + t1) & _M32, e, f, g
    return [(x + y) & _M32 for x, y in zip(state, [a, b, c, d, e, f, g, h])]


def words_to_bytes(words):
    return struct.pack(">8I", *words)


# ---------------------------------------------------------------- HMAC
def hmac_sha256(key, msg):
    return hmac.new(key, msg, hashlib.sha256).digest()


def midstates(key):
    """Section 6.2: MID_I and MID_O (8 words each, H0 first) of a 32-byte K."""
    assert len(key) == 32
    block = key + bytes(32)
    mid_i = sha256_compress(SHA256_IV, bytes(b ^ 0x36 for b in block))
    mid_o = sha256_compress(SHA256_IV, bytes(b ^ 0x5C for b in block))
    return mid_i, mid_o


def inner_block(msg):
    """Section 6.2 step 1: the 41-byte message padded as the second block."""
    assert len(msg) == 41
    return msg + b"\x80" + bytes(14) + struct.pack(">Q", (64 + 41) * 8)


def outer_block(inner):
    assert len(inner) == 32
    return inner + b"\x80" + bytes(23) + struct.pack(">Q", (64 + 32) * 8)


def engine_mac(key, msg):
    """The two-block MAC of section 6.2 from the midstates: (inner, mac)."""
    mid_i, mid_o = midstates(key)
    inner = words_to_bytes(sha256_compress(mid_i, inner_block(msg)))
    mac = words_to_bytes(sha256_compress(mid_o, outer_block(inner)))
    return inner, mac


# ---------------------------------------------------------------- MACs
def mac_input(domain, field1, field2, id_h):
    assert len(field1) == 16 and len(field2) == 16 and len(id_h) == 8
    return bytes([domain]) + field1 + field2 + id_h


def t_h(key, r_a, r_h, id_h):
    return hmac_sha256(key, mac_input(D1, r_a, r_h, id_h))


def t_a(key, r_a, r_h, id_h):
    return hmac_sha256(key, mac_input(D2, r_h, r_a, id_h))


def session_key(key, r_a, r_h, id_h):
    return hmac_sha256(key, mac_input(D3, r_a, r_h, id_h))


# ---------------------------------------------------------------- messages
def m1(r_a):
    return bytes([T_CHAL]) + r_a


def m2(id_h, r_h, tag):
    return bytes([T_RESP]) + id_h + r_h + tag


def m3(tag):
    return bytes([T_CONF]) + tag


def m4(code):
    return bytes([T_RESULT, code & 0x0F])


def p1():
    return bytes([T_PROV_REQ])


def p2(id_h, key):
    return bytes([T_PROV_KEY]) + id_h + key


def well_formed(msg, want_type):
    return len(msg) >= 1 and msg[0] == want_type and len(msg) == LENGTHS[want_type]


def nonce_from_words(words):
    """Section 4: four rng words, the first gives bits 127:96."""
    assert len(words) == 4
    return struct.pack(">4I", *words)


def result_code(msg):
    """Section 5: a RESULT code byte above 15 is REFUSED with its bits 3:0."""
    return msg[1] & 0x0F


# ---------------------------------------------------------------- lockout
def lock_ticks(n, fail_limit, lock_base, lock_shift_max):
    """Section 9.2: lockout length in ticks after the n-th consecutive
    counting failure, 0 when n is below FAIL_LIMIT."""
    if n < fail_limit:
        return 0
    return lock_base << min(n - fail_limit, lock_shift_max)


class Lock:
    """CONSEC, LOCK_LEFT and the lockout counters of section 9.2."""

    def __init__(self, fail_limit=FAIL_LIMIT_RESET, lock_base=LOCK_BASE_RESET,
                 lock_shift_max=LOCK_SHIFT_MAX_RESET):
        self.fail_limit, self.lock_base, self.lock_shift_max = (
            fail_limit, lock_base, lock_shift_max)
        self.consec = 0
        self.lock_left = 0
        self.lock_count = 0

    def end(self, code, session=True):
        """Section 7.5 for the lockout part; True when a lockout starts."""
        if code == OK:
            if session:
                self.consec = 0
            return False
        if code not in COUNTS:
            return False
        self.consec = min(self.consec + 1, 255)
        ticks = lock_ticks(self.consec, self.fail_limit, self.lock_base,
                           self.lock_shift_max)
        if ticks:
            self.lock_left = ticks & _M32
            self.lock_count = min(self.lock_count + 1, _M32)
            return True
        return False

    def tick(self):
        if self.lock_left:
            self.lock_left -= 1

    @property
    def locked(self):
        return self.lock_left != 0


# ---------------------------------------------------------------- HEAD
class Head:
    """HEAD (ROLE 0) at message level: section 7.2 decision table and session."""

    def __init__(self, id_h, **lock_cfg):
        self.id_h = id_h
        self.key = None
        self.lock = Lock(**lock_cfg)
        self.ok_count = self.fail_count = self.prov_count = 0
        self.sk = None
        self.code = None
        self.pending = None  # (r_a, r_h) of a session waiting for M3

    def load_key(self, key):
        self.key = key

    def _end(self, code, provisioning=False):
        self.code = code
        if code == OK:
            if provisioning:
                self.prov_count += 1
            else:
                self.ok_count += 1
        else:
            self.fail_count += 1
        if self.lock.end(code, session=not provisioning):
            self.key = None
            self.sk = None
        self.pending = None

    def zeroize_alarm(self):
        """Section 10: alarm_i or selftest_fail_i high."""
        self.key = None
        self.sk = None

    def request(self, msg, rng_words=None, alarm=False, selftest=False,
                provision_en=False):
        """A message received in IDLE: the answer sent, or None."""
        good = (well_formed(msg, T_CHAL) or well_formed(msg, T_PROV_REQ))
        if good and alarm:
            self.zeroize_alarm()
            self._end(ALARM)
            return m4(ALARM)
        if good and selftest:
            self.zeroize_alarm()
            self._end(SELFTEST)
            return m4(SELFTEST)
        if good and self.lock.locked:
            self._end(LOCKED)
            return m4(LOCKED)
        if good and msg[0] == T_PROV_REQ and not provision_en:
            self._end(PROV_DENIED)
            return m4(PROV_DENIED)
        if good and self.key is None:
            self._end(NOKEY)
            return m4(NOKEY)
        if good and msg[0] == T_PROV_REQ:
            self._end(OK, provisioning=True)
            return p2(self.id_h, self.key)
        if good:
            self.sk = None
            r_a = msg[1:17]
            r_h = nonce_from_words(rng_words)
            self.pending = (r_a, r_h)
            return m2(self.id_h, r_h, t_h(self.key, r_a, r_h, self.id_h))
        self._end(FORMAT)
        return m4(FORMAT)

    def confirm(self, msg):
        """M3 (or anything else) in the session's RX step: the answer."""
        r_a, r_h = self.pending
        if not well_formed(msg, T_CONF):
            self._end(FORMAT)
            return m4(FORMAT)
        want = t_a(self.key, r_a, r_h, self.id_h)
        if not hmac.compare_digest(want, msg[1:33]):
            self._end(MAC)
            return m4(MAC)
        self.sk = session_key(self.key, r_a, r_h, self.id_h)
        self._end(OK)
        return m4(OK)


# ---------------------------------------------------------------- ARM
class Arm:
    """ARM (ROLE 1) at message level: section 7.3."""

    def __init__(self, **lock_cfg):
        self.lock = Lock(**lock_cfg)
        self.sk = None
        self.code = None
        self.remote = 0
        self.id_h = None
        self.r_a = None
        self.prov_k = None

    def start(self, rng_words):
        self.sk = None
        self.r_a = nonce_from_words(rng_words)
        return m1(self.r_a)

    def response(self, msg, key_lookup):
        """M2 received: M3 to send, or None with the session ended."""
        if well_formed(msg, T_RESULT):
            self.remote = result_code(msg)
            return self._end(REFUSED)
        if not well_formed(msg, T_RESP):
            return self._end(FORMAT)
        self.id_h, r_h, tag = msg[1:9], msg[9:25], msg[25:57]
        key = key_lookup(self.id_h)
        if key is None:
            return self._end(ABORT)
        if not hmac.compare_digest(t_h(key, self.r_a, r_h, self.id_h), tag):
            return self._end(MAC)
        self._key, self._r_h = key, r_h
        return m3(t_a(key, self.r_a, r_h, self.id_h))

    def result(self, msg):
        if not well_formed(msg, T_RESULT):
            return self._end(FORMAT)
        if result_code(msg) != 0:
            self.remote = result_code(msg)
            return self._end(REFUSED)
        self.sk = session_key(self._key, self.r_a, self._r_h, self.id_h)
        return self._end(OK)

    def provision(self, msg):
        if well_formed(msg, T_PROV_KEY):
            self.id_h, self.prov_k = msg[1:9], msg[9:41]
            return self._end(OK, provisioning=True)
        if well_formed(msg, T_RESULT):
            self.remote = result_code(msg)
            return self._end(REFUSED)
        return self._end(FORMAT)

    def _end(self, code, provisioning=False):
        self.code = code
        self.lock.end(code, session=not provisioning)
        return None
