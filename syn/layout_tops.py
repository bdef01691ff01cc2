import glob
import os
import re
import sys

NAME = re.compile(r"[A-Za-z_]\w*$")
VALUE = re.compile(r"[^\s\"'\\#]+$")
INSTANCE = re.compile(r"^[ \t]*([A-Za-z_]\w*)(?:\s*#\s*\(|\s+[A-Za-z_]\w*\s*(?:\[[^\]]*\]\s*)?\()", re.M)
KEYWORDS = {
    "always", "always_comb", "always_ff", "always_latch", "assert", "assign", "assume", "begin",
    "case", "casez", "casex", "cover", "else", "end", "for", "foreach", "function", "generate",
    "if", "initial", "module", "property", "repeat", "return", "task", "unique", "unique0",
    "priority", "while",
}
CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr_list: {message}")
    return 1


# list lines
# A line is the unit it covers, the top module and its parameters as name and value
# pairs, written NAME VALUE or NAME=VALUE, or '-' for none.
def read_list(path):
    lines = []
    errors = 0
    if not os.path.isfile(path):
        return lines, fail(f"no list {path}")
    with open(path) as source:
        for number, text in enumerate(source, 1):
            words = text.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3:
                errors += fail(f"{path} line {number}: not 'unit top NAME VALUE ...' or 'unit top -'")
                continue
            params = [] if words[2:] == ["-"] else " ".join(words[2:]).replace("=", " ").split()
            names, values = params[0::2], params[1::2]
            if words[2:] != ["-"] and (not params or len(params) % 2 or not all(map(NAME.match, names))
                                       or not all(map(VALUE.match, values))):
                errors += fail(f"{path} line {number}: parameters not as NAME VALUE pairs: {' '.join(words[2:])}")
                continue
            lines.append((number, words[0], words[1], params))
    if not lines and not errors:
        errors += fail(f"{path} lists no top")
    return lines, errors


def design(path):
    return os.path.basename(path).removesuffix(".sv")


def module_file(name):
    return glob.glob(f"rtl/*/{name}.sv") + glob.glob(f"syn/test/{name}.sv")


# units of the design
# Comments are removed first, and every name that opens an instance must be a module
# with a file of its own, so that a line the pattern misreads fails the check.
def read_units(path):
    if not os.path.isfile(path):
        return [], fail(f"no design top {path}")
    text = open(path).read()
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    units = []
    errors = 0
    for match in INSTANCE.finditer(text):
        name = match.group(1)
        if name in KEYWORDS or name in units:
            continue
        if not module_file(name):
            line = text.count("\n", 0, match.start()) + 1
            errors += fail(f"{path} line {line}: {name} opens an instance but has no module file")
            continue
        units.append(name)
    if not units and not errors:
        errors += fail(f"no instance found in {path}")
    return units, errors


def check(list_path, top_path):
    lines, errors = read_list(list_path)
    units, unit_errors = read_units(top_path)
    errors += unit_errors
    for number, unit, top, params in lines:
        if not module_file(top):
            errors += fail(f"{list_path} line {number}: top {top} not found in rtl/*/ or syn/test/")
    listed = {unit for _, unit, _, _ in lines}
    for unit in units:
        if unit not in listed:
            errors += fail(f"unit {unit} of {design(top_path)} is in no line of {list_path}")
    return lines, units, errors


# the run folder is named as by syn/syn.mk, from the top and its parameters
def run_name(top, params):
    return "_".join([top] + params)


def show(params):
    return " ".join(params) if params else "-"


def table(rows):
    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def list_command(list_path, top_path):
    lines, units, errors = check(list_path, top_path)
    if lines:
        table([("unit", "top", "params", "run")] + [(unit, top, show(params), run_name(top, params)) for _, unit, top, params in lines])
    if errors:
        print("pnr_list FAILED")
        return 1
    print(f"{len(units)} units of {design(top_path)}, each in the list")
    print("pnr_list passed")
    return 0


def runs_command(list_path, top_path):
    lines, _, errors = check(list_path, top_path)
    if errors:
        return 1
    seen = set()
    for _, _, top, params in lines:
        run = run_name(top, params)
        if run not in seen:
            seen.add(run)
            print(" ".join([run, top] + params))
    return 0


def fields(path):
    if not os.path.isfile(path):
        return None
    result = {}
    for line in open(path).read().splitlines():
        match = re.match(r"(\S+(?: \S+)?)\s{2,}(.*)$", line)
        if match:
            result[match.group(1)] = match.group(2)
    return result


# summary
# A top passes only when its make pnr_top exited with 0 and both of its summaries
# give every figure. The run log ends with the exit code that make pnr wrote to it.
def summary_command(list_path, top_path, build):
    lines, _, errors = check(list_path, top_path)
    if errors:
        return 1
    header = ("unit", "top", "params", "cells", "routed nets", "router DRC")
    header += tuple(f"{corner} {kind}" for corner in CORNERS for kind in ("setup", "hold")) + ("verdict",)
    rows = [header]
    failures = {}
    for _, unit, top, params in lines:
        folder = os.path.join(build, run_name(top, params))
        log = os.path.join(folder, "pnr_all.log")
        synth = fields(os.path.join(folder, "synth_summary.txt"))
        pnr = fields(os.path.join(folder, "pnr_summary.txt"))
        cells = re.fullmatch(r"\d+", (synth or {}).get("cells", ""))
        nets = re.fullmatch(r"(\d+) of (\d+)", (pnr or {}).get("routed nets", ""))
        drc = re.fullmatch(r"\d+", (pnr or {}).get("router DRC", ""))
        slacks = [re.fullmatch(r"(-?[0-9.]+) ps", (pnr or {}).get(f"{corner} {kind}", ""))
                  for corner in CORNERS for kind in ("setup", "hold")]
        log_lines = open(log).read().splitlines() if os.path.isfile(log) else []
        exit_code = re.fullmatch(r"exit (\d+)", log_lines[-1]) if log_lines else None
        if not log_lines:
            reason = "not run"
        elif not exit_code:
            reason = "no exit code in the log"
        elif exit_code.group(1) != "0":
            reported = [line for line in log_lines if re.match(r"(synth|pnr): ", line) and " log " not in line]
            reason = reported[0] if reported else f"exit code {exit_code.group(1)}"
        elif synth is None:
            reason = "no synth_summary.txt"
        elif pnr is None:
            reason = "no pnr_summary.txt"
        elif not (cells and nets and drc and all(slacks)):
            reason = "a figure missing from the summaries"
        elif "pnr passed" not in log_lines:
            reason = "no 'pnr passed' line in the log"
        else:
            reason = None
        row = (unit, top, show(params), cells.group(0) if cells else "?",
               f"{nets.group(1)} of {nets.group(2)}" if nets else "?", drc.group(0) if drc else "?")
        row += tuple(slack.group(1) if slack else "?" for slack in slacks)
        rows.append(row + ("passed" if reason is None else "FAILED",))
        if reason is not None:
            failures[run_name(top, params)] = f"{reason}, log {log}"
    table(rows)
    for run, failure in failures.items():
        print(f"{run}: {failure}")
    passed = sum(row[-1] == "passed" for row in rows[1:])
    print(f"{passed} of {len(rows) - 1} lines passed")
    print("pnr passed" if not failures else "pnr FAILED")
    return 1 if failures else 0


def main():
    commands = {"list": (list_command, 2), "runs": (runs_command, 2), "summary": (summary_command, 3)}
    if len(sys.argv) < 2 or sys.argv[1] not in commands or len(sys.argv) != 2 + commands[sys.argv[1]][1]:
        sys.exit("usage: layout_tops.py list|runs <list> <design top> | summary <list> <design top> <build folder>")
    command, _ = commands[sys.argv[1]]
    sys.exit(command(*sys.argv[2:]))


main()
