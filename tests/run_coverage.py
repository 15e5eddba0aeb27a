#!/usr/bin/env python3
"""Coverage of each block's RTL over its own benches (make coverage).

For every block of run_benches.BLOCKS whose file list exists: the runs of its
bench folders, built by run_benches with line, branch, expression and FSM
coverage and the block's cover modules (tests/cover[/<block>]). The data files
that make test left are merged when they belong to the current build of the
current sources and to a finished run; every other variant is built and run
here. Per block it prints line, branch, expression, FSM state and arc figures
and the cover points hit, each unhit point with its recorded reason
(misses.txt; a miss stays in the figures), and checks line and branch against
90 %, expressions against 90 % and every cover point hit (exclusions.txt
applied, each with its reason). Results in build/cov/<block>/.
Arguments: bench name filters; --block NAME (repeatable); --jobs N;
--merge-only (merge what is there, a missing data file fails).
"""
import argparse
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_benches as rb  # noqa: E402

ROOT = rb.ROOT
COV = ROOT / "build" / "cov"
# Targets of the requirements: line, branch and expression points per block.
TARGETS = {"line": 90.0, "branch": 90.0, "expr": 90.0}
KINDS = ("line", "branch", "expr", "fsm_state", "fsm_arc")
POINT = re.compile(r"^C '(.*)' (\d+)$")
ENTRY = re.compile(r'^(\S+?):(\d+)(?::(\d+))? (line|branch|expr|fsm_state|fsm_arc|user) '
                   r'(.+?) "([^"]+)" (\S.*)$')
# Inputs of the builds and runs besides the bench folders; a change while the
# coverage runs would merge points of two versions of a file.
SOURCE_DIRS = ["rtl", "rtl/checkers", "rtl/sha256", "rtl/sha256/checkers", "tests/tb/common", "tests/model", "tests/cover"]


def source_digests(folders, blocks):
    digests = {}
    chosen = [rb.BLOCKS[b] for b in blocks]
    dirs = [ROOT / d for d in SOURCE_DIRS] + [ROOT / b[1] for b in chosen]
    dirs += [(ROOT / b[0]).parent for b in chosen]
    dirs += [(ROOT / b[0]).parent / "checkers" for b in chosen]
    for folder in sorted(set(dirs)) + list(folders):
        for path in sorted(folder.glob("*")):
            if path.is_file():
                digests[str(path.relative_to(ROOT))] = hashlib.sha1(path.read_bytes()).hexdigest()
    return digests


def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def make_key(fields):
    return "".join(f"\x01{k}\x02{v}" for k, v in fields.items())


def kind_of(fields):
    page = fields.get("page", "")
    for kind in KINDS:
        if page.startswith(f"v_{kind}/"):
            return kind
    return fields.get("t", "")


def normalize(fields):
    """One key per source point: drop the parameter suffix of the module and
    the instance path, so that every configuration and instance of a module
    adds to the same point. Covergroup keys are already per type."""
    if fields.get("t") == "covergroup":
        return fields
    kind, _, module = fields.get("page", "").partition("/")
    base = module.split("__")[0]
    fields = dict(fields)
    fields["page"] = f"{kind}/{base}"
    label = fields.get("h", "").split(".")[-1] if fields.get("t") == "user" else ""
    fields["h"] = f"{base}.{label}" if label else base
    return fields


def read_dat(path, errors):
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        m = POINT.match(line)
        if not m:
            errors.append(f"{path.relative_to(ROOT)}:{number}: unparsed line")
            continue
        points[m.group(1)] = points.get(m.group(1), 0) + int(m.group(2))
    return points


def write_dat(path, points):
    with open(path, "w") as f:
        f.write("# SystemC::Coverage-3\n")
        for key, count in points.items():
            f.write(f"C '{key}' {count}\n")


def read_entries(path, errors):
    """'<file>:<line>[:<column>] <type> <point> "<source text>" <reason>' lines.
    The source text must stand on that line, so that an entry whose line has
    moved fails instead of naming another point."""
    entries = []
    if not path.exists():
        return entries
    rel = path.relative_to(ROOT)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        m = ENTRY.match(line)
        if not m:
            errors.append(f"{rel}:{number}: needs file:line type point \"text\" reason")
            continue
        source = ROOT / m.group(1)
        lines = source.read_text().splitlines() if source.exists() else []
        row = int(m.group(2))
        if row > len(lines) or m.group(6) not in lines[row - 1]:
            errors.append(f"{rel}:{number}: {m.group(1)}:{row} does not read {m.group(6)!r}")
            continue
        entries.append({"where": f"{rel}:{number}", "file": m.group(1), "line": m.group(2),
                        "column": m.group(3), "kind": m.group(4), "point": m.group(5),
                        "reason": m.group(7)})
    return entries


def matches(fields, entry):
    point = fields.get("o", "") if entry["kind"] != "user" else fields.get("h", "")
    return (fields.get("f") == entry["file"] and fields.get("l") == entry["line"]
            and kind_of(fields) == entry["kind"]
            and (point == entry["point"] or point.endswith("." + entry["point"]))
            and (entry["column"] is None or fields.get("n") == entry["column"]))


def block_rtl(rtl_f):
    """The block's RTL files (its file list, nested lists followed)."""
    return set(rb.build_files(ROOT / rtl_f))


def summary(dat):
    text = subprocess.run(["verilator_coverage", "--report", "summary", str(dat)], cwd=ROOT,
                          capture_output=True, text=True).stdout
    figures = {}
    for kind, pct, hit, total in re.findall(r"(\w+)\s*: ([\d.]+)% \(\s*(\d+)/\s*(\d+)\)", text):
        figures[kind] = (float(pct), int(hit), int(total))
    return figures


def job_block(job):
    rel = str(job[1].relative_to(ROOT))
    for block, (_, _, dirs) in rb.BLOCKS.items():
        if any(rel == d or rel.startswith(d + "/") for d in dirs):
            return block
    return None


# Blocks whose coverage is measured and printed but not yet held to the
# targets, each with its reason (README known issues).
UNGATED = {
    "selftest": "no test plan cover points written yet",
    "link": "no test plan cover points written yet",
    "auth": "no test plan cover points written yet",
}


def report_block(block, jobs, known, passed_runs, checks):
    rtl_f, cover_dir, _ = rb.BLOCKS[block]
    out = COV / block
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    errors = []
    merged = {}
    used_runs = 0
    for job in jobs:
        key = f"{job[0]}/{job[3]}"
        dat = rb.dat_path(job[0], job[2], job[3])
        if key not in passed_runs and key not in known:
            continue
        if not dat.exists():
            # A run that fails as listed may stop before writing its data.
            if key in passed_runs:
                errors.append(f"{key}: no coverage data file")
            continue
        used_runs += 1
        for point, count in read_dat(dat, errors).items():
            norm = make_key(normalize(parse_key(point)))
            merged[norm] = merged.get(norm, 0) + count
    write_dat(out / "merged.dat", merged)
    rtl_files = block_rtl(rtl_f)
    cover_path = ROOT / cover_dir
    exclusions = read_entries(cover_path / "exclusions.txt", errors)
    misses = read_entries(cover_path / "misses.txt", errors)
    used = set()
    rtl = {}
    for key, count in merged.items():
        fields = parse_key(key)
        if kind_of(fields) not in KINDS or fields.get("f") not in rtl_files:
            continue
        hits = [e for e in exclusions if matches(fields, e)]
        used.update(e["where"] for e in hits)
        if not hits:
            rtl[key] = count
    for entry in exclusions:
        if entry["where"] not in used:
            errors.append(f"{entry['where']}: matches no coverage point")
    rtl_dat = out / "rtl.dat"
    write_dat(rtl_dat, rtl)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"),
                    "--annotate-points", str(rtl_dat)], cwd=ROOT, capture_output=True,
                   check=False)
    tool = summary(rtl_dat)
    print(f"== {block}: {used_runs} runs merged, {len(exclusions)} exclusions")
    figures = {}
    for kind in KINDS:
        points = [(k, c) for k, c in rtl.items() if kind_of(parse_key(k)) == kind]
        hit = sum(1 for _, c in points if c > 0)
        figures[kind] = (hit, len(points))
        if kind in tool and tool[kind][1:] != (hit, len(points)):
            errors.append(f"{block} {kind}: verilator_coverage counts {tool[kind][1]}/"
                          f"{tool[kind][2]}, the data {hit}/{len(points)}")
        pct = 100.0 * hit / len(points) if points else 0.0
        target = TARGETS.get(kind)
        text = f"{block} {kind} coverage: {pct:.1f} % ({hit}/{len(points)} points)"
        if target is not None:
            text += f", target {target:.0f} %"
        elif not points:
            text += ", Verilator found no FSM in this block's RTL"
        print(text)
        if target is not None:
            checks.append((bool(points) and pct >= target,
                           f"{block} {kind} coverage {pct:.1f} % >= {target:.0f} %"))
    # Every miss, with its recorded reason.
    noted = set()
    for key, count in sorted(rtl.items(), key=lambda kv: (parse_key(kv[0]).get("f", ""),
                                                          int(parse_key(kv[0]).get("l", 0)))):
        if count:
            continue
        fields = parse_key(key)
        reasons = [e for e in misses if matches(fields, e)]
        noted.update(e["where"] for e in reasons)
        reason = reasons[0]["reason"] if reasons else "no reason recorded"
        print(f"  miss {fields['f']}:{fields['l']}:{fields.get('n', '')} {kind_of(fields)} "
              f"{fields.get('o', '')!s} -- {reason}")
    # Cover points of the block's cover modules: every bin and cover property.
    cover = []
    for key, count in merged.items():
        fields = parse_key(key)
        path = pathlib.Path(fields.get("f", ""))
        if (fields.get("t") in ("user", "covergroup") and path.suffix == ".sv"
                and str(path.parent) == cover_dir):
            cover.append((fields["h"], count, fields))
    missed = sorted((name, fields) for name, count, fields in cover if count == 0)
    print(f"{block} cover points: {len(cover) - len(missed)}/{len(cover)} hit")
    for name, fields in missed:
        reasons = [e for e in misses if e["kind"] == "user" and matches(fields, e)]
        noted.update(e["where"] for e in reasons)
        reason = reasons[0]["reason"] if reasons else "no reason recorded"
        print(f"  unhit cover point {name} -- {reason}")
    if not (cover_path / "cover.f").exists():
        errors.append(f"{block}: no cover modules ({cover_dir}/cover.f), no test plan points")
    checks.append((bool(cover) and not missed,
                   f"{block} cover points {len(cover) - len(missed)}/{len(cover)} hit"))
    for entry in misses:
        if entry["where"] not in noted:
            errors.append(f"{entry['where']}: names no missed point")
    for error in errors:
        checks.append((False, error))
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("filters", nargs="*")
    parser.add_argument("--block", action="append", choices=sorted(rb.BLOCKS))
    parser.add_argument("--jobs", type=int, default=0)
    parser.add_argument("--merge-only", action="store_true")
    args = parser.parse_args()
    started = time.monotonic()
    known = rb.read_known()
    blocks = [b for b in (args.block or rb.BLOCKS) if (ROOT / rb.BLOCKS[b][0]).exists()]
    jobs = [j for j in rb.read_jobs(args.filters) if job_block(j) in blocks]
    checks = []  # (ok, text)
    if not jobs:
        checks.append((False, "no bench matched"))
    folders = sorted({job[1] for job in jobs})
    digests = source_digests(folders, blocks)

    current = {}

    def reusable(job):
        """The run's recorded verdict and data belong to the current sources."""
        variant = (job[0], job[2])
        if variant not in current:
            current[variant] = rb.current_stamp(job[0], job[1], job[2], coverage=True)
        if rb.build_stamp(*variant) != current[variant]:
            return False
        verdict = rb.run_result(job[0], job[2], job[3], job[4])
        return verdict is not None and (not verdict or rb.dat_path(*variant, job[3]).exists())

    reused = sum(1 for job in jobs if reusable(job))
    print(f"{len(jobs)} runs of {len(blocks)} blocks, {reused} with data of the current build")
    if not args.merge_only and reused < len(jobs):
        _, built = rb.execute(jobs, n_workers=args.jobs or None, coverage=True, skip=reusable)
        for (name, variant), ok in sorted(built.items()):
            checks.append((ok, f"build {name}/{variant}"
                           + ("" if ok else f" log build/sim/{name}/{variant}/build.log")))
    passed_runs = set()
    for job in jobs:
        key = f"{job[0]}/{job[3]}"
        verdict = rb.run_result(job[0], job[2], job[3], job[4])
        log = rb.out_dir(job[0], job[2]) / f"{job[3]}.log"
        if verdict:
            passed_runs.add(key)
        elif key in known:
            print(f"KNOWN {key} ({known[key]})")
            continue
        checks.append((bool(verdict), f"run {key}" + (
            "" if verdict else (" no result of the current build" if verdict is None
                                else f" log {log.relative_to(ROOT)}"))))

    table = {}
    for block in blocks:
        block_checks = [] if block in UNGATED else checks
        table[block] = report_block(block, [j for j in jobs if job_block(j) == block], known,
                                    passed_runs, block_checks)
        if block in UNGATED:
            print(f"{block}: figures measured, not checked against the targets: {UNGATED[block]}")
            for ok, text in block_checks:
                print(f"  {'met' if ok else 'unmet'}: {text}")
    print("block: line, branch, expression, FSM states, FSM arcs (hit/points)")
    for block, figures in table.items():
        print(f"  {block}: " + ", ".join(f"{figures[k][0]}/{figures[k][1]}" for k in KINDS))
    if not args.merge_only:
        now = source_digests(folders, blocks)
        changed = sorted(p for p in set(digests) | set(now) if digests.get(p) != now.get(p))
        if changed:
            checks.append((False, "sources changed while the coverage ran: "
                           + ", ".join(changed[:8])))
    for ok, text in checks:
        if not ok or not text.startswith("run "):
            print(f"{'PASS' if ok else 'FAIL'} {text}")
    print(f"runs passed: {sum(1 for ok, t in checks if ok and t.startswith('run '))}")
    failed = sum(1 for ok, _ in checks if not ok)
    print(f"run time {time.monotonic() - started:.0f} s")
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
