#!/bin/bash
# Draw one-line RTL faults and append them to mutants.tsv.
# usage: dv/mutants/draw.sh COUNT [file list]
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?usage: draw.sh COUNT [file list]}
list=${2:-rtl/brg.f}
here=dv/mutants
table=$here/mutants.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is a one-line fault that run.py plants in a temporary copy of the RTL to check that a test catches it. None of them is ever applied to the product."
    printf 'id\tfile\tline\told\tnew\ttb_dir\ttests\tseed\n'
  } >"$table"
fi

# candidate lines, split into control and data
python3 - "$list" "$table" "$work" <<'EOF'
import re, sys
flist, table, work = sys.argv[1:4]

def files(path):
    out = []
    for raw in open(path):
        line = raw.split('//')[0].split('#')[0].split()
        i = 0
        while i < len(line):
            tok = line[i]
            if tok == '-f':
                out += files(line[i + 1]); i += 2; continue
            if tok.endswith(('.sv', '.v')):
                out.append(tok)
            i += 1
    return out

skip_file = re.compile(r'(^|/)brg_pkg\.sv$|^rtl/lib/')
decl = re.compile(r'^\s*(logic|wire|reg|bit|int|integer|localparam|parameter|typedef|genvar|input|output|inout|import|function|endfunction|task|endtask|module|endmodule|automatic|return)\b')
noise = re.compile(r'^\s*(begin|end|else|endcase|default\s*:\s*;|end\s+else(\s+begin)?|`\w+.*)\s*(//.*)?$')
check = re.compile(r'\b(assert|assume|cover|property|endproperty|sequence|endsequence|disable\s+iff)\b|\$(error|fatal|warning|info|display)')
control = re.compile(r'\bif\s*\(|\bcase\s*\(|\?|state|_en\b|enable|valid|ready|busy|done|stall|grant|hold|start|_go\b')
have_op = re.compile(r"==|!=|&&|\|\||(?<![<])<(?![<=])|(?<![->=])>|\+(?![+:=])|(?<![-])-(?![-:=>])|&|\||\^|!|~|\[\d+\]|\d+'[bdh]|'[01]\b|\bif\s*\(")

seen = set()
for row in open(table):
    f = row.rstrip('\n').split('\t')
    if len(f) >= 4 and f[0].isdigit():
        seen.add((f[1], f[3]))

out = {'control': [], 'data': []}
for path in files(flist):
    if skip_file.search(path):
        continue
    lines = open(path).read().split('\n')
    codes = [l.split('//')[0] for l in lines]
    count = len(lines)
    skip = [False] * count
    body = [False] * count

    # simulation-only regions, properties and sequences
    guards = []
    in_check = False
    for i, c in enumerate(codes):
        m = re.match(r'\s*`(ifdef|ifndef)\s+(\w+)', c)
        if m:
            guards.append(re.search(r'SYNTHESIS|FORMAL|ASSERT|SIM', m.group(2)) is not None)
        elif re.match(r'\s*`endif', c) and guards:
            guards.pop()
        if re.search(r'\b(property|sequence)\b', c) and not re.search(r'\bend(property|sequence)\b', c):
            in_check = True
        skip[i] = any(guards) or in_check or c.strip().startswith('`')
        if re.search(r'\bend(property|sequence)\b', c):
            in_check = False

    # always blocks, skipping those that hold checks
    i = 0
    while i < count:
        if not re.match(r'\s*always(_ff|_comb|_latch)?\b', codes[i]):
            i += 1
            continue
        depth = len(re.findall(r'\bbegin\b', codes[i])) - len(re.findall(r'\bend\b', codes[i]))
        j = i
        if depth <= 0:
            while j < count - 1 and not codes[j].rstrip().endswith(';'):
                j += 1
        else:
            while depth > 0 and j < count - 1:
                j += 1
                depth += len(re.findall(r'\bbegin\b', codes[j])) - len(re.findall(r'\bend\b', codes[j]))
        if not any(check.search(codes[k]) for k in range(i, j + 1)):
            for k in range(i + 1, j + 1):
                body[k] = True
        i = j + 1

    for i, text in enumerate(lines):
        code = codes[i]
        if skip[i] or '\t' in text or not (body[i] or re.match(r'\s*assign\b', code)):
            continue
        if decl.match(code) or noise.match(text) or check.search(code) or not code.strip():
            continue
        if not have_op.search(code) or (path, text) in seen:
            continue
        kind = 'control' if control.search(code) else 'data'
        out[kind].append(f'{path}\t{i + 1}\t{text}')
for kind in out:
    open(f'{work}/{kind}', 'w').write(''.join(l + '\n' for l in out[kind]))
EOF

# half on control lines, drawn once with a fixed random source
half=$(((count + 1) / 2))
shuf --random-source=$here/seed "$work/control" >"$work/control.shuf"
shuf --random-source=$here/seed "$work/data" >"$work/data.shuf"
ncontrol=$(wc -l <"$work/control.shuf")
ndata=$(wc -l <"$work/data.shuf")
take_control=$half
take_data=$((count - half))
if [ "$ndata" -lt "$take_data" ]; then take_control=$((count - ndata)); take_data=$ndata; fi
if [ "$ncontrol" -lt "$take_control" ]; then take_control=$ncontrol; take_data=$((count - ncontrol)); fi
{
  head -n "$take_control" "$work/control.shuf" | sed 's/^/control\t/'
  head -n "$take_data" "$work/data.shuf" | sed 's/^/data\t/'
} >"$work/drawn"
echo "candidates: $ncontrol control, $ndata data; drawn $(grep -c '^control' "$work/drawn") control, $(grep -c '^data' "$work/drawn") data"

# one fault per line from the fixed operator list
python3 - "$table" "$work/drawn" $here/units.map <<'EOF'
import re, sys
table, drawn, mapfile = sys.argv[1:4]

def paren_end(s, i):
    depth = 0
    for j in range(i, len(s)):
        depth += {'(': 1, ')': -1}.get(s[j], 0)
        if depth == 0:
            return j
    return -1

def force_cond(code, rid):
    m = re.search(r'\bif\s*\(', code)
    if not m:
        return None
    end = paren_end(code, m.end() - 1)
    if end < 0:
        return None
    value = "1'b1" if rid % 2 else "1'b0"
    return code[:m.end()] + value + code[end:]

def bump_const(code, rid):
    m = re.search(r"(\d+)'([bdh])([0-9a-fA-F_]+)|'([01])\b", code)
    if not m:
        return None
    if m.group(4) is not None:
        return code[:m.start()] + ("'1" if m.group(4) == '0' else "'0") + code[m.end():]
    width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace('_', '')
    radix = {'b': 2, 'd': 10, 'h': 16}[base]
    value = (int(digits, radix) + 1) % (1 << width)
    text = {'b': format(value, 'b'), 'd': str(value), 'h': format(value, 'x')}[base]
    return code[:m.start()] + f"{width}'{base}{text}" + code[m.end():]

def change_bit(code, rid):
    m = re.search(r'\[(\d+)\]', code)
    if not m:
        return None
    return code[:m.start()] + f'[{int(m.group(1)) ^ 1}]' + code[m.end():]

def swap(pattern, new):
    def op(code, rid):
        m = re.search(pattern, code)
        return None if not m else code[:m.start()] + new + code[m.end():]
    return op

ops = {
    'cond': force_cond,
    'eq': swap(r'==', '!='),
    'ne': swap(r'!=', '=='),
    'land': swap(r'&&', '||'),
    'lor': swap(r'\|\|', '&&'),
    'not': swap(r'!(?!=)', ''),
    'lt': swap(r'(?<![<])<(?![<=])', '<='),
    'gt': swap(r'(?<![->=])>(?![>=])', '>='),
    'ge': swap(r'>=', '>'),
    'const': bump_const,
    'and': swap(r'(?<![&])&(?![&=])', '|'),
    'or': swap(r'(?<![|])\|(?![|=])', '&'),
    'xor': swap(r'(?<![~])\^(?![~=])', '|'),
    'inv': swap(r'~(?![&|^])', ''),
    'bit': change_bit,
    'add': swap(r'(?<![+])\+(?![+:=])', '-'),
    'sub': swap(r'(?<![-])-(?![-:=>])', '+'),
}
order = {
    'control': ['cond', 'eq', 'ne', 'land', 'lor', 'not', 'lt', 'gt', 'ge', 'const', 'and', 'or',
                'xor', 'inv', 'bit', 'add', 'sub'],
    'data': ['add', 'sub', 'and', 'or', 'xor', 'inv', 'bit', 'const', 'eq', 'ne', 'lt', 'gt', 'ge',
             'land', 'lor', 'not', 'cond'],
}

units = []
for raw in open(mapfile):
    f = raw.split('#')[0].split()
    if len(f) == 4:
        units.append(f)
units.sort(key=lambda u: -len(u[0]))

rid = 0
for row in open(table):
    f = row.split('\t')
    if f[0].isdigit():
        rid = max(rid, int(f[0]))

with open(table, 'a') as out:
    for row in open(drawn):
        kind, path, line, text = row.rstrip('\n').split('\t', 3)
        rid += 1
        code, sep, comment = text.partition('//')
        names = order[kind]
        start = rid % len(names)
        new = None
        for name in names[start:] + names[:start]:
            new = ops[name](code, rid)
            if new is not None and new != code:
                break
            new = None
        if new is None:
            rid -= 1
            continue
        new = new + sep + comment
        unit = next((u for u in units if path.startswith(u[0])), ['-', '-', '-', '-'])
        out.write('\t'.join([str(rid), path, line, text, new, unit[1], unit[2], unit[3]]) + '\n')
        if unit[1] == '-':
            print(f'row {rid}: no test mapped for {path}', file=sys.stderr)
EOF
echo "rows now: $(grep -c '^[0-9]' "$table")"
