#!/usr/bin/env python3
"""Build and run the Verilator benches (specification section 17.3).

Each bench folder holds build_<variant>.f argument files and runs.txt lines
'<variant> <run> <plusargs...>'. Optional arguments filter bench names.

Every variant is built once, with the coverage instrumentation of
tests/run_coverage.py (line, branch, expression, FSM and the bound cover
modules of tests/cover), and every run keeps its coverage data file beside its
log, so that make coverage merges the data of make test instead of running
the benches again. BENCH_COVERAGE=0 builds without instrumentation (the data
files are then missing and make coverage builds and runs what it needs).
BENCH_JOBS sets the number of parallel builds and runs (default: the cores
this process may use, as nproc reads them). --save-times copies the times of
the last full run into tests/bench_times.json.

The builds share one object cache (tests/objcache.py, build/objcache): the
Verilator run-time library and the benches' C models are compiled once per
set of flags instead of once per build. Builds start longest first, from the
times of the last execution (build/sim/times.json) or else of the table
committed in tests/bench_times.json; the longest builds get more than one
compile job each when they would otherwise end last.
"""
import hashlib
import heapq
import json
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
# Companion blocks whose benches live in tests/tb/<block>/.
COMPANIONS = ("health", "keygen", "selftest", "link", "auth", "system")
# A run's time-out: 600 s of CPU time (RLIMIT_CPU), so that a loaded machine
# does not time out a run that an idle one finishes; a run that waits without
# using the CPU is ended after three times as long on the wall clock.
RUN_TIMEOUT_S = 600
RUN_WALL_TIMEOUT_S = 3 * RUN_TIMEOUT_S


def cpu_limit(seconds):
    """preexec_fn of a run: the kernel ends it after that much CPU time."""
    import resource

    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (seconds, seconds + 5))
    return limit
# C++ optimisation. Light: the generated model and the benches' C models at
# -O0, the Verilator run-time library (compiled once, tests/objcache.py) at
# -O1. A bench's testbench becomes one large coroutine function that the
# compiler takes minutes over at -O1 (the controller's top bench, n32, with
# coverage, on a loaded machine: 192 CPU s to build and 4.4 CPU s for its 28
# runs at -O1, 61 + 11.7 light), while its runs take 2.7 times as long.
CXX_OPT_LIGHT = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
                 "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
CXX_OPT_FULL = ["-CFLAGS", "-O1"]
# The benches built light: those whose runs are short beside their build
# (measured or read from run times of about a second, the longest about 30 s
# at -O1 on a loaded machine; the controller's unit benches and the key
# generator's directed bench also run light in make mutants). Every other
# bench, a new one too, is built at -O1 throughout, so that no run nears
# RUN_TIMEOUT_S.
LIGHT_OPT_BENCHES = {
    "top", "eval_ctrl", "host", "lfsr_mixer", "resp", "sequencer", "stage_ctrl", "stream",
    "sync_2ff", "tlri", "keygen_top", "keygen_directed", "keygen_bch_bm", "keygen_bch_chien",
    "keygen_bch_dec", "keygen_bch_enc", "keygen_bch_syn", "keygen_kdf", "keygen_rep",
    "keygen_sha256", "auth_head", "link_arq",
}
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O1", *CXX_OPT_LIGHT,
    "-Irtl", "-Itests/tb/common", "-Itests/model", "--build-jobs", "1",
]
# The compile jobs of one build: one, or more for the longest builds (see
# execute); Verilator groups the generated C++ into that many files, so the
# figure is left out of the build's stamp (the model is the same).
BUILD_JOBS_OPT = "--build-jobs"
# Object cache of the compiles (tests/objcache.py).
OBJCACHE = ROOT / "tests" / "objcache.py"
OBJCACHE_DIR = ROOT / "build" / "objcache"
# Build and run times of a full make test (build/sim/times.json of a full run,
# copied here): the order of the builds on a clean clone.
TIMES_TABLE = ROOT / "tests" / "bench_times.json"
# Coverage instrumentation: line and branch points, the terms of every
# expression (assign statements too), FSM states and arcs, and the user cover
# points (covergroups, cover properties) of the bound cover modules.
COV_FLAGS = ["--coverage-line", "--coverage-expr", "--coverage-fsm", "--coverage-user"]
# Keeps the benches, models and checkers out of the instrumentation.
COV_CONFIG = ROOT / "tests" / "cover" / "coverage.vlt"
# Blocks measured by make coverage: the RTL file list that defines the block
# (its *_pkg.sv files decide which builds get its cover modules), the folder of its cover modules
# (cover.f, exclusions.txt, misses.txt) and the bench folders whose runs count
# for it. A new block joins with one line here (and its cover folder).
BLOCKS = {
    "controller": ("rtl/sojourn_puf.f", "tests/cover", ("tests/tb/unit", "tests/tb/top")),
    "health": ("rtl/health/puf_health.f", "tests/cover/health", ("tests/tb/health",)),
    "keygen": ("rtl/keygen/puf_keygen.f", "tests/cover/keygen", ("tests/tb/keygen",)),
    "selftest": ("rtl/selftest/puf_selftest.f", "tests/cover/selftest", ("tests/tb/selftest",)),
    "link": ("rtl/link/puf_link.f", "tests/cover/link", ("tests/tb/link",)),
    "auth": ("rtl/auth/puf_auth.f", "tests/cover/auth", ("tests/tb/auth",)),
}
# Files outside the argument files that a build reads: included headers.
INCLUDE_DIRS = ["rtl", "tests/tb/common", "tests/model"]
TIMES = BUILD / "times.json"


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


def read_jobs(filters):
    """(bench, folder, variant, run, plusargs) of every runs.txt line."""
    jobs = []
    for name, folder in benches(filters):
        for line in (folder / "runs.txt").read_text().splitlines():
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                jobs.append((name, folder, fields[0], fields[1], fields[2:]))
    return jobs


def read_known():
    known = {}
    known_file = ROOT / "tests" / "known_issues.txt"
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def out_dir(name, variant):
    return BUILD / name / variant


def build_files(build_f):
    """Files named by an argument file, following nested -f."""
    words = build_f.read_text().split()
    files = []
    for i, word in enumerate(words):
        if word == "-f" and i + 1 < len(words):
            files += build_files(ROOT / words[i + 1])
        elif re.search(r"\.(sv|svh|v|c|cc|cpp|h)$", word):
            files.append(word)
    return files


def cover_files(files):
    """The cover argument files of every block whose packages (the *_pkg.sv
    files of its list, or else its first file) the build compiles: a cover
    module imports them, and a bind to a unit the build lacks binds nothing."""
    found = []
    for rtl_f, cover_dir, _ in BLOCKS.values():
        block_f = ROOT / rtl_f
        cover_f = ROOT / cover_dir / "cover.f"
        if not block_f.exists() or not cover_f.exists():
            continue
        listed = block_f.read_text().split()
        needs = [f for f in listed if f.endswith("_pkg.sv")] or listed[:1]
        if needs and all(f in files for f in needs):
            found.append(cover_f)
    return found


def build_cmd(name, folder, variant, coverage, build_jobs=1):
    build_f = folder / f"build_{variant}.f"
    files = build_files(build_f)
    cmd = ["verilator", *VERILATOR_FLAGS]
    cmd[cmd.index(BUILD_JOBS_OPT) + 1] = str(build_jobs)
    if name not in LIGHT_OPT_BENCHES:
        at = cmd.index(CXX_OPT_LIGHT[0])
        cmd[at:at + len(CXX_OPT_LIGHT)] = CXX_OPT_FULL
    inputs = [build_f, *(ROOT / f for f in files)]
    if coverage:
        cmd += [*COV_FLAGS, str(COV_CONFIG)]
        inputs.append(COV_CONFIG)
    cmd += ["--Mdir", str(out_dir(name, variant)), "-o", "Vtb", "-f", str(build_f)]
    if coverage:
        # After the bench's files: placed before them, Verilator 5.052 no
        # longer finds std::process in the benches that use it.
        for cover_f in cover_files(files):
            cmd += ["-f", str(cover_f.relative_to(ROOT))]
            inputs += [cover_f, *(ROOT / f for f in build_files(cover_f))]
    return cmd, inputs


def stamp(cmd, inputs, folder):
    """Digest of the command (without its compile job count) and of every
    file the build reads."""
    words = list(map(str, cmd))
    if BUILD_JOBS_OPT in words:
        del words[words.index(BUILD_JOBS_OPT):words.index(BUILD_JOBS_OPT) + 2]
    digest = hashlib.sha1(" ".join(words).encode())
    paths = set(inputs) | {p for p in folder.glob("*") if p.is_file()}
    for d in INCLUDE_DIRS:
        paths |= {p for p in (ROOT / d).glob("*") if p.is_file()}
    for path in sorted(paths):
        digest.update(str(path).encode())
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()


def cores():
    """The cores this process may run on (what nproc prints)."""
    try:
        return max(1, len(os.sched_getaffinity(0)))
    except (AttributeError, OSError):
        return os.cpu_count() or 1


def objcache_env(scope="shared", store=True, cache_dir=None):
    """Environment of a build whose compiles go through the object cache."""
    return dict(os.environ, OBJCACHE=f"{sys.executable} {OBJCACHE}",
                BENCH_OBJCACHE=str(cache_dir or OBJCACHE_DIR), BENCH_OBJCACHE_SCOPE=scope,
                BENCH_OBJCACHE_STORE="1" if store else "0")


def measured(cmd, cwd, log, timeout=None, env=None, cpu_timeout=None):
    """Runs cmd with its output in the open file log; -> (return code or None
    on a time-out, wall seconds, CPU seconds of the command and its
    children). cpu_timeout: a CPU time limit, whose end is a time-out too."""
    started = time.monotonic()
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, env=env,
                            preexec_fn=cpu_limit(cpu_timeout) if cpu_timeout else None)
    lock = threading.Lock()
    state = {"done": False, "timed_out": False}

    def kill():
        with lock:
            if not state["done"]:
                state["timed_out"] = True
                proc.kill()

    timer = threading.Timer(timeout, kill) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    with lock:
        state["done"] = True
        proc.returncode = os.waitstatus_to_exitcode(status)
    if timer:
        timer.cancel()
    cpu = usage.ru_utime + usage.ru_stime
    over_cpu = (cpu_timeout and os.WIFSIGNALED(status)
                and os.WTERMSIG(status) in (signal.SIGXCPU, signal.SIGKILL)
                and cpu >= cpu_timeout - 1)
    rc = None if state["timed_out"] or over_cpu else proc.returncode
    return rc, time.monotonic() - started, cpu


def build(name, folder, variant, coverage=None, build_jobs=1, cpu=None):
    """Builds a variant unless a build of the same inputs is there; True when
    build/sim/<bench>/<variant>/Vtb is the build of the current inputs.
    cpu (a dict): its 'build' is set to the build's CPU seconds."""
    coverage = coverage_on() if coverage is None else coverage
    out = out_dir(name, variant)
    out.mkdir(parents=True, exist_ok=True)
    cmd, inputs = build_cmd(name, folder, variant, coverage, build_jobs)
    want = stamp(cmd, inputs, folder)
    stamp_file = out / "build.stamp"
    if (out / "Vtb").exists() and stamp_file.exists() and stamp_file.read_text() == want:
        return True
    stamp_file.unlink(missing_ok=True)
    (out / "Vtb").unlink(missing_ok=True)
    with open(out / "build.log", "w") as log:
        rc, _, used = measured(cmd, ROOT, log, env=objcache_env())
    if cpu is not None:
        cpu["build"] = used
    ok = rc == 0 and (out / "Vtb").exists()
    if ok:
        stamp_file.write_text(want)
        prune(out)
    return ok


# After a good build a folder keeps the executable, its stamp and log, and
# what the runs write. The generated C++, its objects and its two precompiled
# headers (about 90 MB each for the controller's top bench) go, so that make
# test's 70-odd builds fit on a machine with little disk; the next change of an
# input rebuilds from scratch (the object cache keeps the run-time library).
GENERATED_SUFFIXES = (".cpp", ".h", ".o", ".d", ".a", ".mk", ".gch")


def prune(out):
    for path in out.iterdir():
        if path.is_file() and path.name.endswith(GENERATED_SUFFIXES):
            path.unlink()


def build_stamp(name, variant):
    stamp_file = out_dir(name, variant) / "build.stamp"
    return stamp_file.read_text() if stamp_file.exists() else ""


def current_stamp(name, folder, variant, coverage=True):
    cmd, inputs = build_cmd(name, folder, variant, coverage)
    return stamp(cmd, inputs, folder)


def coverage_on():
    return os.environ.get("BENCH_COVERAGE", "1") != "0"


def dat_path(name, variant, run_name):
    return out_dir(name, variant) / f"{run_name}.dat"


def run(name, variant, run_name, plusargs, cpu=None):
    """Runs one run; its coverage data (of an instrumented build) goes to
    <run>.dat and its verdict with the build's stamp to <run>.result.
    cpu (a dict): its 'run' is set to the run's CPU seconds."""
    out = out_dir(name, variant)
    log_path = out / f"{run_name}.log"
    dat = dat_path(name, variant, run_name)
    result = out / f"{run_name}.result"
    dat.unlink(missing_ok=True)
    result.unlink(missing_ok=True)
    cmd = [str(out / "Vtb"), "+verilator+rand+reset+2", *plusargs,
           f"+verilator+coverage+file+{dat}"]
    # stdout and stderr go to the log in the order they are written.
    with open(log_path, "w") as log:
        rc, _, used = measured(cmd, ROOT, log, timeout=RUN_WALL_TIMEOUT_S,
                               cpu_timeout=RUN_TIMEOUT_S)
    if cpu is not None:
        cpu["run"] = used
    if rc is None:
        with open(log_path, "a") as log:
            log.write(f"\ntime-out ({used:.0f} s of CPU time, limits {RUN_TIMEOUT_S} s of CPU "
                      f"time and {RUN_WALL_TIMEOUT_S} s on the wall clock)\n")
        rc = -1
    text = log_path.read_text(errors="replace")
    ok = (rc == 0 and re.search(r"^.*TEST PASSED", text, re.M) is not None
          and re.search(r"TEST FAILED|%Error", text) is None)
    result.write_text(json.dumps({"ok": ok, "stamp": build_stamp(name, variant),
                                  "plusargs": plusargs}))
    measures = [line.strip() for line in text.splitlines() if line.startswith("MEASURE")]
    return ok, log_path, measures


def run_result(name, variant, run_name, plusargs):
    """The recorded verdict of a run if it was made by the current build."""
    result = out_dir(name, variant) / f"{run_name}.result"
    if not result.exists():
        return None
    try:
        data = json.loads(result.read_text())
    except ValueError:
        return None
    if data.get("plusargs") != plusargs or data.get("stamp") != build_stamp(name, variant):
        return None
    return bool(data.get("ok"))


def workers():
    return int(os.environ.get("BENCH_JOBS", 0)) or cores()


def read_times():
    """Times of the last execution over those of the committed table."""
    times = {}
    for path in (TIMES_TABLE, TIMES):
        if path.exists():
            try:
                data = json.loads(path.read_text())
            except ValueError:
                continue
            times.update(data.get("times", {}) if path == TIMES_TABLE else data)
    return times


def save_times():
    """tests/bench_times.json from build/sim/times.json (--save-times)."""
    data = json.loads(TIMES.read_text())
    table = {k: v for k, v in sorted(data.items()) if k.startswith(("build ", "run "))}
    TIMES_TABLE.write_text(json.dumps({
        "note": "Written by tests/run_benches.py --save-times from build/sim/times.json "
                "after a full make test: wall seconds of each build and run, the order of "
                "the builds on a clean clone.",
        "times": table}, indent=0, sort_keys=True) + "\n")
    print(f"{len(table)} times written to {TIMES_TABLE.relative_to(ROOT)}")


def execute(jobs, n_workers=None, coverage=None, skip=None):
    """Builds every variant of jobs and runs every job, runs of built variants
    before further builds, the longest first (times of the last execution in
    build/sim/times.json, else of tests/bench_times.json). coverage: True,
    False, None (BENCH_COVERAGE) or a function of (bench, variant). skip(job)
    True: the job is not run again (its result stands). Returns {job index:
    (ok, log, measures)} and {(bench, variant): built}."""
    n_workers = n_workers or workers()
    times = read_times()
    measured_times = {}
    pending = {}
    for index, job in enumerate(jobs):
        if skip and skip(job):
            continue
        pending.setdefault((job[0], job[2]), []).append(index)
    folders = {(j[0], j[2]): j[1] for j in jobs}
    results, built = {}, {}
    heap, lock = [], threading.Condition()
    state = {"outstanding": 0, "seq": 0}

    def instrumented(key):
        return coverage(key) if callable(coverage) else coverage

    def push(priority, task):
        state["seq"] += 1
        state["outstanding"] += 1
        heapq.heappush(heap, (priority, state["seq"], task))

    def run_task(index):
        job = jobs[index]
        started = time.monotonic()
        res = (False, out_dir(job[0], job[2]) / "build.log", [])
        cpu = {}
        if built[(job[0], job[2])]:
            try:
                res = run(job[0], job[2], job[3], job[4], cpu=cpu)
            except OSError as exc:
                log = out_dir(job[0], job[2]) / f"{job[3]}.log"
                log.write_text(f"run could not start: {exc}\n")
                res = (False, log, [])
        with lock:
            if "run" in cpu:
                measured_times[f"run {job[0]}/{job[3]}"] = round(time.monotonic() - started, 1)
                measured_times[f"cpu run {job[0]}/{job[3]}"] = round(cpu["run"], 1)
            results[index] = res

    def build_task(key, build_jobs):
        started = time.monotonic()
        cpu = {}
        try:
            ok = build(key[0], folders[key], key[1], instrumented(key), build_jobs, cpu=cpu)
        except OSError as exc:
            # A bench file removed or renamed while the runner works.
            out_dir(*key).mkdir(parents=True, exist_ok=True)
            (out_dir(*key) / "build.log").write_text(f"build could not start: {exc}\n")
            ok = False
        with lock:
            if "build" in cpu:
                measured_times[f"build {key[0]}/{key[1]}"] = round(time.monotonic() - started, 1)
                measured_times[f"cpu build {key[0]}/{key[1]}"] = round(cpu["build"], 1)
            built[key] = ok
            for index in pending[key]:
                job = jobs[index]
                push((0, -times.get(f"run {job[0]}/{job[3]}", 0.0)), lambda i=index: run_task(i))

    costs = {key: times.get(f"build {key[0]}/{key[1]}", 60.0) + sum(
        times.get(f"run {jobs[i][0]}/{jobs[i][3]}", 1.0) for i in pending[key]) for key in pending}
    # A build that alone takes a good part of one worker's share would end
    # last with one compile job: it gets two.
    share = sum(costs.values()) / max(1, n_workers)
    with lock:
        for key, cost in costs.items():
            long_build = (n_workers > 1
                          and times.get(f"build {key[0]}/{key[1]}", 0.0) >= 0.3 * share)
            push((1, -cost), lambda k=key, j=2 if long_build else 1: build_task(k, j))

    def worker():
        while True:
            with lock:
                while not heap and state["outstanding"]:
                    lock.wait()
                if not heap:
                    return
                _, _, task = heapq.heappop(heap)
            try:
                task()
            finally:
                with lock:
                    state["outstanding"] -= 1
                    lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, n_workers))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    BUILD.mkdir(parents=True, exist_ok=True)
    old = {}
    if TIMES.exists():
        try:
            old = json.loads(TIMES.read_text())
        except ValueError:
            old = {}
    old.update(measured_times)
    TIMES.write_text(json.dumps(old, indent=0, sort_keys=True))
    return results, built


def main():
    if sys.argv[1:] == ["--save-times"]:
        save_times()
        return 0
    filters = sys.argv[1:]
    started = time.monotonic()
    known = read_known()
    jobs = read_jobs(filters)
    if not jobs:
        print("no bench matched")
        print("0 passed, 1 failed")
        return 1
    results, _ = execute(jobs)
    passed = failed = known_fail = 0
    for index, (name, _, variant, run_name, _) in enumerate(jobs):
        ok, log, measures = results.get(index, (False, out_dir(name, variant) / "build.log", []))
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
    print(f"bench time {time.monotonic() - started:.0f} s, {len(jobs)} runs, "
          f"coverage data {'kept' if coverage_on() else 'off'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
