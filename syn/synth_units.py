import re
import sys

CLASSES = ("reg_to_reg", "in_to_reg", "reg_to_out")
INSTANCE = re.compile(r"synth instance (\S+) cells (\d+) macros (\d+)$")
SLACK = re.compile(r"synth slack (\S+) (reg_to_reg|in_to_reg|reg_to_out|in_to_out) (none|(-?[0-9.]+) (\S+) (\S+))$")
FAIL = re.compile(r"synth fail (-?[0-9.]+) (\S+) (\S+) : (.*)$")


def section(lines, first, last):
    starts = [n for n, line in enumerate(lines) if line.startswith(first) and line != last]
    ends = [n for n, line in enumerate(lines) if line == last]
    if len(starts) != 1 or len(ends) != 1 or ends[0] < starts[0]:
        sys.exit(f"synth_units: no single section '{first}' to '{last}'")
    return lines[starts[0]], lines[starts[0] + 1 : ends[0]]


def parse(line, pattern):
    match = pattern.match(line)
    if not match:
        sys.exit(f"synth_units: unparsed line: {line}")
    return match


lines = open(sys.argv[1]).read().splitlines()
header, body = section(lines, "synth instances ", "synth instances end")
count = int(parse(header, re.compile(r"synth instances (\d+)$")).group(1))
units = {}
through = None
for line in body:
    if line.startswith("synth instance "):
        name, cells, macros = parse(line, INSTANCE).groups()
        units[name] = {"cells": int(cells), "macros": int(macros)}
        continue
    name, kind, path, slack, start, end = parse(line, SLACK).groups()
    figure = None if path == "none" else (float(slack), start, end)
    if kind == "in_to_out":
        through = figure
    elif name in units and kind not in units[name]:
        units[name][kind] = figure
    else:
        sys.exit(f"synth_units: slack out of place: {line}")
if len(units) != count or any(len(unit) != 2 + len(CLASSES) for unit in units.values()):
    sys.exit(f"synth_units: {count} instances announced, {len(units)} complete")
_, failing = section(lines, "synth failing", "synth failing end")
failing = [parse(line, FAIL).groups() for line in failing]


def text(figure):
    return "none" if figure is None else f"{figure[0]:.0f}"


def worst(figures):
    figures = [figure for figure in figures if figure is not None]
    return min(figures) if figures else None


print(f"{'instance':<28}{'cells':>9}{'macros':>8}{'reg-reg':>9}{'in-reg':>9}{'reg-out':>9}")
for name, unit in units.items():
    figures = "".join(f"{text(unit[kind]):>9}" for kind in CLASSES)
    print(f"{name:<28}{unit['cells']:>9}{unit['macros']:>8}{figures}")
top = [unit for name, unit in units.items() if "/" not in name]
total = "".join(f"{text(worst(unit[kind] for unit in top)):>9}" for kind in CLASSES)
print(f"{'total':<28}{sum(u['cells'] for u in top):>9}{sum(u['macros'] for u in top):>8}{total}")
print(f"input to output        {text(through)}")
print(f"failing endpoints      {len(failing)}")
for name, unit in units.items():
    for kind in CLASSES:
        if unit[kind] is not None:
            print(f"worst {name} {kind} {unit[kind][0]:.2f} {unit[kind][1]} to {unit[kind][2]}")
