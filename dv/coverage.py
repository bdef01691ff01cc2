#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the test runs of make test.

usage: dv/coverage.py SIM_DIR TEST_LIST [KNOWN_FAILING] > report
Reads one coverage data file per test line (a known failing test that stopped
before writing one is reported and left out), sums the points over tests and
instances, drops the points listed in dv/coverage_exclusions.tsv and fails below
the line and branch targets or on a cover point that was never hit.
"""
import collections
import os
import re
import sys

TARGET = 90.0
HERE = os.path.dirname(os.path.abspath(__file__))
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fields(text):
    out = {}
    for item in text.split("\x01")[1:]:
        key, _, value = item.partition("\x02")
        out[key] = value
    return out


def test_lines(lists):
    seen = []
    for path in lists:
        if not os.path.exists(path):
            continue
        for raw in open(path):
            words = raw.split("#")[0].split()
            if len(words) == 3:
                tb = words[0].removeprefix("dv/").rstrip("/")
                key = (tb, words[1], words[2])
                if key not in seen:
                    seen.append(key)
    return seen


def exclusions():
    rules = []
    path = os.path.join(HERE, "coverage_exclusions.tsv")
    if os.path.exists(path):
        for number, raw in enumerate(open(path), 1):
            if not raw.strip() or raw.startswith("#"):
                continue
            cols = raw.rstrip("\n").split("\t")
            if len(cols) != 3 or not cols[2].strip():
                sys.exit(f"coverage: {path}:{number} needs point, line and reason")
            rules.append((cols[0], cols[1], cols[2]))
    return rules


def excluded(rules, point):
    """Index of the first rule that drops the point, or None."""
    kind, file, line, name = point
    for index, (pattern, lines, _) in enumerate(rules):
        if kind == "user":
            if pattern == "cover" and re.fullmatch(lines, name):
                return index
        elif pattern == file:
            if lines == "*":
                return index
            low, _, high = lines.partition("-")
            if int(low) <= line <= int(high or low):
                return index
    return None


def main():
    sim_dir, lists = sys.argv[1], sys.argv[2:]
    tests = test_lines(lists)
    optional = test_lines(lists[1:2])
    if not tests:
        sys.exit("coverage: no test lines")
    counts = collections.Counter()
    missing = []
    for tb, test, seed in tests:
        path = os.path.join(sim_dir, tb, f"{test}.{seed}.dat")
        if not os.path.exists(path):
            if (tb, test, seed) in optional:
                print(f"coverage: known failing test {tb} {test} {seed} wrote no data")
            else:
                missing.append(f"{tb} {test} {seed}")
            continue
        for raw in open(path, errors="replace"):
            if raw.startswith("#"):
                continue
            match = RECORD.match(raw.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: unparsed line in {path}: {raw[:80]!r}")
            item = fields(match.group(1))
            kind = item.get("t", "")
            if kind == "line":
                # a block point covers the source lines of its span
                if not item.get("f", "").startswith("rtl/"):
                    continue
                for part in item.get("S", item["l"]).split(","):
                    low, _, high = part.partition("-")
                    for line in range(int(low), int(high or low) + 1):
                        counts[("line", item["f"], line, "")] += int(match.group(2))
                continue
            if kind == "branch":
                if not item.get("f", "").startswith("rtl/"):
                    continue
                key = (kind, item["f"], int(item["l"]), item.get("n", "") + item.get("o", ""))
            elif kind == "covergroup":
                key = ("user", item.get("f", ""), int(item.get("l", 0)), item.get("h", ""))
            elif kind == "user":
                key = ("user", item.get("f", ""), int(item.get("l", 0)), item.get("o", ""))
            else:
                continue
            counts[key] += int(match.group(2))
    if missing:
        print("coverage: no coverage data for " + ", ".join(missing))
        return 1

    rules = exclusions()
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    total = {"line": [0, 0], "branch": [0, 0]}
    unhit = collections.defaultdict(list)
    cover_total, cover_missed = 0, []
    dropped = 0
    used = set()
    for point, count in sorted(counts.items()):
        kind, file, line, name = point
        rule = excluded(rules, point)
        if rule is not None:
            used.add(rule)
            dropped += 1
            continue
        if kind == "user":
            cover_total += 1
            if count == 0:
                cover_missed.append(name)
            continue
        per_file[file][kind][1] += 1
        total[kind][1] += 1
        if count:
            per_file[file][kind][0] += 1
            total[kind][0] += 1
        else:
            unhit[file].append(f"{line}{'b' if kind == 'branch' else ''}")

    def pct(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    print(f"{'file':<44} {'lines':>14} {'branches':>14}")
    for file in sorted(per_file):
        lines, branches = per_file[file]["line"], per_file[file]["branch"]
        print(f"{file:<44} {lines[0]:>5}/{lines[1]:<5} {pct(lines):5.1f}%"
              f" {branches[0]:>5}/{branches[1]:<5} {pct(branches):5.1f}%")
    print()
    for file in sorted(unhit):
        print(f"not hit {file}: {' '.join(unhit[file])}")
    print()
    for name in cover_missed:
        print(f"cover point not hit: {name}")
    status = 0
    for kind in ("line", "branch"):
        value = pct(total[kind])
        verdict = "pass" if value >= TARGET else "FAIL"
        print(f"coverage {kind}: {total[kind][0]} of {total[kind][1]} = {value:.1f}%"
              f" (target {TARGET:.0f}%) {verdict}")
        if value < TARGET:
            status = 1
    print(f"coverage cover points: {cover_total - len(cover_missed)} of {cover_total} hit"
          f" {'pass' if not cover_missed and cover_total else 'FAIL'}")
    print(f"coverage: {len(tests)} test runs, {dropped} points excluded with a reason")
    if cover_missed or not cover_total:
        status = 1
    # a row that drops nothing points at a moved or deleted line
    for index, (pattern, lines, _) in enumerate(rules):
        if index not in used:
            print(f"coverage: exclusion {pattern} {lines} drops no point FAIL")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
