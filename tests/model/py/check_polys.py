#!/usr/bin/env python3
"""Confirms with galois that every test polynomial in tests/cases/ is primitive.

Lines of tests/cases/polynomials.txt: '<n> <hex taps>', bit i of the hex value
is g(i), x^n implied.
"""
import pathlib
import sys

import galois

ROOT = pathlib.Path(__file__).resolve().parents[3]


def main():
    passed = failed = 0
    for line in (ROOT / "tests/cases/polynomials.txt").read_text().splitlines():
        line = line.split("#")[0].strip()
        if not line:
            continue
        n_text, hex_taps = line.split()
        n, taps = int(n_text), int(hex_taps, 16)
        degrees = [n] + [i for i in range(n - 1, -1, -1) if (taps >> i) & 1]
        poly = galois.Poly.Degrees(degrees, field=galois.GF(2))
        if poly.is_primitive():
            passed += 1
            print(f"primitive: n={n} {poly}")
        else:
            failed += 1
            print(f"NOT primitive: n={n} {poly}")
    if passed + failed == 0:
        failed = 1
        print("no polynomial found")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
