import hashlib
import os
import re
import sys

NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(r"^module\s+" + NAME)
INSTANCE = re.compile(r"^(\s+)" + NAME + r"(\s+" + NAME + r"\s*\()")
ENDMODULE = re.compile(r"^endmodule\b")
MAX_NAME = 80


# Escaped names such as \brg_fifo$brg_top.u_csr.u_evt_fifo become plain identifiers
# that can name a file. Verilator shortens a name of more than about 100 characters to a
# hash before it looks for the file, so longer names are cut and given a hash here.
def plain(name, prefix, taken):
    base = prefix + re.sub(r"\W", "_", name.lstrip("\\"))
    if len(base) > MAX_NAME:
        base = base[: MAX_NAME - 9] + "_" + hashlib.md5(name.encode()).hexdigest()[:8]
    result = base
    count = 1
    while result in taken:
        result = f"{base}_{count}"
        count += 1
    taken.add(result)
    return result


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: brg_gate_rename.py <prefix> <top> <netlist> <folder> <min_cells>")
    prefix, top, netlist, folder, min_cells = sys.argv[1:]

    # module names
    names = {}
    taken = set()
    with open(netlist) as source:
        for line in source:
            match = MODULE.match(line)
            if match:
                names[match.group(1)] = plain(match.group(1), prefix, taken)
    if top not in names:
        sys.exit(f"brg_gate_rename: no module {top} in {netlist}")

    # declarations and instances
    # Each module goes to a file of its own name, so that a Verilator run reads only the
    # modules below its top from the library folder.
    os.makedirs(folder, exist_ok=True)
    children = {}
    cells = {}
    instances = 0
    current = None
    target = None
    with open(netlist) as source:
        for line in source:
            match = MODULE.match(line)
            if match:
                current = match.group(1)
                children[current] = []
                cells[current] = 0
                target = open(os.path.join(folder, names[current] + ".v"), "w")
                line = line[: match.start(1)] + names[current] + line[match.end(1) :]
            elif current is not None:
                match = INSTANCE.match(line)
                if match and match.group(2) in names:
                    line = match.group(1) + names[match.group(2)] + " " + line[match.start(3) :].lstrip()
                    instances += 1
                    children[current].append(match.group(2))
                elif match:
                    cells[current] += 1
            if target is not None:
                target.write(line)
            if ENDMODULE.match(line):
                current = None
                if target is not None:
                    target.close()
                    target = None

    # blocks
    # An instance below the top of at least min_cells cells and macros is a block, which
    # is verilated into a library of its own. The list goes to standard output.
    def total(module):
        return cells[module] + sum(total(child) for child in children[module])

    # largest first, so that parallel builds end together
    blocks = sorted({child for child in children[top] if total(child) >= int(min_cells)}, key=total)
    blocks.reverse()
    for block in blocks:
        print(names[block])
    print(
        f"brg_gate_rename: {len(names)} modules, {instances} instances of them, "
        f"{total(top)} cells and macros, {len(blocks)} blocks",
        file=sys.stderr,
    )


if __name__ == "__main__":
    main()
