#!/usr/bin/env python3
"""Sequential equivalence of a module with and without one row of mutants.tsv.

The two copies are flattened and put side by side in a miter with shared inputs.
Both start from one arbitrary power-up state, paired by register name, are in
reset in the first cycle and see the same reset input afterwards. Every output
is compared in every cycle by an immediate assertion, and so is every register
pair that the method does not name. SymbiYosys proves all of them unbounded by
k-induction. A row counts as equivalent only when the proof passes, never on a
counterexample, an undecided proof or a time-out.

usage: dv/mutants/miter.py <row id> [work folder [module method size compare]]
"""
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
HERE = os.path.join(ROOT, "dv", "mutants")
PROOF_LIMIT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "120"))

SIDE_SCRIPT = """read_slang -D SYNTHESIS --ignore-assertions -f {base}/{side}.f --top {top}{params}
prep -flatten -top {top}
rename {top} {side}
write_rtlil {base}/{side}.il
"""

PORT_SCRIPT = """read_rtlil {base}/gold.il
write_json {base}/ports.json
"""

MITER_SCRIPT = """read_rtlil {base}/gold.il
read_rtlil {base}/gate.il
read_verilog -formal {base}/miter.v
hierarchy -top miter
proc
flatten
memory_map
opt_clean
setundef -zero
write_rtlil {base}/flat.il
"""

SBY = """[options]
mode prove
{depth}timeout {limit}

[engines]
{engine}

[script]
read_rtlil tied.il
prep -top miter

[files]
tied.il
"""


def file_list(root, path="rtl/brg.f"):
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


def parse_compare(text):
    """Outputs compared only in the cycles where another output is high."""
    qualified = {}
    if text and text != "all":
        for item in text.split(","):
            output, valid = item.split("@")
            qualified[output.strip()] = valid.strip()
    return qualified


def write_miter(base, compare):
    ports = json.load(open(os.path.join(base, "ports.json")))["modules"]["gold"]["ports"]
    inputs = [(name, len(p["bits"])) for name, p in ports.items() if p["direction"] == "input"]
    outputs = [(name, len(p["bits"])) for name, p in ports.items() if p["direction"] == "output"]
    if any(p["direction"] not in ("input", "output") for p in ports.values()):
        raise RuntimeError("inout ports are not compared")
    names = {name for name, _ in outputs}
    for output, valid in compare.items():
        if output not in names or valid not in names:
            raise RuntimeError(f"compare {output}@{valid} names no output")
    clocks = [name for name, _ in inputs if name == "i_clk"]
    resets = [name for name, _ in inputs if name == "i_rst_n"]
    if not clocks or not resets:
        raise RuntimeError("the module has no i_clk and i_rst_n")
    text = ["module miter ("]
    text += [f"  input wire [{width - 1}:0] {name}," for name, width in inputs]
    text[-1] = text[-1].rstrip(",")
    text.append(");")
    for side in ("gold", "gate"):
        text += [f"  wire [{width - 1}:0] {side}_{name};" for name, width in outputs]
        connections = [f".{name}({name})" for name, _ in inputs]
        connections += [f".{name}({side}_{name})" for name, _ in outputs]
        text.append(f"  {side} u_{side} (" + ", ".join(connections) + ");")
    text += ["  reg first_r = 1'b1;",
             "  always @(posedge i_clk) first_r <= 1'b0;",
             "  always @* begin",
             "    if (first_r) assume (!i_rst_n);"]
    for name, _ in outputs:
        check = f"assert (gold_{name} == gate_{name});"
        if name in compare:
            check = f"if (gold_{compare[name]}) {check}"
        text.append(f"    {check}")
    text += ["  end", "endmodule", ""]
    with open(os.path.join(base, "miter.v"), "w") as out:
        out.write("\n".join(text))


SIG_BIT = re.compile(r"(\\\S+|\$\S+)(?: \[(\d+)(?::(\d+))?\])?|(\d+)'([01xzm-]+)")


def sig_bits(text, widths):
    """The bits of an RTLIL signal, lsb first, as (wire, index) or constant chars."""
    text = text.strip()
    if text.startswith("{"):
        parts = re.findall(r"\\\S+ \[\d+(?::\d+)?\]|\$\S+ \[\d+(?::\d+)?\]|\\\S+|\$\S+|\d+'[01xzm-]+",
                           text[1:-1])
        bits = []
        for part in reversed(parts):
            bits += sig_bits(part, widths)
        return bits
    match = SIG_BIT.fullmatch(text)
    if not match:
        raise RuntimeError(f"cannot read signal {text}")
    if match.group(4):
        return list(reversed(match.group(5)))
    wire = match.group(1)
    if match.group(2) is None:
        return [(wire, i) for i in range(widths[wire])]
    high = int(match.group(2))
    low = int(match.group(3)) if match.group(3) else high
    return [(wire, i) for i in range(low, high + 1)]


def tie_initial_state(base, free, when=()):
    """Tie the power-up values of the registers of the two copies that have equal names.

    A register found in one copy only keeps a free initial value. Every paired
    register whose name matches no pattern of free is also asserted equal in every
    cycle, one assertion per register, which makes the output compare inductive.
    Those assertions are proved with the outputs, never assumed. A register, or a
    bit range of one, named in when (register@condition) is asserted equal only
    while the condition holds in the unchanged copy. The condition is a sum of
    products of register bits (a|b&!c), each bit written as a one-bit register or
    as register[bit].
    """
    lines = open(os.path.join(base, "flat.il")).read().split("\n")
    if any(line.strip().startswith(("cell $mem", "process ")) for line in lines):
        raise RuntimeError("a memory or process is left in the miter")
    widths, inits = {}, set()
    module_end = None
    in_miter = False
    pending = []
    for number, line in enumerate(lines):
        if line.startswith("module "):
            in_miter = line == "module \\miter"
        words = line.split()
        if words[:1] == ["attribute"]:
            pending.append(words[1])
        elif words[:1] == ["wire"]:
            width = int(words[2]) if words[1] == "width" else 1
            name = words[-1]
            widths[name] = width
            if "\\init" in pending:
                inits.add(name)
            pending = []
        elif words[:1] == ["cell"]:
            pending = []
        if line == "end" and in_miter:
            module_end = number
    qbits = {"gold": {}, "gate": {}}
    unnamed = 0
    cell_type = None
    for line in lines:
        stripped = line.strip()
        if stripped.startswith("cell "):
            cell_type = stripped.split()[1]
        elif stripped.startswith("connect \\Q ") and cell_type and "dff" in cell_type:
            for bit in sig_bits(stripped[len("connect \\Q "):], widths):
                if isinstance(bit, tuple) and bit[0] not in inits:
                    if bit[0].startswith("$"):
                        unnamed += 1
                    for side in ("gold", "gate"):
                        prefix = f"\\u_{side}."
                        if bit[0].startswith(prefix):
                            qbits[side][(bit[0][len(prefix):], bit[1])] = bit
        elif stripped == "end":
            cell_type = None
    pairs = sorted(set(qbits["gold"]) & set(qbits["gate"]))
    unpaired = sorted(set(qbits["gold"]) ^ set(qbits["gate"]))
    if not pairs:
        raise RuntimeError("no registers paired")
    patterns = [re.compile(p) for p in free]
    registers = {}
    for key in pairs:
        registers.setdefault(key[0], []).append(key)

    def bits_of(text):
        invert = text.startswith("!")
        name, high, low = text.lstrip("!"), None, None
        if name not in registers:
            match = re.fullmatch(r"(.+)\[(\d+)(?::(\d+))?\]", name)
            if not match or match.group(1) not in registers:
                raise RuntimeError(f"{text} names no register")
            name, high = match.group(1), int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
        keys = registers[name] if high is None else [(name, i) for i in range(low, high + 1)]
        if any(key not in qbits["gold"] for key in keys):
            raise RuntimeError(f"{text} names bits outside its register")
        return invert, name, keys

    guarded = []
    taken = set()
    for item in when:
        target, condition = item.split("@")
        _, name, keys = bits_of(target)
        terms = [[bits_of(literal) for literal in term.split("&")]
                 for term in condition.split("|")]
        if any(len(keys) != 1 for term in terms for _, _, keys in term):
            raise RuntimeError(f"condition of {item} is not one bit per literal")
        guarded.append((target, condition, keys,
                        [[(invert, keys[0]) for invert, _, keys in term] for term in terms]))
        taken.update(keys)
    lemmas = {}
    for name, keys in registers.items():
        if any(p.search(name) for p in patterns):
            continue
        keys = [key for key in keys if key not in taken]
        if keys:
            lemmas[name] = keys
    freed = sorted(name for name in registers if name not in lemmas and
                   not any(key in taken for key in registers[name]))
    for p in patterns:
        if not any(p.search(name) for name in registers):
            raise RuntimeError(f"free pattern {p.pattern} names no register")

    def concat(side, keys):
        return "{ " + " ".join(f"{qbits[side][key][0]} [{qbits[side][key][1]}]"
                               for key in reversed(keys)) + " }"

    def equal(tag, keys):
        width = len(keys)
        return [f"  wire $tie$eq${tag}",
                f"  cell $eq $tie$eqcell${tag}",
                "    parameter \\A_SIGNED 0", f"    parameter \\A_WIDTH {width}",
                "    parameter \\B_SIGNED 0", f"    parameter \\B_WIDTH {width}",
                "    parameter \\Y_WIDTH 1",
                f"    connect \\A {concat('gold', keys)}", f"    connect \\B {concat('gate', keys)}",
                f"    connect \\Y $tie$eq${tag}", "  end"]

    cells = ["  wire $tie$init",
             "  cell $initstate $tie$initstate", "    connect \\Y $tie$init", "  end"]
    cells += equal("power_up", pairs)
    cells += ["  cell $assume $tie$assume",
              "    connect \\A $tie$eq$power_up", "    connect \\EN $tie$init", "  end"]
    for number, (name, keys) in enumerate(sorted(lemmas.items())):
        cells += equal(f"lemma{number}", keys)
        cells += [f"  attribute \\src \"register {name}\"",
                  f"  cell $assert \\lemma{number}",
                  f"    connect \\A $tie$eq$lemma{number}", "    connect \\EN 1'1", "  end"]
    for number, (target, condition, keys, terms) in enumerate(guarded):
        cells += equal(f"guarded{number}", keys)
        term_bits = []
        for place, term in enumerate(terms):
            literal_bits = []
            for index, (invert, key) in enumerate(term):
                bit = f"{qbits['gold'][key][0]} [{qbits['gold'][key][1]}]"
                if invert:
                    tag = f"{place}${index}$guarded{number}"
                    cells += [f"  wire $tie$literal${tag}",
                              f"  cell $not $tie$literalcell${tag}",
                              "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                              "    parameter \\Y_WIDTH 1", f"    connect \\A {bit}",
                              f"    connect \\Y $tie$literal${tag}", "  end"]
                    bit = f"$tie$literal${tag}"
                literal_bits.append(bit)
            tag = f"{place}$guarded{number}"
            cells += [f"  wire $tie$term${tag}",
                      f"  cell $reduce_and $tie$termcell${tag}",
                      "    parameter \\A_SIGNED 0", f"    parameter \\A_WIDTH {len(literal_bits)}",
                      "    parameter \\Y_WIDTH 1",
                      "    connect \\A { " + " ".join(reversed(literal_bits)) + " }",
                      f"    connect \\Y $tie$term${tag}", "  end"]
            term_bits.append(f"$tie$term${tag}")
        cells += [f"  wire $tie$hold$guarded{number}",
                  f"  cell $reduce_or $tie$any$guarded{number}",
                  "    parameter \\A_SIGNED 0", f"    parameter \\A_WIDTH {len(term_bits)}",
                  "    parameter \\Y_WIDTH 1",
                  "    connect \\A { " + " ".join(reversed(term_bits)) + " }",
                  f"    connect \\Y $tie$hold$guarded{number}", "  end",
                  f"  wire $tie$idle$guarded{number}",
                  f"  cell $logic_not $tie$idlecell$guarded{number}",
                  "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                  "    parameter \\Y_WIDTH 1",
                  f"    connect \\A $tie$hold$guarded{number}",
                  f"    connect \\Y $tie$idle$guarded{number}", "  end",
                  f"  wire $tie$ok$guarded{number}",
                  f"  cell $logic_or $tie$or$guarded{number}",
                  "    parameter \\A_SIGNED 0", "    parameter \\A_WIDTH 1",
                  "    parameter \\B_SIGNED 0", "    parameter \\B_WIDTH 1",
                  "    parameter \\Y_WIDTH 1",
                  f"    connect \\A $tie$idle$guarded{number}",
                  f"    connect \\B $tie$eq$guarded{number}",
                  f"    connect \\Y $tie$ok$guarded{number}", "  end",
                  f"  attribute \\src \"register {target} while {condition}\"",
                  f"  cell $assert \\guarded{number}",
                  f"    connect \\A $tie$ok$guarded{number}", "    connect \\EN 1'1", "  end"]
    lines[module_end:module_end] = cells
    with open(os.path.join(base, "tied.il"), "w") as out:
        out.write("\n".join(lines))
    return {"paired": len(pairs), "unpaired": [f"{k[0]}[{k[1]}]" for k in unpaired],
            "unnamed": unnamed,
            "lemmas": len(lemmas), "free": freed, "guarded": [g[0] for g in guarded]}


def read_equivalent():
    rows = {}
    for raw in open(os.path.join(HERE, "equivalent.tsv")):
        cols = raw.rstrip("\n").split("\t")
        if len(cols) == 6 and cols[0].isdigit():
            rows[cols[0]] = cols
    return rows


def parse_method(method):
    """The depth and engine lines of the sby file, and the free and when items of a method."""
    words = method.split()
    if not words or words[0] != "miter":
        raise RuntimeError(f"unknown method {method}")
    depth, engine, free, when = "", "abc pdr", [], []
    for word in words[1:]:
        if word == "pdr":
            depth, engine = "", "abc pdr"
        elif word.startswith("k="):
            depth, engine = f"depth {int(word[2:])}\n", "smtbmc bitwuzla"
        elif word in ("boolector", "bitwuzla", "yices") and engine.startswith("smtbmc"):
            engine = f"smtbmc {word}"
        elif word.startswith("free="):
            free.append(word[5:])
        elif word.startswith("when="):
            when.append(word[5:])
        else:
            raise RuntimeError(f"unknown method word {word}")
    return depth, engine, free, when


def prove(row, top, method, size, compare, base, run=None):
    """(verdict, detail) of the miter proof of one row, planted in copies of rtl/.

    The verdict is proved, failed (an assertion failed, with its trace), or
    undecided. run executes a command with a time limit and returns its exit code,
    or None on a time-out; by default a plain subprocess with PROOF_LIMIT.
    """
    if run is None:
        def run(command, cwd, log, name):
            with open(log, "w") as out:
                try:
                    return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                          timeout=PROOF_LIMIT + 60).returncode
                except subprocess.TimeoutExpired:
                    return None
    depth, engine, free, when = parse_method(method)
    shutil.rmtree(base, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(base, side, "rtl"))
    path = os.path.join(base, "gate", row["file"])
    lines = open(path).read().split("\n")
    if lines[row["at"] - 1] != row["old"]:
        return "undecided", "line not found"
    lines[row["at"] - 1] = row["new"]
    with open(path, "w") as out:
        out.write("\n".join(lines))
    params = "" if size == "full" else "".join(f" -G {item}" for item in size.split(","))
    for side in ("gold", "gate"):
        harness = sorted(os.path.join(HERE, "equiv", name)
                         for name in os.listdir(os.path.join(HERE, "equiv")) if name.endswith(".sv"))
        with open(os.path.join(base, f"{side}.f"), "w") as out:
            out.write("\n".join(file_list(os.path.join(base, side)) + harness) + "\n")
        with open(os.path.join(base, f"{side}.ys"), "w") as out:
            out.write(SIDE_SCRIPT.format(base=base, side=side, top=top, params=params))
    with open(os.path.join(base, "ports.ys"), "w") as out:
        out.write(PORT_SCRIPT.format(base=base))
    for name in ("gold", "gate", "ports"):
        if run(["yosys", "-q", os.path.join(base, f"{name}.ys")], base,
               os.path.join(base, f"{name}.log"), f"row {row['id']} {name}") != 0:
            return "undecided", f"yosys {name} step failed"
    netlists = []
    for side in ("gold", "gate"):
        text = open(os.path.join(base, f"{side}.il")).read().replace(f"\\{side}\n", "\\top\n")
        netlists.append([line for line in text.split("\n") if "attribute \\src" not in line])
    undefined = [sum(token.count("x") for line in lines if line.strip().startswith("connect")
                     for token in re.findall(r"\d+'[01xzm-]+", line)) for lines in netlists]
    if undefined[0] != undefined[1]:
        return "undecided", (f"the row changes the undefined bits of the module "
                             f"({undefined[0]} to {undefined[1]})")
    if netlists[0] == netlists[1]:
        if size == "full":
            return "proved", "same netlist"
        return "undecided", f"the row changes nothing at {size}"
    write_miter(base, parse_compare(compare))
    with open(os.path.join(base, "miter.ys"), "w") as out:
        out.write(MITER_SCRIPT.format(base=base))
    if run(["yosys", "-q", os.path.join(base, "miter.ys")], base,
           os.path.join(base, "miter.log"), f"row {row['id']} miter") != 0:
        return "undecided", "yosys miter step failed"
    tied = tie_initial_state(base, free, when)
    with open(os.path.join(base, "miter.sby"), "w") as out:
        out.write(SBY.format(depth=depth, limit=PROOF_LIMIT, engine=engine))
    code = run(["sby", "-f", "miter.sby"], base, os.path.join(base, "sby.log"),
               f"row {row['id']} proof")
    status_path = os.path.join(base, "miter", "status")
    words = open(status_path).read().split() if os.path.exists(status_path) else []
    status = words[0] if words else ""
    counts = (f"{tied['paired']} register bits tied at power-up, {tied['lemmas']} registers "
              f"asserted equal, free: {' '.join(tied['free']) or 'none'}")
    if tied["guarded"]:
        counts += f", equal while valid: {' '.join(tied['guarded'])}"
    if tied["unpaired"]:
        counts += f", unpaired: {' '.join(tied['unpaired'][:8])}"
    if tied["unnamed"]:
        counts += f", {tied['unnamed']} register bits without a name start free"
    if code == 0 and status == "PASS":
        return "proved", counts
    log = open(os.path.join(base, "sby.log"), errors="replace").read()
    failed = re.findall(r"(?:Assert failed in miter|failed assertion) (.*)", log)
    if status == "FAIL":
        return "failed", f"{failed[-1] if failed else 'assertion failed'}; {counts}"
    return "undecided", f"sby ended with {status or code}; {counts}"


def main():
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    rid = sys.argv[1]
    work = sys.argv[2] if len(sys.argv) > 2 else tempfile.mkdtemp(prefix=f"brg_miter_{rid}_")
    rows = {}
    for raw in open(os.path.join(HERE, "mutants.tsv")):
        cols = raw.rstrip("\n").split("\t")
        if len(cols) == 8 and cols[0].isdigit():
            rows[cols[0]] = dict(zip(("id", "file", "line", "old", "new", "tb", "tests", "seed"),
                                     cols))
    row = rows[rid]
    text = open(os.path.join(ROOT, row["file"])).read().split("\n")
    hits = [i for i, line in enumerate(text) if line == row["old"]]
    number = int(row["line"])
    row["at"] = number if text[number - 1] == row["old"] else (hits[0] + 1 if len(hits) == 1 else 0)
    if len(sys.argv) > 3:
        top, method, size, compare = (sys.argv[3:7] + ["all"])[:4]
    else:
        top, method, size, compare = read_equivalent()[rid][1:5]
    verdict, detail = prove(row, top, method, size, compare, work)
    print(rid, verdict, detail)
    return 0 if verdict == "proved" else 1


if __name__ == "__main__":
    sys.exit(main())
