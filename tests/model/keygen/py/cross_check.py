#!/usr/bin/env python3
"""Cross-check of the puf_keygen C model (through its DPI layer, built as a
shared library) against the Python rewrite kg_ref.py, galois and hashlib.

galois: the field polynomial is primitive and is galois' GF(2^8) polynomial,
the minimal polynomials and the generator of BCH(255, 191) equal the
specification's; random messages encode and random words decode alike.
hashlib: SHA-256 of random byte strings and of every KDF message (the check
value and key, which the C model computes from the midstate of the shared w
blocks, against SHA-256 of the whole messages). Then a few hundred random
commands (every REP_LEN, flipped response bits, changed helper words, short
streams, resp_last_i toggling and missing on the last word, alarms and
aborts) compared field by field.
"""
import ctypes
import os
import hashlib
import pathlib
import random
import subprocess
import sys
import time

import galois
import numpy as np

import kg_ref

ROOT = pathlib.Path(__file__).resolve().parents[4]
# The model Makefile's build folder (its BUILD variable) may be moved.
BUILD = pathlib.Path(os.environ.get("KG_MODEL_BUILD", ROOT / "build" / "keygen_model")).resolve()
LIB = BUILD / "libkg_model.so"
SPEC_MIN_POLYS = [0x11D, 0x177, 0x1F3, 0x169, 0x1BD, 0x1E7, 0x12B, 0x1D7]

U32 = ctypes.c_uint32
INT = ctypes.c_int
VP = ctypes.c_void_p


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, cond, what):
        if cond:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 40:
                print(f"  check failed: {what}")


def load_lib():
    subprocess.check_call(["make", "-s", "-C", str(ROOT / "tests/model/keygen"), "lib",
                           f"BUILD={BUILD}"])
    c = ctypes.CDLL(str(LIB))
    c.kg_dpi_new.restype = VP
    c.kg_dpi_new.argtypes = [INT]
    for name in ("kg_dpi_free", "kg_dpi_key_clear"):
        getattr(c, name).argtypes = [VP]
    for name in ("kg_dpi_set_key_id", "kg_dpi_push_rng", "kg_dpi_push_resp"):
        getattr(c, name).argtypes = [VP, INT]
    c.kg_dpi_write_helper.argtypes = [VP, INT, INT]
    c.kg_dpi_push_resp_last.argtypes = [VP, INT, INT]
    c.kg_dpi_midstate.argtypes = [VP, ctypes.POINTER(U32)]
    c.kg_dpi_set_event.argtypes = [VP, INT, INT, INT]
    for name in ("kg_dpi_run", "kg_dpi_read_helper", "kg_dpi_check_word", "kg_dpi_w_word"):
        getattr(c, name).argtypes = [VP, INT]
        getattr(c, name).restype = INT
    c.kg_dpi_msg_word.argtypes = [VP, INT, INT]
    c.kg_dpi_msg_word.restype = INT
    for name in ("kg_dpi_err", "kg_dpi_end_phase", "kg_dpi_status", "kg_dpi_corrections",
                 "kg_dpi_inner", "kg_dpi_outer", "kg_dpi_irq_done", "kg_dpi_irq_error",
                 "kg_dpi_rng_taken", "kg_dpi_resp_taken", "kg_dpi_key_valid",
                 "kg_dpi_check_valid"):
        getattr(c, name).argtypes = [VP]
        getattr(c, name).restype = INT
    for name in ("kg_dpi_key", "kg_dpi_codeword", "kg_dpi_received"):
        getattr(c, name).argtypes = [VP, ctypes.POINTER(U32)]
    c.kg_dpi_sha256_clear.argtypes = []
    c.kg_dpi_sha256_byte.argtypes = [INT]
    c.kg_dpi_sha256_digest.argtypes = [ctypes.POINTER(U32)]
    c.kg_dpi_sha256_block.argtypes = [ctypes.POINTER(U32)] * 3
    c.kg_dpi_bch_encode.argtypes = [ctypes.POINTER(U32)] * 2
    c.kg_dpi_bch_syndromes.argtypes = [ctypes.POINTER(U32)] * 2
    c.kg_dpi_bch_bm.argtypes = [ctypes.POINTER(U32), INT, ctypes.POINTER(U32)] + \
        [ctypes.POINTER(INT)] * 3
    c.kg_dpi_bch_decode.argtypes = [ctypes.POINTER(U32), ctypes.POINTER(U32),
                                    ctypes.POINTER(INT), ctypes.POINTER(INT)]
    c.kg_dpi_bch_decode.restype = INT
    c.kg_dpi_rep_decode.argtypes = [INT, INT, ctypes.POINTER(INT)]
    c.kg_dpi_rep_decode.restype = INT
    return c


def s32(x):
    x &= 0xFFFFFFFF
    return x - (1 << 32) if x & (1 << 31) else x


def vec_in(value, nbits):
    words = (U32 * ((nbits + 31) // 32))()
    for j in range(len(words)):
        words[j] = (value >> (32 * j)) & 0xFFFFFFFF
    return words


def vec_out(nbits):
    return (U32 * ((nbits + 31) // 32))()


def vec_val(words):
    return sum(int(w) << (32 * j) for j, w in enumerate(words))


# ------------------------------------------------------------ galois checks

def check_galois(ck):
    field_poly = galois.Poly.Int(kg_ref.FIELD_POLY)
    ck.check(field_poly.is_primitive(), "x^8+x^4+x^3+x^2+1 is primitive")
    gf = galois.GF(2 ** 8)
    # galois' pure-Python mode: its JIT compilation alone would take most of
    # the minute this check may use.
    gf.compile("python-calculate")
    ck.check(int(gf.irreducible_poly) == kg_ref.FIELD_POLY, "galois GF(2^8) polynomial is 0x11D")
    ck.check(int(gf.primitive_element) == 2, "galois primitive element is alpha = 0x02")
    for idx, j in enumerate(range(1, 16, 2)):
        mp = int((gf.primitive_element ** j).minimal_poly())
        ck.check(mp == SPEC_MIN_POLYS[idx], f"minimal polynomial m{j}: {mp:X}")
        ck.check(kg_ref.minimal_poly(j) == SPEC_MIN_POLYS[idx], f"kg_ref m{j}")
    bch = galois.BCH(255, 191, extension_field=gf)
    ck.check(bch.t == 8 and bch.d == 17, f"galois BCH(255,191) t = {bch.t}")
    ck.check(int(bch.generator_poly) == kg_ref.SPEC_G, "galois generator equals the specification's g(x)")
    ck.check(kg_ref.G == kg_ref.SPEC_G, "kg_ref generator equals the specification's g(x)")
    return bch


def to_galois(word, nbits):
    """Coefficient c_(nbits-1) first, as galois orders polynomials."""
    return [(word >> i) & 1 for i in range(nbits - 1, -1, -1)]


def from_galois(arr):
    nbits = len(arr)
    return sum(int(b) << (nbits - 1 - i) for i, b in enumerate(arr))


# ------------------------------------------------------------- unit checks

def check_sha(ck, c, rnd):
    for trial in range(120):
        length = rnd.choice([0, 1, 3, 55, 56, 63, 64, 65, 119, 120, 128, 200, 484]) \
            if trial < 40 else rnd.randrange(0, 600)
        data = bytes(rnd.randrange(256) for _ in range(length))
        c.kg_dpi_sha256_clear()
        for b in data:
            c.kg_dpi_sha256_byte(b)
        out = vec_out(256)
        c.kg_dpi_sha256_digest(out)
        c_digest = vec_val(out).to_bytes(32, "big")
        ref = hashlib.sha256(data).digest()
        ck.check(c_digest == ref, f"C sha256 of {length} bytes")
        ck.check(kg_ref.sha256(data) == ref, f"kg_ref sha256 of {length} bytes")
    for trial in range(20):
        state = [rnd.getrandbits(32) for _ in range(8)]
        block = bytes(rnd.randrange(256) for _ in range(64))
        st_in = vec_in(sum(x << (32 * (7 - i)) for i, x in enumerate(state)), 256)
        blk = vec_in(int.from_bytes(block, "big"), 512)
        out = vec_out(256)
        c.kg_dpi_sha256_block(st_in, blk, out)
        val = vec_val(out)
        c_state = [(val >> (32 * (7 - i))) & 0xFFFFFFFF for i in range(8)]
        ck.check(c_state == kg_ref.sha256_compress(state, block), "sha256 block compression")


def check_bch(ck, c, rnd, bch):
    msgs = [rnd.getrandbits(191) for _ in range(120)] + [1, 1 << 190, (1 << 191) - 1, 0]
    g_cw = bch.encode(galois.GF2(np.array([to_galois(m, 191) for m in msgs], dtype=np.uint8)))
    for m, gcw in zip(msgs, g_cw):
        out = vec_out(64)
        c.kg_dpi_bch_encode(vec_in(m, 191), out)
        parity = vec_val(out)
        ck.check(parity == kg_ref.bch_parity(m), f"parity of {m:x}")
        ck.check(from_galois(gcw) == (m << 64) | parity, "galois systematic codeword")
    # decode: 0 .. 2t+4 errors
    cases = []
    for trial in range(240):
        m = rnd.getrandbits(191)
        cw = kg_ref.bch_encode(m)
        nerr = trial % 20
        rx = cw
        for p in rnd.sample(range(255), nerr):
            rx ^= 1 << p
        cases.append((cw, rx, nerr))
    # galois decodes every third case (four of each error count)
    g_dec, g_n = bch.decode(galois.GF2(np.array([to_galois(rx, 255) for _, rx, _ in cases[::3]],
                                                 dtype=np.uint8)), output="codeword", errors=True)
    stats = dict(within=0, fail=0, other=0)
    for index, (cw, rx, nerr) in enumerate(cases):
        gword, gn = (g_dec[index // 3], g_n[index // 3]) if index % 3 == 0 else (None, None)
        out = vec_out(255)
        roots, ell = INT(), INT()
        fail = c.kg_dpi_bch_decode(vec_in(rx, 255), out, ctypes.byref(roots), ctypes.byref(ell))
        c_word = vec_val(out)
        r_fail, r_word, r_n = kg_ref.bch_decode(rx)
        ck.check(bool(fail) == r_fail, f"{nerr} errors: C fail {fail}, kg_ref fail {r_fail}")
        if gn is not None:
            ck.check(bool(fail) == (int(gn) < 0), f"{nerr} errors: C fail {fail}, galois {int(gn)}")
        if not fail:
            ck.check(c_word == r_word and roots.value == r_n, f"{nerr} errors: corrected word")
            if gn is not None:
                ck.check(c_word == from_galois(gword) and roots.value == int(gn),
                         f"{nerr} errors: galois corrected word")
        if nerr <= kg_ref.T:
            ck.check(not fail and c_word == cw and roots.value == nerr, f"{nerr} errors decoded")
            stats["within"] += 1
        elif fail:
            stats["fail"] += 1
        else:
            stats["other"] += 1
            ck.check(c_word != cw, "beyond t: success means another codeword")
        # syndromes and the section 7.2 trace, also on failure
        syn_out = vec_out(128)
        c.kg_dpi_bch_syndromes(vec_in(rx, 255), syn_out)
        syn_val = vec_val(syn_out)
        syn = kg_ref.syndromes(rx)
        ck.check([(syn_val >> (8 * j)) & 0xFF for j in range(16)] == syn, "syndromes")
        trace = kg_ref.bm_spec_trace(syn)
        for it in (0, 3, 7):
            lam_out = vec_out(72)
            ln, de, up = INT(), INT(), INT()
            c.kg_dpi_bch_bm(vec_in(syn_val, 128), it, lam_out, ctypes.byref(ln), ctypes.byref(de),
                            ctypes.byref(up))
            lv = vec_val(lam_out)
            ck.check([(lv >> (8 * j)) & 0xFF for j in range(9)] == trace[it]["lam"] and
                     ln.value == trace[it]["len"] and de.value == trace[it]["delta"] and
                     up.value == trace[it]["update"], f"BM iteration {it}")
        ck.check(ell.value == trace[-1]["len"], "decoder L")
        # the Chien search flips the roots of the section 7.2 Lambda, failure or not
        lam = trace[-1]["lam"]
        flips = 0
        for p in range(255):
            x, acc = kg_ref.alpha(-p), 0
            for k in range(8, -1, -1):
                acc = kg_ref.gf_mul(acc, x) ^ lam[k]
            if acc == 0:
                flips |= 1 << p
        ck.check(c_word == rx ^ flips and roots.value == bin(flips).count("1"), "Chien flips")
    print(f"  decode beyond t: {stats['fail']} failures, {stats['other']} other codewords")


def check_rep(ck, c, rnd):
    for trial in range(200):
        rep_len = rnd.randrange(1, 16, 2)
        bits = rnd.getrandbits(rep_len)
        dis = INT()
        maj = c.kg_dpi_rep_decode(bits, rep_len, ctypes.byref(dis))
        ck.check((maj, dis.value) == kg_ref.rep_group(bits, rep_len), f"rep group {bits:x}/{rep_len}")


# ------------------------------------------------------------ command flows

def run_c(c, handle, cmd, rng, resp, event, lasts=None):
    for w in rng:
        c.kg_dpi_push_rng(handle, s32(w))
    for j, w in enumerate(resp):
        if lasts is None:
            c.kg_dpi_push_resp(handle, s32(w))
        else:
            c.kg_dpi_push_resp_last(handle, s32(w), lasts[j])
    if event is not None:
        c.kg_dpi_set_event(handle, *event)
    c.kg_dpi_run(handle, cmd)


def compare(ck, c, handle, ref, tag):
    hw = len(ref.helper)
    c_helper = [c.kg_dpi_read_helper(handle, i) & 0xFFFFFFFF for i in range(hw)]
    ck.check(c_helper == ref.helper, f"{tag}: helper words")
    ck.check(c.kg_dpi_err(handle) == ref.err, f"{tag}: err C {c.kg_dpi_err(handle)} ref {ref.err}")
    ck.check(c.kg_dpi_end_phase(handle) == ref.end_phase, f"{tag}: end phase")
    ck.check(c.kg_dpi_status(handle) == ref.status(), f"{tag}: STATUS")
    ck.check(c.kg_dpi_corrections(handle) == ref.corrections(),
             f"{tag}: CORRECTIONS C {c.kg_dpi_corrections(handle):X} ref {ref.corrections():X}")
    ck.check((c.kg_dpi_irq_done(handle), c.kg_dpi_irq_error(handle)) == (int(ref.err == 0), int(ref.err != 0)),
             f"{tag}: interrupt causes")
    ck.check((c.kg_dpi_rng_taken(handle), c.kg_dpi_resp_taken(handle)) ==
             (ref.rng_taken, ref.resp_taken), f"{tag}: words taken")
    out = vec_out(256)
    c.kg_dpi_key(handle, out)
    c_key = vec_val(out).to_bytes(32, "big")
    ck.check(c.kg_dpi_key_valid(handle) == int(ref.key is not None), f"{tag}: key valid")
    ck.check(c_key == (ref.key if ref.key is not None else bytes(32)), f"{tag}: key")
    ref_check = ref.check if ref.check is not None else (0, 0)
    ck.check(c.kg_dpi_check_valid(handle) == int(ref.check is not None) and
             tuple(c.kg_dpi_check_word(handle, i) & 0xFFFFFFFF for i in range(2)) == ref_check,
             f"{tag}: check value")


def check_flows(ck, c, rnd):
    counts = {}
    hashed = 0
    for trial in range(260):
        rep_len = rnd.choice([1, 3, 5, 5, 5, 7, 9, 15]) if trial >= 16 else 2 * (trial % 8) + 1
        rw = kg_ref.resp_words(rep_len)
        handle = c.kg_dpi_new(rep_len)
        ref = kg_ref.Keygen(rep_len)
        key_id = rnd.getrandbits(24)
        c.kg_dpi_set_key_id(handle, key_id)
        ref.key_id = key_id
        rng = [rnd.getrandbits(32) for _ in range(6)]
        resp = [rnd.getrandbits(32) for _ in range(rw)]
        kind = rnd.choice(["plain", "plain", "flips", "flips", "many", "helper", "check",
                           "header", "short", "event", "enroll_event", "rng_short",
                           "framing", "enroll_framing", "lasts"])
        enroll_rng, enroll_resp, enroll_event = rng, resp, None
        # resp_last_i per word: the last word carries it unless a FRAMING
        # case clears it; earlier words toggle at random
        lasts = [rnd.getrandbits(1) for _ in range(rw - 1)] + [1]
        enroll_lasts = list(lasts) if kind in ("lasts", "framing") else None
        if kind == "enroll_framing":
            enroll_lasts = lasts[:-1] + [0]
            if rnd.random() < 0.3:
                # an alarm or abort as the unflagged word transfers wins
                enroll_event = (rnd.choice([6, 7]), 4, rw - 1)
        if kind == "rng_short":
            enroll_rng = rng[:rnd.randrange(6)]
        if kind == "enroll_event":
            phase = rnd.choice([2, 3, 4, 6, 7, 8])
            enroll_event = (rnd.choice([6, 7]), phase, rnd.randrange(6 if phase == 2 else rw))
        if kind == "short" and rnd.random() < 0.3:
            enroll_resp = resp[:rnd.randrange(rw)]
        run_c(c, handle, 0, enroll_rng, enroll_resp, enroll_event, enroll_lasts)
        ref.run(0, enroll_rng, enroll_resp, enroll_event, enroll_lasts)
        compare(ck, c, handle, ref, f"trial {trial} rep {rep_len} {kind} enroll")
        counts[("enroll", ref.err)] = counts.get(("enroll", ref.err), 0) + 1
        if ref.err == 0:
            hashed += 1
            ck.check(ref.key == hashlib.sha256(kg_ref.msg_key(key_id, [c.kg_dpi_w_word(handle, j) & 0xFFFFFFFF
                                                                       for j in range(rw)])).digest(),
                     f"trial {trial}: key against hashlib")
            words = [c.kg_dpi_msg_word(handle, 0, q) & 0xFFFFFFFF for q in range(16 * ((rep_len + 1) // 2))]
            msg = b"".join(x.to_bytes(4, "big") for x in words)
            ck.check(msg[:4 + 4 * rw] == kg_ref.msg_check(rep_len, ref_w(ref, resp)),
                     f"trial {trial}: M_C words")
            ck.check(ref.check == tuple(int.from_bytes(hashlib.sha256(
                kg_ref.msg_check(rep_len, ref_w(ref, resp))).digest()[4 * i:4 * i + 4], "big")
                for i in range(2)), f"trial {trial}: check value against hashlib")
            out = vec_out(256)
            c.kg_dpi_midstate(handle, out)
            ck.check(vec_val(out).to_bytes(32, "big") == kg_ref.midstate(rep_len, ref_w(ref, resp)),
                     f"trial {trial}: midstate")
        # reconstruction input
        resp2 = list(resp)
        nflip = {"flips": rnd.randrange(1, 40), "many": rnd.randrange(200, 1200)}.get(kind, 0)
        for _ in range(nflip):
            b = rnd.randrange(32 * rw)
            resp2[b // 32] ^= 1 << (b % 32)
        event = None
        if kind == "helper":
            i = rnd.randrange(1, rw + 1)
            val = rnd.getrandbits(32)
            c.kg_dpi_write_helper(handle, i, s32(val))
            ref.helper[i] = val
        if kind == "check":
            i = rw + 1 + rnd.randrange(2)
            val = ref.helper[i] ^ (1 << rnd.randrange(32))
            c.kg_dpi_write_helper(handle, i, s32(val))
            ref.helper[i] = val
        if kind == "header":
            val = ref.helper[0] ^ (1 << rnd.randrange(32))
            c.kg_dpi_write_helper(handle, 0, s32(val))
            ref.helper[0] = val
        if kind == "short":
            resp2 = resp2[:rnd.randrange(rw)]
        if kind == "event":
            phase = rnd.choice([1, 4, 5, 6, 7, 8])
            event = (rnd.choice([6, 7]), phase, rnd.randrange(rw))
        recon_lasts = list(lasts) if kind in ("lasts", "enroll_framing") else None
        if kind == "framing":
            recon_lasts = lasts[:-1] + [0]
            if rnd.random() < 0.3:
                event = (rnd.choice([6, 7]), 4, rw - 1)
        run_c(c, handle, 1, [], resp2, event, recon_lasts)
        ref.run(1, [], resp2, event, recon_lasts)
        compare(ck, c, handle, ref, f"trial {trial} rep {rep_len} {kind} reconstruct")
        counts[("reconstruct", ref.err)] = counts.get(("reconstruct", ref.err), 0) + 1
        c.kg_dpi_free(handle)
    names = ["NONE", "HEADER", "DECODE", "CHECK", "RESP_TIMEOUT", "RNG_TIMEOUT", "HEALTH", "ABORTED",
             "FRAMING"]
    for cmd in ("enroll", "reconstruct"):
        print(f"  {cmd}: " + ", ".join(f"{names[e]} {n}" for (k, e), n in sorted(counts.items()) if k == cmd))
    for cmd, needed in (("enroll", (0, 4, 5, 6, 7, 8)), ("reconstruct", (0, 1, 2, 3, 4, 6, 7, 8))):
        for e in needed:
            ck.check(counts.get((cmd, e), 0) > 0, f"{cmd} outcome {names[e]} reached")


def ref_w(ref, resp):
    rw = kg_ref.resp_words(ref.rep_len)
    w = list(resp[:rw])
    w[-1] &= 0xFFFFFFFF >> ref.rep_len
    return w


def main():
    start = time.time()
    ck = Checker()
    rnd = random.Random(0x4B470105)
    c = load_lib()
    print("galois")
    bch = check_galois(ck)
    print(f"  {time.time() - start:.1f} s")
    print("sha256 against hashlib")
    check_sha(ck, c, rnd)
    print(f"  {time.time() - start:.1f} s")
    print("bch against galois")
    check_bch(ck, c, rnd, bch)
    print(f"  {time.time() - start:.1f} s")
    print("repetition groups")
    check_rep(ck, c, rnd)
    print(f"  {time.time() - start:.1f} s")
    print("command flows")
    check_flows(ck, c, rnd)
    print(f"  {time.time() - start:.1f} s")
    print(f"{ck.passed} passed, {ck.failed} failed")
    return 1 if ck.failed else 0


if __name__ == "__main__":
    sys.exit(main())
