#!/usr/bin/env python3
"""Mutation check of the benches: one table of deliberate one-line faults per
block, tests/mutants/mutants.tsv (controller), health.tsv (puf_health) and
keygen.tsv (puf_keygen).

Each row is a deliberate one-line fault. It is applied to a copy of rtl/ in
build/mutants/<id>/ (rtl/ itself is never written), the named bench is built
against the copy and the named run is run. A controller row names its bench
as tests/tb/unit/<bench> or top; a companion row names a folder under
tests/tb/<block>/ (top, unit/rep, ...), then the run. A mutant counts as killed only when
the run fails by a check: TEST FAILED, an assertion, a %Error of the bench or
its checkers, or the bench's cycle watchdog. A build error, a wall-clock
time-out or a run that fails without a check's message fails the target. Each
named run is also built and run once on an unmutated copy, which must pass. A
row whose test names an eqy script is instead checked equivalent by it on the
mutated copy (EQUIVALENT); a row whose test is 'waived' is not run and counts
only with its reason, at most two such rows per block (WAIVED).

Each build is a plain build (no coverage instrumentation) of the mutated
copy: Verilator runs in build/mutants/<id>/, where rtl/ is the copy and tests/
points at the repository's, so that the generated C++ differs from the build
of the unchanged copy only where the fault reaches. The compiles go through the
object cache (tests/objcache.py, build/mutants/objcache, filled by the builds
of the unchanged copies, which run first): a mutant build compiles only the
files that differ. A run stops at the first line of a check's failure (or of
a simulator failure), and a mutant's generated C++ and objects are removed
once its verdict is in.

Prints one line per row and per block, then 'N passed, N failed'.

Usage: run_mutants.py [--jobs N] [--ids M01,H02] [--blocks health,keygen] [--explore [--reuse]]
  --explore  for the selected rows, run every run of the named bench variant
             on the mutant and print each result (to choose the fastest
             killing run); no verdict. With --reuse, a mutant binary left by
             an earlier run of the same row is run again without a rebuild.
"""
import argparse
import concurrent.futures as cf
import importlib.util
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
MUTANTS = ROOT / "tests" / "mutants"
# Block, its table, and the folder of its benches (None: the controller's
# tests/tb/unit/<bench> and tests/tb/top).
TABLES = [
    ("controller", MUTANTS / "mutants.tsv", None),
    ("health", MUTANTS / "health.tsv", ROOT / "tests" / "tb" / "health"),
    ("keygen", MUTANTS / "keygen.tsv", ROOT / "tests" / "tb" / "keygen"),
]
OUT = ROOT / "build" / "mutants"
RUN_TIMEOUT_S = 300
EQY_TIMEOUT_S = 300
# Rows of one block that may be waived without a kill or a proof.
MAX_WAIVED = 2
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "waiver"]
# A failing run counts as a kill only with one of these, the messages of the
# benches' own checks, of the bound checkers' assertions and of the watchdog.
KILL_RE = re.compile(r"TEST FAILED|%Error|Assertion failed|watchdog", re.I)
# Simulator failures that are no check of the bench.
NOT_A_CHECK_RE = re.compile(r"did not converge|Segmentation|core dumped|bad_alloc", re.I)
# A line that rules out a pass: the run is stopped there.
STOP_RE = re.compile(r"TEST FAILED|%Error")


def load_benches():
    spec = importlib.util.spec_from_file_location("run_benches", ROOT / "tests" / "run_benches.py")
    mod = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mod)
    return mod


RB = load_benches()
OBJCACHE_DIR = OUT / "objcache"


def bench_flags():
    """The benches' Verilator flags (tests/run_benches.py), with one build job
    per mutant so that the pool spreads over the cores and the generated C++
    compiled at -O0 (a mutant's model is built once and run once, so compile
    time dominates); -Irtl reads the RTL copy, as the build runs in its
    folder."""
    flags = list(RB.VERILATOR_FLAGS)
    for opt, value in (("--build-jobs", "1"),):
        if opt not in flags:
            raise SystemExit(f"run_benches.py flags lack {opt}; update run_mutants.py")
        flags[flags.index(opt) + 1] = value
    if "OPT_FAST=-O0" not in flags or "-CFLAGS" in flags:
        raise SystemExit("run_benches.py flags do not build at -O0; update run_mutants.py")
    if "-Irtl" not in flags:
        raise SystemExit("run_benches.py flags lack -Irtl; update run_mutants.py")
    return flags


def read_table(block, table):
    rows = []
    for number, line in enumerate(table.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) == len(COLUMNS) - 1:
            fields.append("")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{table.name} line {number}: {len(fields)} fields")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        row["block"] = block
        rows.append(row)
    return rows


def bench_folder(block, bench):
    for name, _, base in TABLES:
        if name == block and base is not None:
            return base / bench
    return ROOT / "tests" / "tb" / ("top" if bench == "top" else f"unit/{bench}")


def split_test(test):
    """'<bench>/<run>' -> (bench, run); the bench may hold a slash (unit/rep)."""
    bench, _, run_name = test.rpartition("/")
    return bench, run_name


def lookup_run(block, test):
    """'bench/run' -> (bench, folder, variant, plusargs)."""
    bench, run_name = split_test(test)
    folder = bench_folder(block, bench)
    for line in (folder / "runs.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and not fields[0].startswith("#") and fields[1] == run_name:
            return bench, folder, fields[0], fields[2:]
    raise SystemExit(f"{test}: no such run in {folder.relative_to(ROOT)}/runs.txt")


def copy_rtl(work):
    """rtl/ -> work/rtl, and work/tests pointing at the repository's tests/:
    the file lists (paths from the repository's top) read the copy when the
    build runs in work/."""
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    (work / "tests").symlink_to(ROOT / "tests", target_is_directory=True)


def apply_fault(work, row):
    """Return None, or the reason the row no longer matches the RTL."""
    path = work / row["file"]
    lines = path.read_text().split("\n")
    if not 1 <= row["line"] <= len(lines):
        return f"stale: {row['file']} has no line {row['line']}"
    current = lines[row["line"] - 1]
    if current.strip() != row["old"]:
        return f"stale: {row['file']}:{row['line']} reads '{current.strip()}'"
    indent = current[:len(current) - len(current.lstrip())]
    lines[row["line"] - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def build(work, folder, variant, flags, store=False):
    """Builds the bench variant against work/rtl, in work/. store: the
    compiles fill the object cache (the builds of the unchanged copies)."""
    tag = "_".join(folder.relative_to(ROOT / "tests" / "tb").parts)
    mdir = work / f"obj_{tag}_{variant}"
    flist = (folder / f"build_{variant}.f").relative_to(ROOT)
    cmd = ["verilator", *flags, "--Mdir", str(mdir), "-o", "Vtb", "-f", str(flist)]
    log = work / f"build_{tag}_{variant}.log"
    env = RB.objcache_env(scope="all", store=store, cache_dir=OBJCACHE_DIR)
    with open(log, "w") as handle:
        rc = subprocess.call(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT, env=env)
    ok = rc == 0 and (mdir / "Vtb").exists()
    return (mdir / "Vtb") if ok else None, log


def prune(binary):
    """A build's generated C++, objects and precompiled headers go once its
    runs are done (the executable stays for --explore --reuse)."""
    if binary is not None and binary.parent.is_dir():
        RB.prune(binary.parent)


def run(binary, plusargs, log):
    """-> ('pass' | 'kill' | 'nokill', detail). The run's output is read as it
    comes (line-buffered by stdbuf) and the run is stopped at the first line
    of a check's failure or of a simulator failure."""
    cmd = ["stdbuf", "-oL", "-eL", str(binary), "+verilator+rand+reset+2", *plusargs]
    try:
        # RUN_TIMEOUT_S of CPU time (a loaded machine does not time a run out),
        # three times as long on the wall clock for a run that waits.
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace",
                                preexec_fn=RB.cpu_limit(RUN_TIMEOUT_S))
    except OSError as exc:
        log.write_text(f"run could not start: {exc}\n")
        return "nokill", f"run could not start: {exc}"
    timed_out = threading.Event()

    def time_out():
        timed_out.set()
        proc.kill()

    timer = threading.Timer(3 * RUN_TIMEOUT_S, time_out)
    timer.start()
    lines, stop = [], None
    for line in proc.stdout:
        lines.append(line)
        if NOT_A_CHECK_RE.search(line):
            stop = ("nokill", "simulator failure, not a check")
        elif STOP_RE.search(line):
            first = next(l for l in lines if KILL_RE.search(l))
            stop = ("kill", first.strip()[:140])
        if stop:
            proc.kill()
            break
    proc.stdout.close()
    rc = proc.wait()
    timer.cancel()
    text = "".join(lines)
    if stop:
        log.write_text(text + "\n(run stopped at this line)\n")
        return stop
    if timed_out.is_set() or rc in (-signal.SIGXCPU, -signal.SIGKILL):
        log.write_text(text + "\ntime-out\n")
        return "nokill", (f"time-out after {RUN_TIMEOUT_S} s of CPU time or "
                          f"{3 * RUN_TIMEOUT_S} s on the wall clock")
    log.write_text(text)
    passed = (rc == 0 and re.search(r"^.*TEST PASSED", text, re.M) is not None
              and re.search(r"TEST FAILED|%Error", text) is None)
    if passed:
        return "pass", "TEST PASSED"
    if rc < 0:
        return "nokill", f"simulator failure (rc {rc}), not a check"
    # A check's message that does not stop a run (an assertion or watchdog
    # line without TEST FAILED or %Error) still makes the failure a kill.
    for line in lines:
        if KILL_RE.search(line):
            return "kill", line.strip()[:140]
    return "nokill", f"failed (rc {rc}) without a check's message"


def equivalence(work, row):
    """Run the row's eqy script with gold = rtl/, gate = the mutated copy."""
    script = ROOT / row["test"].removeprefix("eqy:")
    eqy_dir = work / "eqy"
    cfg = work / script.name
    cfg.write_text(script.read_text().replace("@GOLD@", str(ROOT / "rtl"))
                   .replace("@GATE@", str(work / "rtl")))
    env = dict(os.environ, TMPDIR="/tmp")
    log = work / "eqy.log"
    try:
        res = subprocess.run(["eqy", "-f", "-d", str(eqy_dir), str(cfg)], cwd=work,
                             capture_output=True, text=True, timeout=EQY_TIMEOUT_S, env=env)
    except subprocess.TimeoutExpired:
        return False, "eqy time-out"
    log.write_text(res.stdout + res.stderr)
    ok = res.returncode == 0 and re.search(r"Successfully proved designs equivalent",
                                           res.stdout) is not None
    return ok, "eqy: equivalent" if ok else f"eqy: not proved (rc {res.returncode}), log {log}"


def mutant_task(row, flags):
    work = OUT / row["id"]
    copy_rtl(work)
    stale = apply_fault(work, row)
    if stale:
        return "FAIL", stale
    if row["test"] == "waived":
        return "WAIVED", f"not run: {row['waiver']}"
    if row["waiver"]:
        ok, detail = equivalence(work, row)
        return ("EQUIVALENT" if ok else "FAIL"), detail
    bench, folder, variant, plusargs = lookup_run(row["block"], row["test"])
    binary, blog = build(work, folder, variant, flags)
    if binary is None:
        return "FAIL", f"build error (not a kill), log {blog.relative_to(ROOT)}"
    verdict, detail = run(binary, plusargs, work / "run.log")
    prune(binary)
    if verdict == "kill":
        return "KILLED", detail
    if verdict == "pass":
        return "SURVIVED", "the run passed"
    return "FAIL", detail


def baseline_task(block, bench, variant, runs, flags):
    """Unmutated copy: build once, every named run of this variant must pass."""
    folder = bench_folder(block, bench)
    tag = "_".join(folder.relative_to(ROOT / "tests" / "tb").parts)
    work = OUT / f"base_{tag}_{variant}"
    copy_rtl(work)
    binary, blog = build(work, folder, variant, flags, store=True)
    if binary is None:
        return {r: (False, f"baseline build error, log {blog.relative_to(ROOT)}") for r in runs}
    results = {}
    for run_name in runs:
        _, _, _, plusargs = lookup_run(block, f"{bench}/{run_name}")
        verdict, detail = run(binary, plusargs, work / f"{run_name}.log")
        results[run_name] = (verdict == "pass", detail)
    prune(binary)
    return results


def explore_task(row, flags, reuse):
    work = OUT / row["id"]
    bench, folder, variant, _ = lookup_run(row["block"], row["test"])
    tag = "_".join(folder.relative_to(ROOT / "tests" / "tb").parts)
    binary = work / f"obj_{tag}_{variant}" / "Vtb"
    if not (reuse and binary.exists()):
        copy_rtl(work)
        stale = apply_fault(work, row)
        if stale:
            return [stale]
        binary, blog = build(work, folder, variant, flags)
        if binary is None:
            return [f"build error, log {blog}"]
    lines = []
    for line in (folder / "runs.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) < 2 or fields[0].startswith("#") or fields[0] != variant:
            continue
        start = time.time()
        verdict, detail = run(binary, fields[2:], work / f"{fields[1]}.log")
        lines.append(f"  {bench}/{fields[1]}: {verdict} {time.time() - start:.1f} s {detail}")
    return lines


def heavy(block, bench):
    """Benches with the longest builds, started first."""
    if block == "controller":
        return bench in ("top", "host", "sequencer", "stage_ctrl")
    return bench in ("top", "ctrl")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=RB.cores())
    parser.add_argument("--ids", default="")
    parser.add_argument("--blocks", default="")
    parser.add_argument("--explore", action="store_true")
    parser.add_argument("--reuse", action="store_true")
    args = parser.parse_args()
    flags = bench_flags()
    blocks = [name for name, _, _ in TABLES]
    if args.blocks:
        blocks = args.blocks.split(",")
    rows = []
    missing = []
    for block, table, _ in TABLES:
        if block not in blocks:
            continue
        if not table.exists():
            missing.append(f"FAIL {block}: no table {table.relative_to(ROOT)}")
            continue
        rows += read_table(block, table)
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [r for r in rows if r["id"] in wanted]
    start = time.time()
    OUT.mkdir(parents=True, exist_ok=True)
    with cf.ThreadPoolExecutor(max(1, args.jobs)) as pool:
        if args.explore:
            futures = {pool.submit(explore_task, r, flags, args.reuse): r for r in rows}
            for future in cf.as_completed(futures):
                row = futures[future]
                print(f"{row['id']} {row['file']}:{row['line']}", *future.result(), sep="\n")
            return 0
        named = {}
        for row in rows:
            if not row["waiver"] and row["test"] != "waived":
                bench, _, variant, _ = lookup_run(row["block"], row["test"])
                named.setdefault((row["block"], bench, variant), set()).add(
                    split_test(row["test"])[1])
        # The builds of the unchanged copies first, largest benches first; the
        # mutants of a bench variant start when its build has filled the
        # object cache, the others (proofs, waivers) at once.
        def variant_of(row):
            if row["waiver"] or row["test"] == "waived":
                return None
            bench, _, variant, _ = lookup_run(row["block"], row["test"])
            return (row["block"], bench, variant)

        by_variant = {}
        for row in sorted(rows, key=lambda r: not heavy(r["block"], split_test(r["test"])[0])):
            by_variant.setdefault(variant_of(row), []).append(row)
        base_f = {pool.submit(baseline_task, k, b, v, sorted(r), flags): (k, b, v)
                  for (k, b, v), r in sorted(named.items(), key=lambda kv: not heavy(*kv[0][:2]))}
        mut_f = {pool.submit(mutant_task, r, flags): r for r in by_variant.pop(None, [])}
        base = {}
        for future in cf.as_completed(list(base_f)):
            block, bench, variant = base_f[future]
            for row in by_variant.pop((block, bench, variant), []):
                mut_f[pool.submit(mutant_task, row, flags)] = row
            for run_name, result in future.result().items():
                base[(block, f"{bench}/{run_name}")] = result
        for row in [r for rest in by_variant.values() for r in rest]:
            mut_f[pool.submit(mutant_task, row, flags)] = row
        results = {mut_f_row["id"]: fut.result() for fut, mut_f_row in mut_f.items()}
    passed = failed = 0
    for (block, test), (ok, detail) in sorted(base.items()):
        print(f"{'BASELINE-PASS' if ok else 'BASELINE-FAIL'} {block} {test}: {detail}")
    tally = {}
    for row in rows:
        status, detail = results[row["id"]]
        if status == "KILLED" and not base.get((row["block"], row["test"]), (False, ""))[0]:
            status, detail = "FAIL", f"unmutated run {row['test']} does not pass; {detail}"
        good = status in ("KILLED", "EQUIVALENT", "WAIVED")
        passed += good
        failed += not good
        count = tally.setdefault(row["block"], {"rows": 0, "control": 0})
        count["rows"] += 1
        count["control"] += row["class"] == "control"
        count[status] = count.get(status, 0) + 1
        print(f"{status} {row['id']} {row['class']} {row['file']}:{row['line']} "
              f"{row['test']}: {detail}")
    for line in missing:
        print(line)
        failed += 1
    for block, count in tally.items():
        if count.get("WAIVED", 0) > MAX_WAIVED:
            print(f"FAIL {block}: {count['WAIVED']} rows waived, at most {MAX_WAIVED}")
            failed += 1
    for block in blocks:
        if block in tally:
            count = tally[block]
            print(f"{block}: {count['rows']} mutants ({count['control']} control): "
                  f"{count.get('KILLED', 0)} killed, {count.get('EQUIVALENT', 0)} equivalent by eqy, "
                  f"{count.get('WAIVED', 0)} waived, "
                  f"{count.get('SURVIVED', 0)} survived, {count.get('FAIL', 0)} failed")
    print(f"wall time {time.time() - start:.0f} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
