#!/usr/bin/env python3
"""Build and run the Verilator benches (specification section 17.3).

Each bench folder holds build_<variant>.f argument files and runs.txt lines
'<variant> <run> <plusargs...>'. Optional arguments filter bench names.
"""
import concurrent.futures as cf
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
# Companion blocks whose benches live in tests/tb/<block>/.
COMPANIONS = ("health", "keygen", "selftest", "link", "auth", "system")
RUN_TIMEOUT_S = 600
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O1", "-CFLAGS", "-O1",
    "-Irtl", "-Itests/tb/common", "-Itests/model", "--build-jobs", "2",
]


def benches(filters):
    for folder in sorted(ROOT.glob("tests/tb/unit/*")) + [ROOT / "tests/tb/top"]:
        if not (folder / "runs.txt").exists():
            continue
        name = folder.name if folder.parent.name == "unit" else "top"
        if filters and not any(f in name for f in filters):
            continue
        yield name, folder
    # Companion benches (tests/tb/<block>/<bench>/, unit/<unit>/), named
    # <block>_<bench>; a filter selects them only when it names the block.
    for block in COMPANIONS:
        for folder in (sorted(ROOT.glob(f"tests/tb/{block}/*"))
                       + sorted(ROOT.glob(f"tests/tb/{block}/unit/*"))):
            if not (folder / "runs.txt").exists():
                continue
            name = f"{block}_{folder.name}"
            if filters and not any(block in f and f in name for f in filters):
                continue
            yield name, folder


def out_dir(name, variant):
    return BUILD / name / variant


def build(name, folder, variant):
    out = out_dir(name, variant)
    out.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--Mdir", str(out), "-o", "Vtb",
           "-f", str(folder / f"build_{variant}.f")]
    with open(out / "build.log", "w") as log:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return rc == 0 and (out / "Vtb").exists()


def run(name, variant, run_name, plusargs):
    out = out_dir(name, variant)
    log_path = out / f"{run_name}.log"
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", *plusargs]
    try:
        res = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True,
                             timeout=RUN_TIMEOUT_S)
        text, rc = res.stdout + res.stderr, res.returncode
    except subprocess.TimeoutExpired as exc:
        text, rc = f"{exc.stdout or ''}\nwall-clock time-out\n", -1
    log_path.write_text(text)
    ok = (rc == 0 and re.search(r"^.*TEST PASSED", text, re.M) is not None
          and re.search(r"TEST FAILED|%Error", text) is None)
    measures = [line.strip() for line in text.splitlines() if line.startswith("MEASURE")]
    return ok, log_path, measures


def main():
    filters = sys.argv[1:]
    known = {}
    known_file = ROOT / "tests" / "known_issues.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    jobs = []
    for name, folder in benches(filters):
        for line in (folder / "runs.txt").read_text().splitlines():
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                jobs.append((name, folder, fields[0], fields[1], fields[2:]))
    if not jobs:
        print("no bench matched")
        print("0 passed, 1 failed")
        return 1
    workers = int(os.environ.get("BENCH_JOBS", 0)) or max(1, (os.cpu_count() or 2) // 2)
    variants = sorted({(n, f, v) for n, f, v, _, _ in jobs}, key=lambda x: (x[0], x[2]))
    with cf.ThreadPoolExecutor(workers) as pool:
        built = dict(zip([(n, v) for n, _, v in variants],
                         pool.map(lambda x: build(*x), variants)))
        results = list(pool.map(
            lambda j: (j, run(j[0], j[2], j[3], j[4]) if built[(j[0], j[2])]
                       else (False, out_dir(j[0], j[2]) / "build.log", [])), jobs))
    passed = failed = known_fail = 0
    for (name, _, variant, run_name, _), (ok, log, measures) in results:
        key = f"{name}/{run_name}"
        for m in measures:
            print(f"  {key}: {m}")
        if ok:
            passed += 1
            print(f"PASS {key}")
        elif key in known:
            known_fail += 1
            print(f"KNOWN {key} ({known[key]}) log {log.relative_to(ROOT)}")
        else:
            failed += 1
            print(f"FAIL {key} log {log.relative_to(ROOT)}")
    print(f"known issues failing as listed: {known_fail}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
