#!/usr/bin/env python3
"""Self-test of the puf_auth reference model (auth_model.py) and of its C
reference (auth_ref.c, the benches' DPI model).

1. HMAC-SHA-256 test cases of RFC 4231, Section 4 (typed in), against
   Python's hmac module, the model's two-block engine path where the key and
   message fit it, and the C reference.
2. The authentication specification's worked example (section 6.4): T_H,
   T_A, SK, midstates, inner digest and the four messages.
3. Protocol model: a session through both roles, refusals, lockout arithmetic.
4. The C reference against hmac on random keys and messages.

Usage: test_auth_model.py [build folder for the C library, build/model/auth
by default]. Prints one line
per check and the closing line 'N passed, N failed'; exits 1 on any failure.
"""
import ctypes
import hashlib
import hmac
import os
import pathlib
import random
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import auth_model as am  # noqa: E402

passed = 0
failed = 0


def check(ok, what):
    global passed, failed
    if ok:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {what}")


h = bytes.fromhex

# RFC 4231, Section 4: test cases 1 to 7, HMAC-SHA-256 (test case 5 is the
# 128-bit truncation of the MAC).
RFC4231 = [
    (1, h("0b" * 20), b"Hi There",
     "b0344c61d8db38535ca8afceaf0bf12b881dc200c9833da726e9376c2e32cff7"),
    (2, b"Jefe", b"what do ya want for nothing?",
     "5bdcc146bf60754e6a042426089575c75a003f089d2739839dec58b964ec3843"),
    (3, h("aa" * 20), h("dd" * 50),
     "773ea91e36800e46854db8ebd09181a72959098b3ef8c122d9635514ced565fe"),
    (4, h("0102030405060708090a0b0c0d0e0f10111213141516171819"), h("cd" * 50),
     "82558a389a443c0ea4cc819899f2083a85f0faa3e578f8077a2e3ff46729665b"),
    (5, h("0c" * 20), b"Test With Truncation",
     "a3b6167473100ee06e0c796c2955552b"),
    (6, h("aa" * 131), b"Test Using Larger Than Block-Size Key - Hash Key First",
     "60e431591ee0b67f0d8a26aacbf5b77f8e0bc6213728c5140546040f0ee37f54"),
    (7, h("aa" * 131),
     b"This is a test using a larger than block-size key and a larger than "
     b"block-size data. The key needs to be hashed before being used by the "
     b"HMAC algorithm.",
     "9b09ffa71b942fcb27635fbcd5b0e944bfdc63644f0713938a7f51535c3a35e2"),
]

# Authentication specification, section 6.4.
EX = {
    "K": "000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f",
    "R_A": "00112233445566778899aabbccddeeff",
    "R_H": "0f1e2d3c4b5a69788796a5b4c3d2e1f0",
    "ID_H": "0123456789abcdef",
    "T_H": "377d0e225e805bc2149f061d5894f91ba80745ace63892df8add228fbd57e55e",
    "T_A": "304ba0b103f198e2993cd7636312560f81bd9481a3875e6ace355a31e471f4da",
    "SK": "13c8b40109aff991f2005a53e2e58ce7fb5d3535df1dd726aecd194ad4606fd7",
    "MID_I": "82a26513761c632fbc26416e638933010a68c71d1fe0fa8dae920cf900f3f280",
    "MID_O": "2367d3671fd96f8babce4f4dfcaef265bc99abd9c4550ac474cb6365b8eef166",
    "INNER": "a22d1885897e3d5ca2ab0be8ec844252e9b903e73b0f2e4b87838b215f15c5a0",
}


def load_c_reference(build):
    build.mkdir(parents=True, exist_ok=True)
    lib = build / "libauth_ref.so"
    subprocess.check_call(["gcc", "-O2", "-std=c11", "-Wall", "-Wextra", "-Werror",
                           "-fPIC", "-shared", str(HERE / "auth_ref.c"), "-o", str(lib)])
    ref = ctypes.CDLL(str(lib))
    ref.auth_lock_ticks.restype = ctypes.c_uint32
    return ref


def c_hmac(ref, key, msg):
    out = ctypes.create_string_buffer(32)
    ref.auth_hmac(key, len(key), msg, len(msg), out)
    return out.raw


def c_mac41(ref, key, domain, f1, f2, id_h):
    out = ctypes.create_string_buffer(32)
    ref.auth_mac41(key, ctypes.c_uint8(domain), f1, f2, id_h, out)
    return out.raw


def c_midstates(ref, key):
    mid_i = (ctypes.c_uint32 * 8)()
    mid_o = (ctypes.c_uint32 * 8)()
    ref.auth_midstates(key, mid_i, mid_o)
    return list(mid_i), list(mid_o)


def test_rfc4231(ref):
    for case, key, data, mac_hex in RFC4231:
        want = h(mac_hex)
        got = hmac.new(key, data, hashlib.sha256).digest()[:len(want)]
        check(got == want, f"RFC 4231 case {case}: hmac module")
        if len(key) <= 64:
            check(c_hmac(ref, key, data)[:len(want)] == want,
                  f"RFC 4231 case {case}: C reference")
        # The engine's key block is K | 32 zero bytes: a key of at most 32
        # bytes, zero-extended to 32, has the same HMAC.
        if len(key) <= 32:
            k32 = key + bytes(32 - len(key))
            check(hmac.new(k32, data, hashlib.sha256).digest()[:len(want)] == want,
                  f"RFC 4231 case {case}: key zero-extended to 32 bytes")
            mid_i, mid_o = am.midstates(k32)
            check(c_midstates(ref, k32) == (mid_i, mid_o),
                  f"RFC 4231 case {case}: midstates, C against Python")
    print("RFC 4231, Section 4: cases 1-7 checked")


def test_engine_path():
    rng = random.Random(4231)
    for i in range(200):
        key = bytes(rng.getrandbits(8) for _ in range(32))
        msg = bytes(rng.getrandbits(8) for _ in range(41))
        _, mac = am.engine_mac(key, msg)
        check(mac == am.hmac_sha256(key, msg), f"engine two-block MAC, random {i}")
    print("engine path (midstates + two blocks) against hmac: 200 random")


def test_worked_example(ref):
    k, ra, rh, idh = (h(EX[n]) for n in ("K", "R_A", "R_H", "ID_H"))
    check(am.t_h(k, ra, rh, idh) == h(EX["T_H"]), "worked example T_H")
    check(am.t_a(k, ra, rh, idh) == h(EX["T_A"]), "worked example T_A")
    check(am.session_key(k, ra, rh, idh) == h(EX["SK"]), "worked example SK")
    mid_i, mid_o = am.midstates(k)
    check(am.words_to_bytes(mid_i) == h(EX["MID_I"]), "worked example MID_I")
    check(am.words_to_bytes(mid_o) == h(EX["MID_O"]), "worked example MID_O")
    inner, mac = am.engine_mac(k, am.mac_input(am.D1, ra, rh, idh))
    check(inner == h(EX["INNER"]), "worked example inner digest of T_H")
    check(mac == h(EX["T_H"]), "worked example T_H through the engine path")
    check(c_mac41(ref, k, am.D1, ra, rh, idh) == h(EX["T_H"]), "worked example T_H, C")
    check(c_mac41(ref, k, am.D2, rh, ra, idh) == h(EX["T_A"]), "worked example T_A, C")
    check(c_mac41(ref, k, am.D3, ra, rh, idh) == h(EX["SK"]), "worked example SK, C")

    # The messages of that session, through both role models.
    head = am.Head(idh)
    head.load_key(k)
    arm = am.Arm()
    rh_words = [int.from_bytes(rh[i:i + 4], "big") for i in range(0, 16, 4)]
    ra_words = [int.from_bytes(ra[i:i + 4], "big") for i in range(0, 16, 4)]
    msg1 = arm.start(ra_words)
    check(msg1 == h("11" + EX["R_A"]) and len(msg1) == 17, "worked example M1")
    msg2 = head.request(msg1, rh_words)
    check(msg2 == h("12" + EX["ID_H"] + EX["R_H"] + EX["T_H"]) and len(msg2) == 57,
          "worked example M2")
    msg3 = arm.response(msg2, lambda i: k if i == idh else None)
    check(msg3 == h("13" + EX["T_A"]) and len(msg3) == 33, "worked example M3")
    msg4 = head.confirm(msg3)
    check(msg4 == h("1400"), "worked example M4")
    arm.result(msg4)
    check(head.code == am.OK and arm.code == am.OK, "worked example codes 0")
    check(head.sk == h(EX["SK"]) and arm.sk == h(EX["SK"]), "worked example SK at both ends")
    check(head.ok_count == 1 and head.lock.consec == 0, "worked example counters")
    print("worked example of section 6.4 reproduced")


def test_protocol():
    rng = random.Random(9798)

    def rb(n):
        return bytes(rng.getrandbits(8) for _ in range(n))

    def words():
        return [rng.getrandbits(32) for _ in range(4)]

    idh, k = rb(8), rb(32)
    # Random good sessions: both ends agree on SK.
    for i in range(50):
        head = am.Head(idh)
        head.load_key(k)
        arm = am.Arm()
        msg4 = head.confirm(arm.response(head.request(arm.start(words()), words()),
                                         lambda _: k))
        arm.result(msg4)
        check(arm.code == am.OK and head.sk == arm.sk and head.sk is not None,
              f"random session {i}")
    # Counterfeit arm (wrong K): the head refuses with MAC.
    head = am.Head(idh)
    head.load_key(k)
    arm = am.Arm()
    msg3 = arm.response(head.request(arm.start(words()), words()), lambda _: rb(32))
    check(msg3 is None and arm.code == am.MAC, "counterfeit head seen by the arm: MAC")
    forged = am.m3(am.t_a(rb(32), arm.r_a, head.pending[1], idh))
    check(head.confirm(forged) == am.m4(am.MAC) and head.code == am.MAC and head.sk is None,
          "counterfeit arm: RESULT(MAC)")
    # Replay of an earlier session's M3.
    head = am.Head(idh)
    head.load_key(k)
    arm = am.Arm()
    old3 = arm.response(head.request(arm.start(words()), words()), lambda _: k)
    head.confirm(old3)
    head.request(arm.start(words()), words())
    check(head.confirm(old3) == am.m4(am.MAC), "replayed M3: RESULT(MAC)")
    # Malformed messages.
    head.request(am.m1(rb(16)), words())
    check(head.confirm(old3[:-1]) == am.m4(am.FORMAT), "truncated M3: RESULT(FORMAT)")
    head.request(am.m1(rb(16)), words())
    check(head.confirm(bytes([am.T_CHAL]) + old3[1:]) == am.m4(am.FORMAT),
          "wrong-type M3: RESULT(FORMAT)")
    check(head.request(am.m1(rb(16))[:16], words()) == am.m4(am.FORMAT),
          "truncated M1: RESULT(FORMAT)")
    # Refusal rows of the decision table, in their order.
    head = am.Head(idh)
    check(head.request(am.m1(rb(16)), alarm=True, selftest=True) == am.m4(am.ALARM),
          "row 1 before row 2")
    check(head.request(am.m1(rb(16)), selftest=True) == am.m4(am.SELFTEST), "row 2")
    check(head.request(am.p1()) == am.m4(am.PROV_DENIED), "row 4 before row 5")
    check(head.request(am.m1(rb(16)), words()) == am.m4(am.NOKEY), "row 5")
    head.load_key(k)
    check(head.request(am.p1(), provision_en=True) == am.p2(idh, k) and head.prov_count == 1,
          "row 6: P2 with ID_H and K")
    arm = am.Arm()
    arm.provision(am.p2(idh, k))
    check(arm.prov_k == k and arm.id_h == idh and arm.code == am.OK, "arm takes P2")
    # Lockout arithmetic, reset values: 3rd failure 256 ticks, 4th 512, 9th on 16,384.
    want = {1: 0, 2: 0, 3: 256, 4: 512, 5: 1024, 9: 16384, 10: 16384, 255: 16384}
    for n, ticks in want.items():
        check(am.lock_ticks(n, 3, 256, 6) == ticks, f"lock ticks n={n}")
    check(am.lock_ticks(255, 1, 0xFFFF, 15) == 0xFFFF << 15, "longest lockout fits 32 bits")
    lock = am.Lock()
    for code in (am.MAC, am.NOKEY, am.FORMAT, am.LOCKED):
        lock.end(code)
    check(lock.consec == 2 and not lock.locked, "non-counting codes leave CONSEC")
    check(lock.end(am.TIMEOUT_MSG) and lock.lock_left == 256 and lock.lock_count == 1,
          "third counting failure locks")
    lock.end(am.OK, session=False)
    check(lock.consec == 3, "provisioning OK leaves CONSEC")
    lock.end(am.OK)
    check(lock.consec == 0, "session OK clears CONSEC")
    head = am.Head(idh, fail_limit=1, lock_base=1, lock_shift_max=0)
    head.load_key(k)
    head.request(am.m1(rb(16)), words())
    head.confirm(am.m3(rb(32)))
    check(head.lock.locked and head.key is None, "lockout zeroizes K")
    check(head.request(am.m1(rb(16)), words()) == am.m4(am.LOCKED), "request in lockout")
    print("protocol model: sessions, attacks, refusals, lockout")


def test_c_random(ref):
    rng = random.Random(198)
    for i in range(300):
        key = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 64)))
        msg = bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 200)))
        check(c_hmac(ref, key, msg) == am.hmac_sha256(key, msg), f"C hmac random {i}")
    for i in range(100):
        key = bytes(rng.getrandbits(8) for _ in range(32))
        f1, f2 = (bytes(rng.getrandbits(8) for _ in range(16)) for _ in range(2))
        idh = bytes(rng.getrandbits(8) for _ in range(8))
        dom = rng.choice((am.D1, am.D2, am.D3))
        check(c_mac41(ref, key, dom, f1, f2, idh)
              == am.hmac_sha256(key, am.mac_input(dom, f1, f2, idh)), f"C mac41 random {i}")
    for n in range(0, 260):
        for limit, base, shift in ((3, 256, 6), (1, 1, 0), (2, 0xFFFF, 15), (255, 7, 3)):
            check(ref.auth_lock_ticks(n, limit, base, shift)
                  == am.lock_ticks(n, limit, base, shift), f"C lock ticks {n}")
    print("C reference against hmac and the lockout rule: random")


def main():
    build = (pathlib.Path(sys.argv[1]) if len(sys.argv) > 1
             else HERE.parent.parent.parent / "build" / "model" / "auth")
    ref = load_c_reference(build)
    test_rfc4231(ref)
    test_engine_path()
    test_worked_example(ref)
    test_protocol()
    test_c_random(ref)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
