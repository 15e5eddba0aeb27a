#!/usr/bin/env python3
"""Run every SymbiYosys proof in formal/, one task at a time per worker.

Prints one line per proof with the engine's verdict and ends with
'N passed, N failed'; exits non-zero on a failed, undecided or timed-out
proof and on a missing tool. Work folders go in build/formal/.
"""
import concurrent.futures as cf
import importlib.util
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
WORK = ROOT / "build" / "formal"
TOOLS = ["sby", "yosys", "yosys-smtbmc", "yices-smt2"]
TASK_TIMEOUT_S = 240


def workers():
    """One proof per core this process may use (what nproc prints), as the
    bench runner counts them."""
    spec = importlib.util.spec_from_file_location("run_benches", ROOT / "tests" / "run_benches.py")
    benches = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(benches)
    return benches.cores()


def tasks():
    for sby in sorted(FORMAL.glob("*.sby")):
        out = subprocess.run(["sby", "--dumptasks", sby.name], cwd=FORMAL,
                             capture_output=True, text=True, check=True).stdout
        names = out.split() or [""]
        for task in names:
            yield sby, task


def depth_of(sby):
    found = re.search(r"^depth\s+(\d+)", sby.read_text(), re.M)
    return found.group(1) if found else "?"


def prove(job):
    sby, task = job
    name = f"{sby.stem}/{task}" if task else sby.stem
    # One work folder per task, so that tasks of one file share no state.
    workdir = WORK / (f"{sby.stem}_{task}" if task else sby.stem)
    cmd = ["sby", "-f", "-d", str(workdir), sby.name]
    if task:
        cmd.append(task)
    start = time.monotonic()
    try:
        res = subprocess.run(cmd, cwd=FORMAL, capture_output=True, text=True,
                             timeout=TASK_TIMEOUT_S, env={**os.environ, "TMPDIR": "/tmp"})
        text = res.stdout + res.stderr
    except subprocess.TimeoutExpired:
        return name, False, f"TIMEOUT after {TASK_TIMEOUT_S} s"
    seconds = time.monotonic() - start
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", text)
    status = done.group(1) if done else "ERROR"
    engines = sorted(set(re.findall(r"returned (\w+) for (\w+)", text)))
    verdict = ", ".join(f"{kind} {result}" for result, kind in engines) or "no engine verdict"
    failed = sorted(set(re.findall(r"Assert failed in \S+: (\S+)", text)))
    smt = workdir / "model" / "design_smt2.smt2"
    asserts = smt.read_text().count("yosys-smt2-assert ") if smt.exists() else 0
    ok = status == "PASS" and res.returncode == 0 and asserts > 0
    if "successful proof by k-induction" in text:
        steps = text.count("Trying induction in step")
        how = f"proved by k-induction ({verdict}, induction closed in {steps} steps)"
    else:
        how = f"{status} ({verdict})"
    detail = f"{how}; {asserts} assertions, basecase depth {depth_of(sby)}, {seconds:.1f} s"
    if asserts == 0 and status == "PASS":
        detail += "; no assertion in the model"
    if failed:
        detail += "; failing: " + " ".join(failed)
    if not ok:
        detail += f"; log {workdir.relative_to(ROOT)}/logfile.txt"
    return name, ok, detail


def main():
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        for tool in missing:
            print(f"FAIL missing tool: {tool}")
        print(f"0 passed, {len(missing)} failed")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    jobs = list(tasks())
    if not jobs:
        print("FAIL no proof found in formal/")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    with cf.ThreadPoolExecutor(workers()) as pool:
        for name, ok, detail in pool.map(prove, jobs):
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
