#!/usr/bin/env python3
"""List the lines of a block's RTL units on which a one-line fault may be
planted, one 'file:line' per line, in file-list order.

Usage: eligible_lines.py [FILE_LIST [--exclude FILE ...]]
Units: every file of FILE_LIST, by default rtl/sojourn_puf.f (the controller:
rtl/puf_*.sv and rtl/sojourn_puf.sv); a companion block names its own list
(rtl/health/puf_health.f, rtl/keygen/puf_keygen.f) and excludes the shared
files that belong to the controller's draw (rtl/puf_ram_1r1w.sv).
A line is eligible when it holds logic that runs in operation: a continuous or
procedural assignment, a flop update, a condition, a case item or selector, a
loop header of combinational logic, or a continuation line of one of these.
Not eligible: comments and blank lines; module headers, parameter and port
lists; declarations (logic, localparam, typedef and enum bodies, struct-typed
signals); instance headers and their port connections; begin, end, else,
endcase and block openers with no condition of their own (always_comb,
always_ff @(...)); elaboration-time generate conditions and their $error
checks, which only select an implementation or stop elaboration.
"""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent

DECL_START = re.compile(
    r"^(logic|bit|int|input|output|inout|parameter|localparam|typedef|import|genvar|"
    r"puf_\w+_[te]|\w+_state_e|\w+_e|\w+_t)\b")
STRUCTURAL = re.compile(
    r"^(begin|end|else|end\s+else|end\s+else\s+begin|else\s+begin|endcase|endmodule|"
    r"endpackage|endfunction|endgenerate|always_comb\s+begin|"
    r"always_ff\s+@\(.*\)\s+begin|end\s*:\s*\w+|end\s+else\s+begin\s*:\s*gen_\w+)\s*$")


def strip_comments(text):
    """Remove // and /* */ comments, keeping line numbering."""
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    return [re.sub(r"//.*", "", line).rstrip() for line in text.split("\n")]


def eligible(path):
    lines = strip_comments(path.read_text())
    out = []
    skip_until = None  # regex that closes the construct being skipped
    for index, raw in enumerate(lines):
        number = index + 1
        line = raw.strip()
        if not line:
            continue
        if skip_until is not None:
            if skip_until.search(line):
                skip_until = None
            continue
        # Module or package header with its parameter and port lists.
        if re.match(r"^(module|package)\b", line):
            if not line.endswith(";"):
                skip_until = re.compile(r"^\);")
            continue
        # Type declarations, enum and struct bodies included.
        if line.startswith("typedef"):
            if not line.endswith(";"):
                skip_until = re.compile(r"^}.*;$")
            continue
        # Elaboration-time generate conditions: parameter checks and the
        # choice between implementations, with the check's $error.
        joined = " ".join(l.strip() for l in lines[index:index + 3])
        if re.match(r"^(end\s+else\s+)?(if|for)\s*\(", line) and \
                re.match(r"^[^;]*begin\s*:\s*gen_\w+", joined):
            if "gen_" not in line:
                skip_until = re.compile(r"begin\s*:\s*gen_\w+")
            continue
        if line.startswith("$error"):
            continue
        # Instance header and its port connections, up to ');'.
        if re.match(r"^\w+\s*(#\s*\(|\w+\s*\()", line) and not re.match(
                r"^(assign|if|case|unique|for|always\w*)\b", line):
            skip_until = re.compile(r"^\);")
            continue
        # Declarations: signals, parameters, genvars, struct- and enum-typed
        # signals (a type name followed by a signal name).
        if DECL_START.match(line) or re.match(r"^\w+\s+(\[[^]]*\]\s*)*\w+(\[[^]]*\])?\s*;$",
                                               line) and not line.startswith(("assign", "return")):
            if not line.endswith(";"):
                skip_until = re.compile(r";$")
            continue
        if STRUCTURAL.match(line):
            continue
        # Punctuation only: closers of a case selector or an assignment pattern.
        if re.match(r"^[(){}\[\];,]+$", line):
            continue
        out.append(number)
    return out


def main():
    args = sys.argv[1:]
    flist = args.pop(0) if args and args[0] != "--exclude" else "rtl/sojourn_puf.f"
    excluded = set(args[1:]) if args[:1] == ["--exclude"] else set()
    if args and args[0] != "--exclude":
        raise SystemExit(__doc__)
    files = [l.strip() for l in (ROOT / flist).read_text().splitlines()
             if l.strip() and not l.startswith("#") and l.strip() not in excluded]
    for rel in files:
        for number in eligible(ROOT / rel):
            print(f"{rel}:{number}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
