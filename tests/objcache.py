#!/usr/bin/env python3
"""Object cache of the Verilator builds: the OBJCACHE command of Verilator's
verilated.mk, which puts it in front of every compile of a build
(`objcache.py c++ <flags> -c ... <source>`).

A compile's key is the compiler, its arguments (the output name left out)
and the content of its source; each entry stored under a key lists every file
the compile read, from the compiler's own dependency output (-MMD), with the
digest of its content, and is used only while every listed file reads the
same. A compile that includes a precompiled header also lists the files of
that header (its .d file). A compile without dependency output, with more than
one source or with options this script does not know is run as it is.

Environment:
  BENCH_OBJCACHE        folder of the cache; unset: every compile runs as it is
  BENCH_OBJCACHE_SCOPE  'shared' (default): only sources outside the build
                        folder, the Verilator run-time library and the benches'
                        C models, which every build compiles the same; 'all':
                        the generated C++ too (planted-fault builds, which
                        differ from the build of the unchanged RTL in one file
                        or a few)
  BENCH_OBJCACHE_STORE  '0': look up only, store nothing
  BENCH_OBJCACHE_LOG    a file: one line per compile is added to it (hit,
                        miss or direct, CPU seconds, source), to see where a
                        build's time goes

A build compiles its precompiled header twice, for the 'fast' and the 'slow'
files, with the same arguments when both are compiled at the same
optimisation: the second is a second name (hard link) of the first
(<header>.key beside each records its key and the files it read).

With scope 'all', a precompiled header whose files all read as in a stored
entry is not compiled: a placeholder stands in its place, and a compile that
misses the cache and would read the placeholder includes the header's source
instead (the same declarations, read as text, the same object).
"""
import hashlib
import json
import os
import pathlib
import resource
import shutil
import subprocess
import sys
import tempfile

VERSION = b"objcache 1"
# Options whose value is the next argument.
VALUE_OPTS = {"-o", "-include", "-x", "-MF", "-MT", "-MQ", "-isystem", "-I", "-D", "-U",
              "-iquote", "-idirafter", "-imacros"}
STUB = b"objcache placeholder of a precompiled header\n"


def digest_file(path):
    h = hashlib.sha1()
    with open(path, "rb") as f:
        for chunk in iter(lambda: f.read(1 << 20), b""):
            h.update(chunk)
    return h.hexdigest()


def parse(args):
    """-> (source, output, depfile, pch_include) or None when not cacheable."""
    if "-c" not in args or "-E" in args or "-S" in args:
        return None
    positional, output, depfile, include = [], None, None, None
    i = 0
    while i < len(args):
        arg = args[i]
        if arg in VALUE_OPTS:
            if i + 1 >= len(args):
                return None
            value = args[i + 1]
            if arg == "-o":
                output = value
            elif arg == "-MF":
                depfile = value
            elif arg == "-include":
                if include is not None:
                    return None
                include = value
            i += 2
            continue
        if not arg.startswith("-"):
            positional.append(arg)
        i += 1
    if len(positional) != 1 or not ("-MMD" in args or "-MD" in args):
        return None
    source = positional[0]
    if output is None:
        output = os.path.splitext(os.path.basename(source))[0] + ".o"
    if depfile is None:
        depfile = os.path.splitext(output)[0] + ".d"
    return source, output, depfile, include


def read_deps(depfile):
    """Files named by a make dependency file (the target left out)."""
    text = pathlib.Path(depfile).read_text().replace("\\\n", " ")
    words = text.split()
    if not words or not words[0].endswith(":"):
        raise ValueError(f"{depfile}: no target")
    deps = []
    for word in words[1:]:
        if word.endswith(":"):
            # A phony target line (-MP) starts; its name is already listed.
            continue
        deps.append(word)
    return deps


def is_pch(args):
    return "-x" in args and args[args.index("-x") + 1] == "c++-header"


def pch_depfile(include):
    """The .d file of the precompiled header of '-include <include>'."""
    return include + ".d"


def key_of(compiler, args, source, output, depfile):
    h = hashlib.sha1(VERSION)
    exe = shutil.which(compiler) or compiler
    try:
        st = os.stat(exe)
        h.update(f"{os.path.realpath(exe)} {st.st_size} {st.st_mtime_ns}".encode())
    except OSError:
        h.update(exe.encode())
    for arg in args:
        h.update(b"\0" + {output: b"<out>", depfile: b"<dep>"}.get(arg, arg.encode()))
    h.update(b"\0" + digest_file(source).encode())
    return h.hexdigest()


def matches(entry_dir):
    try:
        deps = json.loads((entry_dir / "deps.json").read_text())
    except (OSError, ValueError):
        return False
    for path, want in deps:
        try:
            if digest_file(path) != want:
                return False
        except OSError:
            return False
    return True


def write_atomic(path, data):
    path = pathlib.Path(path)
    fd, tmp = tempfile.mkstemp(dir=path.parent or ".", prefix=".objcache.")
    with os.fdopen(fd, "wb") as f:
        f.write(data)
    os.chmod(tmp, 0o644)
    os.replace(tmp, path)


def copy_atomic(src, dst):
    dst = pathlib.Path(dst)
    fd, tmp = tempfile.mkstemp(dir=dst.parent or ".", prefix=".objcache.")
    os.close(fd)
    shutil.copyfile(src, tmp)
    os.chmod(tmp, 0o644)
    os.replace(tmp, dst)


def link_atomic(src, dst):
    """dst as a second name of src (a precompiled header is never written in
    place: its compile removes the old file first)."""
    dst = pathlib.Path(dst)
    tmp = dst.parent / f".objcache.{os.getpid()}.{dst.name}"
    if tmp.exists():
        tmp.unlink()
    os.link(src, tmp)
    os.replace(tmp, dst)


def store(cache, key, deps, output, depfile, keep_object):
    """A new entry: deps.json, the dependency file and, unless it is a
    precompiled header (only its inputs are kept), the object."""
    listed = []
    for path in deps:
        listed.append([path, digest_file(path)])
    base = cache / key
    base.mkdir(parents=True, exist_ok=True)
    name = hashlib.sha1(json.dumps(listed).encode()).hexdigest()
    final = base / name
    if final.exists():
        return
    tmp = pathlib.Path(tempfile.mkdtemp(dir=base, prefix=".new."))
    (tmp / "deps.json").write_text(json.dumps(listed))
    shutil.copyfile(depfile, tmp / "dep")
    if keep_object:
        shutil.copyfile(output, tmp / "obj")
    try:
        os.rename(tmp, final)
    except OSError:
        shutil.rmtree(tmp, ignore_errors=True)


def note(what, source):
    path = os.environ.get("BENCH_OBJCACHE_LOG")
    if path:
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        with open(path, "a") as f:
            f.write(f"{what} {usage.ru_utime + usage.ru_stime:.2f} "
                    f"{os.path.basename(os.getcwd())} {source}\n")


def compile_now(args, source, what="direct"):
    rc = subprocess.call(args)
    note(what, source)
    return rc


def sibling_pch(output):
    """The other precompiled header of the build (fast <-> slow)."""
    for mine, other in ((".fast.gch", ".slow.gch"), (".slow.gch", ".fast.gch")):
        if output.endswith(mine):
            return output[:-len(mine)] + other
    return None


def deps_listed(depfile):
    return [[path, digest_file(path)] for path in read_deps(depfile)]


def reuse_sibling(key, output, depfile):
    """Copies the build's other precompiled header when it was compiled with
    the same key from files that still read the same."""
    other = sibling_pch(output)
    if other is None or not os.path.exists(other + ".key"):
        return False
    try:
        record = json.loads(pathlib.Path(other + ".key").read_text())
        if record["key"] != key or not all(digest_file(p) == d for p, d in record["deps"]):
            return False
        link_atomic(other, output)
        copy_atomic(record["depfile"], depfile)
    except (OSError, ValueError, KeyError):
        return False
    write_atomic(output + ".key", json.dumps(dict(record, depfile=depfile)).encode())
    return True


def main():
    argv = sys.argv[1:]
    if not argv:
        return 2
    cache_dir = os.environ.get("BENCH_OBJCACHE", "")
    parsed = parse(argv[1:]) if cache_dir else None
    if parsed is None:
        return compile_now(argv, argv[-1])
    source, output, depfile, include = parsed
    scope = os.environ.get("BENCH_OBJCACHE_SCOPE", "shared")
    store_on = os.environ.get("BENCH_OBJCACHE_STORE", "1") != "0"
    cwd = os.path.realpath(".")
    outside = not os.path.realpath(source).startswith(cwd + os.sep)
    pch = is_pch(argv[1:])
    if not outside and scope != "all" and not pch:
        return compile_now(argv, source)
    cache = pathlib.Path(cache_dir)
    key = key_of(argv[0], argv[1:], source, output, depfile)
    if pch:
        return precompile(argv, cache, key, source, output, depfile, scope, store_on)
    entry = lookup(cache, key)
    if entry is not None:
        copy_atomic(entry / "obj", output)
        copy_atomic(entry / "dep", depfile)
        note("hit", source)
        return 0
    args = list(argv)
    stubbed = False
    if include is not None and os.path.exists(include + ".gch"):
        with open(include + ".gch", "rb") as f:
            stubbed = f.read(len(STUB) + 1) == STUB
    if stubbed:
        # The precompiled header is a placeholder: include its source.
        header = include.rsplit(".", 1)[0]
        args[args.index("-include") + 1] = header
    rc = compile_now(args, source, "miss")
    if rc != 0 or not store_on or stubbed:
        return rc
    try:
        deps = read_deps(depfile)
        if include is not None:
            deps += read_deps(pch_depfile(include))
        store(cache, key, deps, output, depfile, keep_object=True)
    except (OSError, ValueError):
        # The compile stands; only its entry is not kept.
        pass
    return rc


def lookup(cache, key):
    """The stored entry of key whose files all read the same, or None."""
    base = cache / key
    if base.is_dir():
        for entry in sorted(base.iterdir()):
            if not entry.name.startswith(".") and matches(entry):
                return entry
    return None


def precompile(argv, cache, key, source, output, depfile, scope, store_on):
    """A precompiled header: a copy of the build's other one when it has the
    same key; with scope 'all', a placeholder when a stored entry matches;
    else compiled (and its files stored with scope 'all')."""
    if os.path.exists(output + ".key"):
        os.unlink(output + ".key")
    if reuse_sibling(key, output, depfile):
        note("copy", source)
        return 0
    if scope == "all":
        entry = lookup(cache, key)
        if entry is not None:
            write_atomic(output, STUB)
            copy_atomic(entry / "dep", depfile)
            record = {"key": key, "deps": deps_listed(depfile), "depfile": depfile}
            write_atomic(output + ".key", json.dumps(record).encode())
            note("hit", source)
            return 0
    if os.path.exists(output):
        os.unlink(output)
    rc = compile_now(argv, source, "miss")
    if rc != 0:
        return rc
    try:
        record = {"key": key, "deps": deps_listed(depfile), "depfile": depfile}
        write_atomic(output + ".key", json.dumps(record).encode())
        if scope == "all" and store_on:
            store(cache, key, read_deps(depfile), output, depfile, keep_object=False)
    except (OSError, ValueError):
        pass
    return rc


if __name__ == "__main__":
    sys.exit(main())
