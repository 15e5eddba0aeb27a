#!/usr/bin/env python3
"""Gate-level checks of each block's synthesized netlist (make gate).

Per block (controller, health, keygen, selftest; --block to choose), on the
netlist given by --netlist, or else found in --flow-dir, in the block's make
pnr-* folder, or else made by the OpenROAD flow's synth step in build/gate/<block>/synth
(re-run when an RTL file of the block is newer than its netlist):
- structure: every flop cell is listed; a flop with an asynchronous reset
  must have one of RESETN/SETN driven by rst_ni (through buffers) and the
  other tied high; a flop without reset must match a line of the block's
  no_reset.txt, each with its reason (RAM arrays); a latch fails;
- Icarus, asap7 cell models, every flop unknown at time 0: with reset low,
  every flop with an asynchronous reset holds a known value, every output is
  known, and after reset an ID read over Wishbone answers the ID register;
  flops without reset that are still unknown are listed with their reason;
- probes on copies of the netlist (never the netlist itself): the reset of
  the block's probe flop cut (its reset pin tied high) and the flop replaced
  by one without reset must each be caught by the checks above;
- Verilator: Yosys turns the cells into logic from their Liberty functions
  and flattens the netlist; the block's top bench runs the runs of
  tests/tb/gate/<block>/gate_runs.txt against its C model from random initial
  state, with a shell that checks the bench's parameters against the RTL
  defaults the netlist was synthesized at.
A missing netlist, tool, cell file or report, a parse failure or a crash is a
failure. Exit 0 only if every check passes.
"""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
GATE = ROOT / "tests" / "tb" / "gate"
BUILD = ROOT / "build" / "gate"
sys.path.insert(0, str(ROOT / "tests"))
import run_benches as rb  # noqa: E402

# Per block: top module, RTL file list, OpenROAD settings, folder of make
# pnr-*, ID register address and value, the probe flop (a control flop whose
# reset the probes cut), and the top bench's build file at the netlist's
# parameters (its RTL and checkers are left out and the netlist put in).
BLOCKS = {
    "controller": dict(top="sojourn_puf", rtl_f="rtl/sojourn_puf.f", config="flow/config.mk",
                       pnr="build/pnr", id_addr=0x000, id_value=0x5350_0100,
                       probe="u_csr.csr_irq_done_q", bench_f="tests/tb/top/build_n64.f"),
    "health": dict(top="puf_health", rtl_f="rtl/health/puf_health.f",
                   config="flow/health/config.mk", pnr="build/health_pnr", id_addr=0x00,
                   id_value=0x5048_0100, probe="u_alarm.alarm_csr_cause_o[0]",
                   bench_f="tests/tb/health/top/build_main.f"),
    "keygen": dict(top="puf_keygen", rtl_f="rtl/keygen/puf_keygen.f",
                   config="flow/keygen/config.mk", pnr="build/keygen_pnr", id_addr=0x000,
                   id_value=0x4B47_0100, probe="u_csr.csr_irq_status_q[0]",
                   bench_f="tests/tb/keygen/top/build_r5.f"),
    "selftest": dict(top="puf_selftest", rtl_f="rtl/selftest/puf_selftest.f",
                     config="flow/selftest/config.mk", pnr="build/selftest_pnr",
                     id_addr=0x000, id_value=0x5354_0100, probe="u_seq.seq_mux_owner_o",
                     bench_f="tests/tb/selftest/top/build_n64.f"),
}
# The synthesized netlist of the flow (older and newer names) and the routed one.
SYNTH_NETLISTS = ["1_2_yosys.v", "1_synth.v"]
ROUTED_NETLIST = "6_final.v"
LIBERTY = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
]
# The benches' flags without -Irtl, so that no RTL module is found by name
# in place of the netlist.
VERILATOR_FLAGS = [f for f in rb.VERILATOR_FLAGS if f != "-Irtl"]
RUN_TIMEOUT_S = 900
CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.M | re.S)
PIN = re.compile(r"\.(\w+)\(\s*([^()]*?)\s*\)")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)


def passed(text, rc):
    return (rc == 0 and re.search(r"^.*TEST PASSED", text, re.M) is not None
            and re.search(r"TEST FAILED|%Error", text) is None)


def call(cmd, log, env=None, timeout=None, cwd=ROOT):
    """Runs cmd; returns (rc, text), text also in log."""
    try:
        res = subprocess.run(cmd, cwd=cwd, capture_output=True, text=True,
                             env=env, timeout=timeout)
        rc, text = res.returncode, res.stdout + res.stderr
    except FileNotFoundError as exc:
        rc, text = 127, f"{exc}\n"
    except subprocess.TimeoutExpired as exc:
        rc, text = -1, f"{exc.stdout or ''}\nwall-clock time-out\n"
    log.write_text(text)
    return rc, text


def clean_name(name):
    return name[1:] if name.startswith("\\") else name


class Netlist:
    """Ports, cells and flops of a flat Yosys netlist of asap7 cells."""

    def __init__(self, path):
        self.path = path
        self.text = path.read_text()
        header = self.text.split(";", 1)[0]
        m = re.search(r"^module\s+(\S+)\s*\(", header, re.M)
        if not m or self.text.count("\nmodule ") + self.text.startswith("module ") > 1:
            raise ValueError(f"{path}: not one flat module")
        self.top = m.group(1)
        body = self.text[len(header):]
        self.ports = [(d, int(hi) if hi else None, int(lo) if lo else None, clean_name(n))
                      for d, hi, lo, n in PORT.findall(body)]
        self.cells = []
        for ctype, inst, pins in CELL.findall(body):
            if ctype in ("module", "input", "output", "inout", "wire", "assign", "reg"):
                continue
            self.cells.append((ctype, inst, dict(PIN.findall(pins))))
        if not self.ports or not self.cells:
            raise ValueError(f"{path}: no ports or no cells parsed")


def is_flop(ctype):
    return ctype.startswith(("DFF", "SDF", "ASYNC_DFF"))


def is_latch(ctype):
    return ctype.startswith(("DHL", "DLL", "ICG"))


def read_no_reset(block, errors, kind="no_reset"):
    """'<kind> <instance pattern> <reason>' lines of the block's no_reset.txt:
    kind no_reset, a flop without reset; kind from_ram, a flop with reset that
    may turn unknown after reset because it loads an unwritten RAM row. The
    pattern is a regular expression matched against the whole instance name."""
    path = GATE / block / "no_reset.txt"
    entries = []
    if not path.exists():
        errors.append(f"{path.relative_to(ROOT)} missing")
        return entries
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(" ", 2)
        if len(fields) < 3 or fields[0] not in ("no_reset", "from_ram"):
            errors.append(f"{path.relative_to(ROOT)}:{number}: needs kind, pattern and reason")
            continue
        if fields[0] == kind:
            entries.append((re.compile(fields[1]), fields[2].strip(), number))
    return entries


def reset_and_tie_nets(netlist):
    """(nets driven by rst_ni through buffers, nets tied high)."""
    reset_nets = {"rst_ni"}
    tie_high = {"1'h1", "1'b1"}
    changed = True
    drivers = {}
    for ctype, inst, pins in netlist.cells:
        if ctype.startswith("TIEHI"):
            tie_high.add(pins.get("H", ""))
        if ctype.startswith(("BUFx", "HB")):
            drivers.setdefault(pins.get("A", ""), []).append(pins.get("Y", ""))
    while changed:
        changed = False
        for net in list(reset_nets):
            for out in drivers.get(net, []):
                if out not in reset_nets:
                    reset_nets.add(out)
                    changed = True
    return reset_nets, tie_high


def structure(netlist, block):
    """(failures, flops with reset, flops without reset and their reasons, text)."""
    failures, lines = [], []
    reset_nets, tie_high = reset_and_tie_nets(netlist)
    with_reset, without_reset = [], []
    no_reset = read_no_reset(block, failures, "no_reset")
    used = {}
    for ctype, inst, pins in netlist.cells:
        name = clean_name(inst)
        if is_latch(ctype):
            failures.append(f"latch or clock gate {ctype} {name}")
            continue
        if not is_flop(ctype):
            continue
        if "RESETN" in pins or "SETN" in pins:
            resetn, setn = pins.get("RESETN", ""), pins.get("SETN", "")
            if resetn in reset_nets and setn in tie_high:
                with_reset.append((inst, ctype, pins, 0))
            elif setn in reset_nets and resetn in tie_high:
                with_reset.append((inst, ctype, pins, 1))
            else:
                failures.append(f"flop {name}: RESETN {resetn or '-'} SETN {setn or '-'}, "
                                "not one driven by rst_ni and the other tied high")
                # Still a flop meant to have a reset: the simulation checks it too.
                with_reset.append((inst, ctype, pins, None))
            continue
        reasons = [(p, r, n) for p, r, n in no_reset if p.fullmatch(name)]
        if not reasons:
            failures.append(f"flop {name} ({ctype}) has no reset and is not listed in "
                            f"tests/tb/gate/{block}/no_reset.txt")
            # Checked in simulation as a flop that should have a reset.
            with_reset.append((inst, ctype, pins, None))
            continue
        used[reasons[0][2]] = used.get(reasons[0][2], 0) + 1
        without_reset.append((inst, ctype, pins, reasons[0][1]))
    for pattern, reason, number in no_reset:
        count = used.get(number, 0)
        if not count:
            failures.append(f"no_reset.txt:{number}: {pattern.pattern} matches no flop")
        lines.append(f"  no reset: {count} flops {pattern.pattern} -- {reason}")
    lines.insert(0, f"  {len(with_reset)} flops with asynchronous reset, "
                    f"{len(without_reset)} without")
    return failures, with_reset, without_reset, lines


def ref(inst):
    """An instance name in a hierarchical reference (an escaped name ends at a space)."""
    return inst + " " if inst.startswith("\\") else inst


def output_pin(pins):
    for name in ("QN", "Q"):
        if name in pins:
            return name
    return None


def write_reset_bench(netlist, spec, flops_reset, flops_plain, out):
    """Port declarations and instance, and the flop checks, for tb_gate_reset."""
    decl, conns = [], []
    for direction, hi, lo, name in netlist.ports:
        width = f"[{hi}:{lo}] " if hi is not None else ""
        if name in ("clk_i", "rst_ni"):
            conns.append(f"      .{name}({'clk' if name == 'clk_i' else 'rst_n'})")
            continue
        if direction == "input":
            decl.append(f"  reg {width}{name} = '0;")
        else:
            decl.append(f"  wire {width}{name};")
        conns.append(f"      .{name}({name})")
    outputs = [name for direction, _, _, name in netlist.ports if direction == "output"]
    adr = [p for p in netlist.ports if p[3] == "wb_adr_i"]
    text = ["// Generated by tests/tb/gate/run_gate.py from " + netlist.path.name, *decl,
            f"  localparam logic [31:0] ID_ADDR = 32'h{spec['id_addr']:x};",
            f"  localparam logic [31:0] ID_VALUE = 32'h{spec['id_value']:08x};",
            f"  {netlist.top} u_dut (", ",\n".join(conns), "  );",
            "  task automatic check_outputs(input [255:0] where);",
            "    begin"]
    for name in outputs:
        text.append(f"      if (^{name} === 1'bx) begin\n"
                    f"        $display(\"TEST FAILED output {name} unknown %0s: %b\", where, {name});\n"
                    "        errors = errors + 1;\n      end")
    text += ["    end", "  endtask", "  task automatic check_flops(input [255:0] where);",
             "    begin"]
    for inst, _, pins, _ in flops_reset:
        pin = output_pin(pins)
        name = clean_name(inst).replace('"', "")
        text.append(f"      if (u_dut.{ref(inst)}.{pin} === 1'bx)\n"
                    f"        $display(\"FLOP_X %0s {name}\", where);")
    text += ["    end", "  endtask", "  task automatic list_plain(input [255:0] where);",
             "    integer unknown;", "    begin", "      unknown = 0;"]
    for inst, _, pins, _ in flops_plain:
        text.append(f"      if (u_dut.{ref(inst)}.{output_pin(pins)} === 1'bx) unknown = unknown + 1;")
    text += ["      $display(\"flops without reset unknown %0s: %0d of " + str(len(flops_plain))
             + "\", where, unknown);", "    end", "  endtask"]
    if adr:
        text.append(f"  localparam int ADR_W = {adr[0][1] + 1};")
    (out / "gate_ports.svh").write_text("\n".join(text) + "\n")


def check_reset(netlist, spec, block, flops_reset, flops_plain, cells, out):
    """(ok, log, lines): the Icarus reset bench; a flop with reset unknown in
    reset fails, one unknown later must be a listed from_ram flop."""
    write_reset_bench(netlist, spec, flops_reset, flops_plain, out)
    vvp = out / "gate_reset.vvp"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    rc, _ = call(["iverilog", "-g2012", "-I", str(out), "-o", str(vvp),
                  str(GATE / "tb_gate_reset.sv"), str(netlist.path), *map(str, models)],
                 out / "gate_reset_build.log")
    if rc != 0 or not vvp.exists():
        return False, out / "gate_reset_build.log", ["  reset bench build failed"]
    rc, text = call(["vvp", "-n", str(vvp)], out / "gate_reset.log", timeout=RUN_TIMEOUT_S)
    ok = passed(text, rc)
    lines = [f"  {line}" for line in text.splitlines() if line.startswith("flops without")]
    errors = []
    from_ram = read_no_reset(block, errors, "from_ram")
    later = {}
    for where, name in re.findall(r"^FLOP_X (\S+) (\S+)$", text, re.M):
        if where == "in_reset":
            ok = False
            lines.append(f"  flop with reset unknown in reset: {name}")
            continue
        hits = [e for e in from_ram if e[0].fullmatch(name)]
        if not hits:
            ok = False
            lines.append(f"  flop with reset unknown {where}, not a listed from_ram flop: {name}")
            continue
        later.setdefault(hits[0][2], set()).add(name)
    for pattern, reason, number in from_ram:
        lines.append(f"  unknown after reset: {len(later.get(number, ()))} flops "
                     f"{pattern.pattern} -- {reason}")
    for error in errors:
        ok = False
        lines.append(f"  {error}")
    return ok, out / "gate_reset.log", lines


def rtl_params(spec):
    """Parameter names and defaults of the RTL top (the netlist's values)."""
    files = rb.build_files(ROOT / spec["rtl_f"])
    top_file = [f for f in files if pathlib.Path(f).stem == spec["top"]]
    if not top_file:
        raise ValueError(f"no {spec['top']}.sv in {spec['rtl_f']}")
    text = (ROOT / top_file[0]).read_text()
    m = re.search(rf"module\s+{spec['top']}\b(.*?)\)\s*\(", text, re.S)
    header = m.group(1) if m and "#(" in m.group(1) else ""
    return re.findall(r"parameter\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*(\d+)", header)


def write_shell(netlist, spec, out):
    """The block's top with its parameters around the flattened netlist."""
    params = rtl_params(spec)
    ports = []
    for direction, hi, lo, name in netlist.ports:
        width = f"[{hi}:{lo}] " if hi is not None else ""
        ports.append(f"    {direction} logic {width}{name}")
    lines = [f"// Generated by tests/tb/gate/run_gate.py: {spec['top']} around its netlist,",
             "// which is fixed at the RTL defaults.", f"module {spec['top']}"]
    if params:
        lines.append("#(\n" + ",\n".join(f"    parameter int unsigned {n} = {v}"
                                          for n, v in params) + "\n)")
    lines.append("(\n" + ",\n".join(ports) + "\n);")
    if params:
        cond = " || ".join(f"{n} != {v}" for n, v in params)
        lines += ["  initial begin", f"    if ({cond}) begin",
                  "      $display(\"TEST FAILED bench parameters differ from the netlist's\");",
                  "      $fatal(1, \"parameter mismatch\");", "    end", "  end"]
    lines += [f"  {spec['top']}_netlist u_netlist (.*);", "endmodule"]
    path = out / f"gate_{spec['top']}.sv"
    path.write_text("\n".join(lines) + "\n")
    return path


def bench_files(spec, out):
    """The top bench's argument file without the RTL and its checkers (every
    path under rtl/, nested lists included), so that the netlist stands in."""
    words = (ROOT / spec["bench_f"]).read_text().split()
    kept, skip = [], False
    for i, word in enumerate(words):
        if skip:
            skip = False
            continue
        if word == "-f" and i + 1 < len(words) and words[i + 1].startswith("rtl/"):
            skip = True
            continue
        if word.startswith("rtl/"):
            continue
        kept.append(word)
    path = out / "bench_gate.f"
    path.write_text("\n".join(kept) + "\n")
    return path


def build_main(netlist, spec, block, libs, cells, out):
    flat = out / f"{spec['top']}_netlist.v"
    script = [f"read_liberty -ignore_miss_func {lib}" for lib in libs]
    script += [
        f"read_verilog {cells / 'empty.v'}",
        f"read_verilog {netlist.path}",
        f"hierarchy -check -top {netlist.top}",
        "flatten",
        # A cell without a Liberty function would leave its outputs undriven.
        "check -assert",
        "opt_clean -purge",
        f"rename {netlist.top} {spec['top']}_netlist",
        f"write_verilog -noattr {flat}",
    ]
    (out / "to_logic.ys").write_text("\n".join(script) + "\n")
    env = dict(os.environ, TMPDIR="/tmp")
    rc, _ = call(["yosys", "-q", "-l", str(out / "to_logic.log"), str(out / "to_logic.ys")],
                 out / "to_logic.out", env=env)
    if rc != 0 or not flat.exists():
        return False, out / "to_logic.log"
    shell = write_shell(netlist, spec, out)
    bench_f = bench_files(spec, out)
    rc, _ = call(["verilator", *VERILATOR_FLAGS, "--Mdir", str(out / "obj"), "-o", "Vtb",
                  "-f", str(bench_f), str(shell), str(flat)], out / "build.log")
    return rc == 0 and (out / "obj" / "Vtb").exists(), out / "build.log"


def probe_copies(netlist, spec, out):
    """Two copies of the netlist: the probe flop's reset pin tied high, and the
    probe flop replaced by a flop without reset."""
    inst = [c for c in netlist.cells
            if clean_name(c[1]).split("$")[0] == spec["probe"] and is_flop(c[0])]
    if len(inst) != 1:
        return None, f"probe flop {spec['probe']}: {len(inst)} cells"
    ctype, name, pins = inst[0]
    # The reset pin is the one on rst_ni or a buffer of it (hold repair may
    # buffer the reset input); the other is tied high and takes its place.
    reset_nets, _ = reset_and_tie_nets(netlist)
    reset_pin = "RESETN" if pins.get("RESETN") in reset_nets else "SETN"
    other = "SETN" if reset_pin == "RESETN" else "RESETN"
    if pins.get(reset_pin) not in reset_nets or other not in pins:
        return None, f"probe flop {spec['probe']}: no reset pin on rst_ni"
    start = netlist.text.index(f"{ctype} {name} ")
    end = netlist.text.index(");", start) + 2
    cell_text = netlist.text[start:end]
    cut = re.sub(rf"\.{reset_pin}\(\s*{re.escape(ref(pins[reset_pin]))}\s*\)",
                 lambda _: f".{reset_pin}({ref(pins[other])})", cell_text)
    if cut == cell_text:
        return None, f"probe flop {spec['probe']}: its reset connection not found in the netlist"
    plain = (f"DFFHQNx1_ASAP7_75t_R {name} (\n    .CLK({ref(pins['CLK'])}),\n"
             f"    .D({ref(pins['D'])}),\n    .QN({ref(pins['QN'])})\n  );")
    copies = []
    for label, text in (("reset_cut", cut), ("no_reset", plain)):
        folder = out / f"probe_{label}"
        folder.mkdir(parents=True, exist_ok=True)
        path = folder / netlist.path.name
        path.write_text(netlist.text[:start] + text + netlist.text[end:])
        copies.append((label, path, folder))
    return copies, ""


def synth(block, spec, out):
    """The flow's synth step in build/gate/<block>/synth; reused while no RTL
    file of the block or setting is newer than the netlist."""
    folder = out / "synth"
    result = folder / "results" / "asap7" / spec["top"] / "base"
    sources = [ROOT / f for f in rb.build_files(ROOT / spec["rtl_f"])] + [ROOT / spec["config"]]
    for name in SYNTH_NETLISTS:
        path = result / name
        if path.exists() and all(s.stat().st_mtime < path.stat().st_mtime for s in sources):
            return path, None
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    env = dict(os.environ, TMPDIR="/tmp")
    rc, _ = call(["make", "-f", str(pathlib.Path(os.environ["FLOW_HOME"]) / "Makefile"),
                  f"DESIGN_CONFIG={ROOT / spec['config']}", "synth"], out / "synth.log",
                 env=env, cwd=folder, timeout=3600)
    for name in SYNTH_NETLISTS:
        if (result / name).exists() and rc == 0:
            return result / name, None
    return None, out / "synth.log"


def find_netlists(block, spec, args, out):
    """[(label, path or None, log)]: the netlists of the block to check."""
    if args.netlist:
        return [(pathlib.Path(n).name, (ROOT / n).resolve(), None) for n in args.netlist]
    flow_dir = (ROOT / args.flow_dir) if args.flow_dir else ROOT / spec["pnr"]
    result = flow_dir / "results" / "asap7" / spec["top"] / "base"
    found = [(n, result / n, None) for n in SYNTH_NETLISTS if (result / n).exists()][:1]
    if found and (result / ROUTED_NETLIST).exists():
        found.append((ROUTED_NETLIST, result / ROUTED_NETLIST, None))
    if found or args.flow_dir:
        return found or [("netlist", None, None)]
    path, log = synth(block, spec, out)
    return [("synth " + (path.name if path else "netlist"), path, log)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--block", action="append", choices=sorted(BLOCKS))
    parser.add_argument("--flow-dir", help="OpenROAD flow folder of the (one) block")
    parser.add_argument("--netlist", action="append", help="netlist file (repeatable)")
    parser.add_argument("--no-bench", action="store_true",
                        help="structure, reset and probes only")
    args = parser.parse_args()
    flow_home = os.environ.get("FLOW_HOME", "")
    platform = pathlib.Path(flow_home) / "platforms" / "asap7"
    cells = platform / "verilog" / "stdcell"
    libs = [platform / "lib" / "NLDM" / name for name in LIBERTY]
    passes = fails = 0

    def record(ok, what, log=None):
        nonlocal passes, fails
        passes, fails = passes + bool(ok), fails + (not ok)
        where = f" log {log.relative_to(ROOT)}" if log else ""
        print(f"{'PASS' if ok else 'FAIL'} {what}{where}", flush=True)

    missing = [p for p in [cells / "empty.v", *libs] if not p.exists()]
    if not flow_home or missing or not list(cells.glob("*RVT*.v")):
        print(f"FAIL asap7 cell models or Liberty files missing (FLOW_HOME '{flow_home}'): "
              f"{', '.join(map(str, missing)) or 'no *RVT*.v'}")
        print("0 passed, 1 failed")
        return 1
    for block in args.block or BLOCKS:
        spec = BLOCKS[block]
        block_out = BUILD / block
        block_out.mkdir(parents=True, exist_ok=True)
        runs = []
        for line in (GATE / block / "gate_runs.txt").read_text().splitlines():
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                runs.append((fields[0], fields[1:]))
        for label, path, log in find_netlists(block, spec, args, block_out):
            if path is None or not path.exists():
                record(False, f"{block} {label}: no netlist", log)
                continue
            print(f"{block}: netlist {path}", flush=True)
            out = block_out / path.stem
            shutil.rmtree(out, ignore_errors=True)
            out.mkdir(parents=True)
            try:
                netlist = Netlist(path)
            except (ValueError, OSError) as exc:
                record(False, f"{block} {path.name}: {exc}")
                continue
            failures, with_reset, without_reset, lines = structure(netlist, block)
            print("\n".join(lines))
            for failure in failures:
                print(f"  {failure}")
            record(not failures, f"{block} {path.name} flop structure "
                   f"({len(with_reset)} with reset, {len(without_reset)} without, "
                   f"{len(failures)} findings)")
            ok, log, lines = check_reset(netlist, spec, block, with_reset, without_reset, cells,
                                         out)
            print("\n".join(lines[:40]) + ("\n  ..." if len(lines) > 40 else ""))
            record(ok, f"{block} {path.name} gate_reset (Icarus, from unknown state: "
                   "flops with reset, outputs, ID read)", log)
            copies, why = probe_copies(netlist, spec, out)
            if copies is None:
                record(False, f"{block} probe: {why}")
            for probe, copy, folder in copies or []:
                probe_net = Netlist(copy)
                p_fail, p_reset, p_plain, _ = structure(probe_net, block)
                p_ok, p_log, _ = check_reset(probe_net, spec, block, p_reset, p_plain, cells,
                                             folder)
                caught = [w for w, c in (("structure", p_fail), ("simulation", not p_ok)) if c]
                record(bool(caught), f"{block} probe {probe} of {spec['probe']} on a copy: "
                       f"caught by {' and '.join(caught) or 'nothing'}", p_log)
            if args.no_bench:
                continue
            built, log = build_main(netlist, spec, block, libs, cells, out)
            if not built:
                record(False, f"{block} {path.name} top bench build", log)
                fails += len(runs)
                continue
            for run_name, plusargs in runs:
                log = out / f"{run_name}.log"
                rc, text = call([str(out / "obj" / "Vtb"), "+verilator+rand+reset+2", *plusargs],
                                log, timeout=RUN_TIMEOUT_S)
                record(passed(text, rc), f"{block} {path.name} {run_name}", log)
    print(f"{passes} passed, {fails} failed")
    return 1 if fails or not passes else 0


if __name__ == "__main__":
    sys.exit(main())
