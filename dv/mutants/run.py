#!/usr/bin/env python3
"""Run the deliberate test bugs of mutants.tsv against their catching tests.

Each testbench is built once on a copy of the repository into which every row
that maps to it is planted behind a run-time select (+mutant=<id>); select 0 is
the unchanged design. A row whose line cannot be put behind a select is planted
alone in a copy of its own and built separately. The product is never changed.
A survivor listed in equivalent.tsv counts only when its proof passes. With the
method netlist, Yosys elaborates the module with the row to the same netlist as
the module without it, or proves the two equal with equiv_*. With the method
miter, a sequential miter of the two versions is proved with SymbiYosys
(miter.py). A proof that fails, is undecided or runs out of time leaves the row
a survivor. A run stops at its first failing line, which decides its verdict, and
the tests of a row run cheapest first, by their time at select 0. The wall and
processor time of every build, test run and proof are written to
mutants/times.tsv in the build folder (BUILD_DIR, build by default).

usage: dv/mutants/run.py [rtl path prefixes and row ids, comma separated]
"""
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import miter  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
BUILD = os.environ.get("BUILD_DIR") or "build"
OUT = os.path.join(ROOT, BUILD, "mutants")
LIMIT = int(os.environ.get("MUTANT_TIMEOUT", "900"))
JOBS = max(1, int(os.environ.get("MUTANT_JOBS", "2")))
CFLAGS = os.environ.get("MUTANT_CFLAGS", "-O0")
SELECT_PKG = """package brg_mutant_pkg;
  function automatic int unsigned plusarg();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    return value;
  endfunction
  int unsigned sel = plusarg();
endpackage
"""


STEPS = []
STEPS_LOCK = threading.Lock()


def execute(command, cwd, log, kind, name, watch=None, limit=None):
    """Run command with the time limit; its exit code, or None on a time-out.

    With watch, the log file is read as the command writes it, and the command is
    stopped at the first line that watch matches, because that line already
    decides the verdict. The wall and processor time of the command and all its
    children are kept for times.tsv.
    """
    start = time.time()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
    expired, done = threading.Event(), threading.Event()

    def expire():
        expired.set()
        process.kill()

    def follow():
        with open(watch[0], errors="replace") as text:
            pending = ""
            while not done.wait(0.2):
                pending += text.read()
                lines = pending.split("\n")
                pending = lines.pop()
                if any(watch[1].match(line) for line in lines):
                    process.kill()
                    return

    timer = threading.Timer(limit or LIMIT, expire)
    timer.start()
    watcher = threading.Thread(target=follow) if watch else None
    if watcher:
        watcher.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
        code, cpu = os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
    except ChildProcessError:
        # kill() polls the process before it signals, and that poll can reap a
        # process that has just ended, so its code is taken from the poll and
        # its processor time is lost
        code, cpu = process.wait(), 0.0
    timer.cancel()
    done.set()
    if watcher:
        watcher.join()
    process.returncode = code
    with STEPS_LOCK:
        STEPS.append((kind, name, time.time() - start, cpu))
    return None if expired.is_set() else process.returncode


def read_rows(select):
    rows = []
    with open(os.path.join(HERE, "mutants.tsv")) as table:
        for raw in table:
            cols = raw.rstrip("\n").split("\t")
            if len(cols) != 8 or not cols[0].isdigit():
                continue
            row = dict(zip(("id", "file", "line", "old", "new", "tb", "tests", "seed"), cols))
            if select and not any(key == row["id"] or row["file"].startswith(key)
                                  for key in select.split(",") if key):
                continue
            rows.append(row)
    return rows


# Cells that are alike and fed by equal inputs are merged first (equiv_struct), so that
# the sequential proof is left with fewer cells. Every cell must still be proven.
EQUIV_SCRIPT = """read_slang -D SYNTHESIS --ignore-assertions -f {root}/gold.f --top {top}
prep -flatten -top {top}
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang -D SYNTHESIS --ignore-assertions -f {root}/gate.f --top {top}
prep -flatten -top {top}
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
"""


# Both sides are elaborated alone first. Netlists written the same are equal, and
# only a pair that differs goes on to the proof, which took minutes on a large module.
NETLIST_SCRIPT = """read_slang -D SYNTHESIS --ignore-assertions -f {root}/{side}.f --top {top}
prep -flatten -top {top}
opt_clean -purge
setattr -unset src
setattr -mod -unset src
rename -enumerate
write_rtlil -sort {root}/{side}.rtlil
"""


def file_list(root, path="rtl/brg.f"):
    """The design file list with its nested lists expanded, as absolute paths."""
    out = []
    for raw in open(os.path.join(root, path)):
        words = raw.split("//")[0].split()
        if not words:
            continue
        if words[0] == "-f":
            out += file_list(root, words[1])
        else:
            out.append(os.path.join(root, words[0]))
    return out


def prove_equivalent(row, top, work):
    """Formal equivalence of the module top with and without the row, by Yosys."""
    base = os.path.join(work, f"equiv_{row['id']}")
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(base, side, "rtl"))
    path = os.path.join(base, "gate", row["file"])
    lines = open(path).read().split("\n")
    lines[row["at"] - 1] = row["new"]
    with open(path, "w") as out:
        out.write("\n".join(lines))
    for side in ("gold", "gate"):
        with open(os.path.join(base, f"{side}.f"), "w") as out:
            out.write("\n".join(file_list(os.path.join(base, side))) + "\n")
    netlists = []
    for side in ("gold", "gate"):
        with open(os.path.join(base, f"{side}.ys"), "w") as out:
            out.write(NETLIST_SCRIPT.format(root=base, side=side, top=top))
        log = os.path.join(OUT, f"equiv_{row['id']}_{side}.log")
        code = execute(["yosys", "-q", "-l", log, os.path.join(base, f"{side}.ys")], base,
                       subprocess.DEVNULL, "equivalence", f"row {row['id']} {side} netlist")
        path = os.path.join(base, f"{side}.rtlil")
        netlists.append(open(path).read() if code == 0 and os.path.exists(path) else None)
    if netlists[0] is not None and netlists[0] == netlists[1]:
        return "same netlist"
    with open(os.path.join(base, "equiv.ys"), "w") as out:
        out.write(EQUIV_SCRIPT.format(root=base, top=top))
    log = os.path.join(OUT, f"equiv_{row['id']}.log")
    code = execute(["yosys", "-q", "-l", log, os.path.join(base, "equiv.ys")], base,
                   subprocess.DEVNULL, "equivalence", f"row {row['id']} on {top}")
    if code == 0 and "Equivalence successfully proven" in open(log).read():
        return "proved"
    return None


def prove_miter(row, note, work):
    """The miter proof of one row; (verdict, text) with verdict proved, failed or undecided."""
    def run(command, cwd, log, name):
        with open(log, "w") as out:
            return execute(command, cwd, out, "equivalence", name,
                           limit=miter.PROOF_LIMIT + 60)

    base = os.path.join(work, f"miter_{row['id']}")
    try:
        verdict, text = miter.prove(row, note["module"], note["method"], note["size"],
                                    note["compare"], base, run)
    except RuntimeError as error:
        verdict, text = "undecided", str(error)
    for name in ("sby.log", "miter.v"):
        if os.path.exists(os.path.join(base, name)):
            shutil.copy(os.path.join(base, name), os.path.join(OUT, f"miter_{row['id']}_{name}"))
    trace = os.path.join(base, "miter", "engine_0", "trace.vcd")
    if os.path.exists(trace):
        shutil.copy(trace, os.path.join(OUT, f"miter_{row['id']}_trace.vcd"))
    return verdict, text


def read_equivalent():
    """Rows of equivalent.tsv: module, method, size, compare and reason."""
    notes = {}
    for raw in open(os.path.join(HERE, "equivalent.tsv")):
        cols = raw.rstrip("\n").split("\t")
        if len(cols) == 6 and cols[0].isdigit():
            notes[cols[0]] = dict(zip(("module", "method", "size", "compare", "reason"), cols[1:]))
    return notes


def read_notes(name):
    notes = {}
    path = os.path.join(HERE, name)
    if os.path.exists(path):
        for raw in open(path):
            cols = raw.rstrip("\n").split("\t", 1)
            if len(cols) == 2 and cols[0].isdigit():
                notes[cols[0]] = cols[1]
    return notes


def copy_repo(dest):
    os.makedirs(dest, exist_ok=True)
    build = "./" + os.path.relpath(os.path.join(ROOT, BUILD), ROOT)
    tar = subprocess.Popen(["tar", "--exclude=./build", f"--exclude={build}", "--exclude=./.git",
                            "-cf", "-", "."],
                           cwd=ROOT, stdout=subprocess.PIPE)
    subprocess.run(["tar", "-xf", "-"], cwd=dest, stdin=tar.stdout, check=True)
    tar.wait()


def locate(lines, row):
    """0-based index of the row's old line, or None when it is gone or not unique."""
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number - 1
    hits = [i for i, text in enumerate(lines) if text == row["old"]]
    return hits[0] if len(hits) == 1 else None


# planting behind a select

def groups(text):
    """Matching bracket pairs (open index, close index, char) of one statement."""
    pairs, stack = [], []
    for i, char in enumerate(text):
        if char in "([{":
            stack.append((i, char))
        elif char in ")]}":
            if not stack:
                return None
            start, kind = stack.pop()
            pairs.append((start, i, kind))
    return pairs if not stack else None


def top_level(text, char):
    depth, hits = 0, []
    for i, c in enumerate(text):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif c == char and depth == 0:
            hits.append(i)
    return hits


def assignment(text):
    """Index just past the first top-level assignment operator, or None."""
    depth = 0
    for i, c in enumerate(text):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and c == "=":
            before = text[i - 1] if i else ""
            after = text[i + 1] if i + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                continue
            return i + 1
    return None


def plant(old, new, guard):
    """The old statement text with new behind guard, or None."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old), len(new)) - prefix and
           old[len(old) - 1 - suffix] == new[len(new) - 1 - suffix]):
        suffix += 1
    word = re.compile(r"[\w']")
    while prefix > 0 and word.match(old[prefix - 1]):
        prefix -= 1
    while suffix > 0 and word.match(old[len(old) - suffix]):
        suffix -= 1
    start, end_old, end_new = prefix, len(old) - suffix, len(new) - suffix
    shift = len(new) - len(old)
    pairs = groups(old)
    if pairs is None or groups(new) is None:
        return None

    def wrap(a, b_old):
        b_new = b_old + shift
        if not old[a:b_old].strip():
            return None
        return (old[:a] + f"(({guard}) ? ({new[a:b_new]}) : ({old[a:b_old]}))" + old[b_old:])

    # innermost parenthesized group around the change
    around = [p for p in pairs if p[0] < start and p[1] >= end_old and p[2] == "("]
    if around:
        open_at, close_at, _ = max(around, key=lambda p: p[0])
        inner = old[open_at + 1:close_at]
        cuts = [open_at] + [open_at + 1 + i for i in top_level(inner, ";")] + [close_at]
        if len(cuts) > 2:
            for lo, hi in zip(cuts, cuts[1:]):
                if lo < start and hi >= end_old:
                    if cuts.index(lo) != 1:
                        return None
                    return wrap(lo + 1, hi)
            return None
        cuts = [open_at] + [open_at + 1 + i for i in top_level(inner, ",")] + [close_at]
        for lo, hi in zip(cuts, cuts[1:]):
            if lo < start and hi >= end_old:
                return wrap(lo + 1, hi)
        return None

    # otherwise the right-hand side of the statement's assignment
    rhs = assignment(old)
    ends = top_level(old, ";")
    if rhs is None or not ends or start < rhs or end_old > ends[0]:
        return None
    return wrap(rhs, ends[0])


def code(text):
    """The line without its comment, so that joined lines stay code."""
    return text.split("//")[0].rstrip() if '"' not in text else text


def continues(text):
    """True when the statement on this line goes on to the next one."""
    return re.search(r"(&&|\|\||[&|^+\-*?(,=<>~!])$", code(text).rstrip()) is not None


def span(lines, index, row):
    """First and last line index of the statement that holds the row's line."""
    if re.match(r"\s*(end\s+else\s+)?(if|for)\b", row["old"]):
        return index, index
    first = index
    while first > 0 and index - first < 4 and continues(lines[first - 1]):
        first -= 1
    last = index
    while ";" not in code(lines[last]) and last + 1 < len(lines) and last - index < 8:
        last += 1
    return first, last


def plant_statement(old, new, guard):
    """A procedural assignment whose target changes, as an if on guard, or None."""
    old, new = old.strip(), new.strip()
    if not (old.endswith(";") and new.endswith(";")):
        return None
    if top_level(old, ";") != [len(old) - 1] or top_level(new, ";") != [len(new) - 1]:
        return None
    at = assignment(old)
    if at is None:
        return None
    target = old[:at - 1].rstrip("<").strip()
    pairs = groups(target)
    if pairs is None:
        return None
    bare = "".join(c for i, c in enumerate(target)
                   if not any(a <= i <= b for a, b, kind in pairs if kind == "["))
    if not re.fullmatch(r"[A-Za-z_]\w*(\s*\.\s*\w+)*", bare.strip()):
        return None
    if re.match(r"(assign|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar)\b",
                bare.strip()):
        return None
    return f"if ({guard}) begin {new} end else begin {old} end"


def plant_row(lines, pristine, index, row):
    """Plant one row into lines (a list, changed in place); the planted span or None."""
    first, last = span(pristine, index, row)
    if any(lines[i] != pristine[i] for i in range(first, last + 1)):
        return None
    old = " ".join(code(text) for text in pristine[first:last + 1])
    new = " ".join(code(row["new"] if i == index else pristine[i])
                   for i in range(first, last + 1))
    guard = f"brg_mutant_pkg::sel == {row['id']}"
    planted = plant(old, new, guard)
    if planted is None:
        planted = plant_statement(old, new, guard)
        if planted is None:
            return None
        indent = pristine[first][:len(pristine[first]) - len(pristine[first].lstrip())]
        planted = indent + planted
    lines[first] = planted
    for i in range(first + 1, last + 1):
        lines[i] = ""
    return first, last


# build and run

def top_of(copy, tb):
    for raw in open(os.path.join(copy, "dv", tb, "top.txt")):
        if raw.split():
            return raw.split()[0]
    raise RuntimeError(f"no top in dv/{tb}/top.txt")


def build(copy, tb, name, extra=()):
    # the optimization level of the folder, when make passes one
    opt = os.environ.get("MUTANT_CFLAGS_" + tb.replace("/", "_")) or CFLAGS
    command = ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
               "-Wno-fatal", "-MAKEFLAGS", f"OPT_FAST={opt}", "-MAKEFLAGS", f"OPT_GLOBAL={opt}",
               "-MAKEFLAGS", "OPT_SLOW=-O0", "-j", "2", *extra, "-f", f"dv/{tb}/tb.f",
               "--top-module", top_of(copy, tb), "--Mdir", "obj", "-o", "sim"]
    with open(os.path.join(copy, "build.log"), "w") as log:
        return execute(command, copy, log, "build", f"dv/{tb} {name}") == 0


# a line that makes a run fail, whatever follows it
FAIL_LINE = re.compile(r"(%Error|%Fatal|FAIL)")


def run_test(copy, test, seed, mutant, kind, name):
    """The verdict of one run, which stops at its first failing line.

    Its output is line buffered, so that the failing line reaches the log at once.
    """
    log_path = os.path.join(copy, f"run_{test}_{seed}_{mutant}.log")
    with open(log_path, "w") as log:
        code = execute(["stdbuf", "-oL", "-eL", "obj/sim", f"+test={test}", f"+seed={seed}",
                        f"+mutant={mutant}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{seed}"], copy, log, kind, f"{name} {test} {seed}",
                       (log_path, FAIL_LINE))
    if code is None:
        return "timeout"
    text = open(log_path, errors="replace").read()
    if (code == 0 and re.search(r"^TEST PASSED", text, re.M) and
            not re.search(r"^(%Error|%Fatal|FAIL)", text, re.M)):
        return "passed"
    return "failed"


def verdict_of(copy, row, mutant, cost=None):
    """Killed, timeout or survived; with cost, the cheapest tests of the row run first."""
    tests = row["tests"].split(",")
    if cost:
        tests.sort(key=lambda test: cost.get((test, row["seed"]), 0.0))
    for test in tests:
        result = run_test(copy, test, row["seed"], mutant, "run", f"row {row['id']}")
        if result == "failed":
            return "killed", f"by {test}"
        if result == "timeout":
            return "timeout", f"{test} ran past {LIMIT}s"
    return "survived", ""


def main():
    select = sys.argv[1] if len(sys.argv) > 1 else ""
    rows = read_rows(select)
    if not rows:
        print("no rows selected")
        return 1
    waivers, known = read_notes("waivers.tsv"), read_notes("known_survivors.tsv")
    equivalent = read_equivalent()
    os.makedirs(OUT, exist_ok=True)
    work = tempfile.mkdtemp(prefix="brg_mutants_")
    results = {}

    def record(row, verdict, detail, line=None):
        if verdict == "survived" and row["id"] in equivalent:
            note = equivalent[row["id"]]
            top, reason = note["module"], note["reason"]
            if note["method"] == "netlist":
                how = prove_equivalent(row, top, work)
                if how:
                    verdict, detail = "equivalent", f"{how} on {top}: {reason}"
                else:
                    detail = f"equivalence on {top} not proved, see equiv_{row['id']}.log"
            else:
                proof, text = prove_miter(row, note, work)
                at = "" if note["size"] == "full" else f" at {note['size']}"
                if proof == "proved":
                    verdict = "equivalent"
                    detail = f"{note['method']} on {top}{at} ({text}): {reason}"
                else:
                    detail = (f"{note['method']} on {top}{at} {proof} ({text}), "
                              f"see miter_{row['id']}_sby.log")
                    if row["id"] in known:
                        verdict, detail = "known_survivor", f"{known[row['id']]}; {detail}"
        elif verdict == "survived" and row["id"] in waivers:
            verdict, detail = "waived", waivers[row["id"]]
        elif verdict == "survived" and row["id"] in known:
            verdict, detail = "known_survivor", known[row["id"]]
        results[row["id"]] = (row["file"], line or row["line"], verdict, detail)
        print(f"{row['id']:<4} {verdict:<10} {row['file']}:{line or row['line']} {detail}", flush=True)

    # one shared copy per testbench, rows planted behind the select
    shared, alone = {}, []
    for row in rows:
        if row["tb"] == "-":
            record(row, "no_test", "no test mapped")
            continue
        shared.setdefault(row["tb"], [])
    copies = {}
    for tb in shared:
        copies[tb] = os.path.join(work, tb.replace("/", "_"))
        copy_repo(copies[tb])
        with open(os.path.join(copies[tb], "brg_mutant_pkg.sv"), "w") as pkg:
            pkg.write(SELECT_PKG)
    # rows are found in the unchanged files, so that a planted row moves no other
    files, pristine = {}, {}
    for row in rows:
        if row["tb"] == "-":
            continue
        copy = copies[row["tb"]]
        path = os.path.join(copy, row["file"])
        if (copy, path) not in files:
            text = open(path).read().split("\n") if os.path.exists(path) else None
            files[(copy, path)] = None if text is None else list(text)
            pristine[(copy, path)] = text
        lines = pristine[(copy, path)]
        index = None if lines is None else locate(lines, row)
        if index is None:
            record(row, "gone", "line not found")
            continue
        row["at"] = index + 1
        if plant_row(files[(copy, path)], lines, index, row):
            shared[row["tb"]].append(row)
        else:
            alone.append(row)
    for (copy, path), lines in files.items():
        if lines is not None:
            with open(path, "w") as out:
                out.write("\n".join(lines))

    def run_shared(tb):
        copy, planted = copies[tb], shared[tb]
        if not build(copy, tb, "shared", ["brg_mutant_pkg.sv"]):
            # one row that does not build must not take the others down with it
            shutil.copy(os.path.join(copy, "build.log"), os.path.join(OUT, f"build_{tb.replace('/', '_')}.log"))
            print(f"shared build of dv/{tb} failed, building its rows alone", flush=True)
            for row in planted:
                run_alone(row)
            return
        runs = sorted({(test, r["seed"]) for r in planted for test in r["tests"].split(",")})
        with ThreadPoolExecutor(max_workers=2) as pool:
            baseline = dict(zip(runs, pool.map(
                lambda run: run_test(copy, *run, 0, "baseline", f"dv/{tb}"), runs)))
        for row in planted:
            for test in row["tests"].split(","):
                if "baseline" not in row and baseline[(test, row["seed"])] != "passed":
                    row["baseline"] = f"{test} {baseline[(test, row['seed'])]}"
        with STEPS_LOCK:
            cost = {tuple(name.split()[-2:]): cpu for kind, name, _, cpu in STEPS
                    if kind == "baseline" and name.startswith(f"dv/{tb} ")}
        with ThreadPoolExecutor(max_workers=2) as pool:
            for row, (verdict, detail) in zip(planted, pool.map(
                    lambda r: ("baseline", "unchanged RTL: " + r["baseline"]) if "baseline" in r
                    else verdict_of(copy, r, r["id"], cost), planted)):
                record(row, verdict, detail, row["at"])

    def run_alone(row):
        copy = os.path.join(work, f"row_{row['id']}")
        copy_repo(copy)
        path = os.path.join(copy, row["file"])
        lines = open(path).read().split("\n")
        lines[row["at"] - 1] = row["new"]
        with open(path, "w") as out:
            out.write("\n".join(lines))
        if not build(copy, row["tb"], f"row {row['id']}"):
            shutil.copy(os.path.join(copy, "build.log"), os.path.join(OUT, f"build_{row['id']}.log"))
            record(row, "build_error", f"see the build log of row {row['id']}", row["at"])
            return
        verdict, detail = verdict_of(copy, row, 0)
        record(row, verdict, detail + " (built alone)", row["at"])
        shutil.rmtree(copy, ignore_errors=True)

    # the testbenches with the longest builds, then those with the most test runs, start first
    long = os.environ.get("MUTANT_LONG_TBS", "").split()
    order = sorted((tb for tb in shared if shared[tb]),
                   key=lambda tb: (long.index(tb) if tb in long else len(long),
                                   -sum(len(r["tests"].split(",")) for r in shared[tb])))
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        jobs = [pool.submit(run_shared, tb) for tb in order]
        jobs += [pool.submit(run_alone, row) for row in alone]
        for job in jobs:
            job.result()
    shutil.rmtree(work, ignore_errors=True)

    with open(os.path.join(OUT, "results.tsv"), "w") as table:
        table.write("id\tfile\tline\tverdict\tdetail\n")
        for key in sorted(results, key=int):
            table.write("\t".join([key, *map(str, results[key])]) + "\n")
    with open(os.path.join(OUT, "times.tsv"), "w") as table:
        table.write("step\tname\twall seconds\tprocessor seconds\n")
        for kind, name, wall, cpu in sorted(STEPS, key=lambda step: -step[3]):
            table.write(f"{kind}\t{name}\t{wall:.1f}\t{cpu:.1f}\n")
    for kind in ("build", "baseline", "run", "equivalence"):
        steps = [step for step in STEPS if step[0] == kind]
        print(f"{len(steps):>4} {kind} steps used {sum(step[3] for step in steps):.0f} s"
              " of processor time")
    counts = {}
    for _, _, verdict, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print()
    for verdict in sorted(counts):
        print(f"{counts[verdict]:>4} {verdict}")
    print(f"{len(alone)} of {len(rows)} rows built alone")
    if counts.get("waived", 0) > 2:
        print("more than two waived survivors")
        return 1
    bad = [k for k, v in results.items()
           if v[2] not in ("killed", "equivalent", "waived", "known_survivor")]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
