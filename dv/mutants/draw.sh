#!/usr/bin/env bash
# Usage: bash dv/mutants/draw.sh [rtl/file.sv ...]
set -euo pipefail
cd "$(dirname "$0")/../.."

export CONTROL=${CONTROL:-15}
export DATA=${DATA:-15}
export SEED_TEXT=${SEED_TEXT:-lvt-mutants}

# Unit sources as committed, without packages and the reset synchronizer
units=$(git ls-tree --name-only HEAD rtl/ | grep -E \
  '^rtl/lvt_(front.*|glitch|qualifier|bitrec.*|dec_.*|fe_reg|slot|cmp|cond|tree|seq.*|stamp|regs.*|top)\.sv$' |
  grep -v -e '_pkg\.sv$' -e '^rtl/lvt_top_large\.sv$' -e '^rtl/lvt_top_small\.sv$')

# Named files narrow the draw and add ADD_CONTROL and ADD_DATA rows from them alone.
files=$units
if [ $# -gt 0 ]; then
  for file in "$@"; do
    if ! grep -qx "$file" <<<"$units"; then
      echo "not a committed unit source: $file"
      exit 1
    fi
  done
  files="$*"
  export NAMED=1
fi

python3 - $files <<'EOF'
import os, re, subprocess, sys, tempfile

TABLE = "dv/mutants/mutants.tsv"
NOTE = "# Deliberate test bugs. run.sh applies each row to a copy under build/mutants, never to rtl/."
HEADER = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
GROUPS = [
    ("front", r"lvt_(front|glitch|qualifier)"),
    ("bitrec", r"lvt_bitrec"),
    ("decoders", r"lvt_(dec_|fe_reg|slot)"),
    ("tree", r"lvt_(cmp|cond|tree)"),
    ("seq", r"lvt_seq"),
    ("stamp_regs", r"lvt_(stamp|regs|top)"),
]
MIN_PER_GROUP = 2
MAX_PER_GROUP = 7
TESTS = {
    "front": "SEEDS=1 CLOCKS=5000 bash dv/unit/front/run.sh",
    "bitrec": "TESTS='uart_random:1 spi_random:1 spi_fast:1 boundary:1 period8:1 sjw_clamp:1' "
              "bash dv/unit/bitrec/run.sh",
    "decoders": "bash dv/unit/dec/run.sh",
    "tree": "SEEDS=1 WORDS=5000 BUILDS=large bash dv/unit/tree/run.sh",
    "seq": "bash dv/unit/seq/run.sh",
    "regs": "BUILDS=large bash dv/unit/regs/run.sh",
    "top": "make -f dv/dv.mk test TEST_LIST=dv/mutants/top.list",
}
TOP_ONLY = ("lvt_slot.sv", "lvt_stamp.sv", "lvt_top.sv")

TOKEN = re.compile(r"""\d+'[sS]?[bodhBODH][0-9a-fA-F_xzXZ?]+|'[01xzXZ]|\w+'|[$`]?\w+|
    <<<|>>>|<<|>>|===|!==|==|!=|<=|>=|&&|\|\||\|->|\|=>|->|\+\+|--|::|[-+&|^]=|\s+|.""", re.X)
CONTROL_WORDS = {"state", "valid", "enable", "en", "ready", "arm", "armed", "commit", "flush",
                 "hunt", "hunting", "busy", "active", "start", "stop", "abort", "done", "trigger",
                 "rearm", "epoch", "accept", "ack", "req", "request", "take", "taken", "restart",
                 "clear", "hold", "load", "open", "idle", "write", "read", "sel", "select"}
DECLARATION = {"logic", "wire", "reg", "input", "output", "inout", "parameter", "localparam",
               "typedef", "genvar", "int", "integer", "bit", "byte", "function", "task",
               "module", "import", "endmodule", "endfunction", "for", "struct", "enum"}


def run(*args, text_input=None):
    return subprocess.run(args, input=text_input, capture_output=True, text=True,
                          check=True).stdout


def shuffled(lines, seed):
    with tempfile.NamedTemporaryFile("w") as source:
        source.write((seed + "\n") * 65536)
        source.flush()
        out = run("shuf", "--random-source=" + source.name, text_input="".join(lines))
    return out.splitlines(keepends=True)


def group_of(path):
    for name, pattern in GROUPS:
        if re.search(pattern, path):
            return name
    raise SystemExit("no unit group for " + path)


def scripts_naming(path):
    found = subprocess.run(["git", "grep", "-l", "-F", os.path.basename(path), "HEAD", "--",
                            "dv/unit/*/run.sh"], capture_output=True, text=True).stdout
    return sorted(line.split(":", 1)[1] for line in found.splitlines())


# A file that the group's script does not compile goes to a unit script that
# does, and failing that to the top-level list.
def test_of(path, group):
    if os.path.basename(path) in TOP_ONLY:
        return TESTS["top"]
    test = TESTS["regs"] if group == "stamp_regs" else TESTS[group]
    naming = scripts_naming(path)
    if re.search(r"dv/unit/\w+/run\.sh", test).group(0) in naming:
        return test
    return "bash " + naming[0] if naming else TESTS["top"]


def tokens_of(code):
    return TOKEN.findall(code)


def assignment_index(tokens):
    depth = 0
    for index, token in enumerate(tokens):
        if token in "([{":
            depth += 1
        elif token in ")]}":
            depth -= 1
        elif depth == 0 and token in ("=", "<="):
            return index
    return -1


def matching_close(tokens, open_index):
    depth = 0
    for index in range(open_index, len(tokens)):
        if tokens[index] == "(":
            depth += 1
        elif tokens[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def negated(condition):
    if re.fullmatch(r"![\w.\[\]]+", condition):
        return condition[1:]
    if re.fullmatch(r"[\w.\[\]]+", condition):
        return "!" + condition
    return "!(" + condition + ")"


def mutate(code, operator):
    """Returns the code with the first site of operator changed, or None."""
    tokens = tokens_of(code)
    skip = assignment_index(tokens)
    simple = {"eq_to_ne": ("==", "!="), "ne_to_eq": ("!=", "=="), "lt_to_le": ("<", "<="),
              "le_to_lt": ("<=", "<"), "gt_to_ge": (">", ">="), "ge_to_gt": (">=", ">"),
              "land_to_lor": ("&&", "||"), "lor_to_land": ("||", "&&"),
              "and_to_or": ("&", "|"), "or_to_and": ("|", "&"),
              "one_to_zero": ("1'b1", "1'b0"), "zero_to_one": ("1'b0", "1'b1")}
    if operator in simple:
        old, new = simple[operator]
        for index, token in enumerate(tokens):
            if token == old and index != skip:
                return "".join(tokens[:index] + [new] + tokens[index + 1:])
        return None
    if operator in ("plus1_to_plus2", "minus1_to_minus0"):
        sign, value = ("+", "2") if operator == "plus1_to_plus2" else ("-", "0")
        for index, token in enumerate(tokens[:-2]):
            if token == sign and tokens[index + 1].isspace() and tokens[index + 2] == "1":
                return "".join(tokens[:index + 2] + [value] + tokens[index + 3:])
        return None
    if operator == "index_down":
        for index, token in enumerate(tokens[:-2]):
            if token == "[" and re.fullmatch(r"[1-9]\d*", tokens[index + 1]) \
                    and tokens[index + 2] == "]":
                lower = str(int(tokens[index + 1]) - 1)
                return "".join(tokens[:index + 1] + [lower] + tokens[index + 2:])
        return None
    if operator == "invert_condition":
        for index, token in enumerate(tokens):
            if token == "if":
                start = next((i for i in range(index + 1, len(tokens))
                              if not tokens[i].isspace()), -1)
                if start < 0 or tokens[start] != "(":
                    return None
                close = matching_close(tokens, start)
                if close < 0:
                    return None
                inner = negated("".join(tokens[start + 1:close]))
                return "".join(tokens[:start + 1]) + inner + "".join(tokens[close:])
        if tokens.count("?") != 1:
            return None
        mark = tokens.index("?")
        begin = skip + 1 if 0 <= skip < mark else 0
        while begin < mark and tokens[begin].isspace():
            begin += 1
        condition = "".join(tokens[begin:mark]).rstrip()
        if not condition or ":" in condition or condition.count("(") != condition.count(")"):
            return None
        trail = "".join(tokens[begin:mark])[len(condition):]
        return "".join(tokens[:begin]) + negated(condition) + trail + "".join(tokens[mark:])
    raise SystemExit("unknown operator " + operator)


def candidates(path, operators):
    text = run("git", "show", "HEAD:" + path)
    lines = text.split("\n")
    counts = {}
    for line in lines:
        counts[line] = counts.get(line, 0) + 1
    in_header = False
    open_parens = 0
    found = []
    for number, line in enumerate(lines, 1):
        code = line.split("//", 1)[0]
        tokens = [t for t in tokens_of(code) if not t.isspace()]
        if open_parens > 0:
            open_parens += code.count("(") - code.count(")")
            continue
        if not tokens:
            continue
        if tokens[0] == "module":
            in_header = True
        if in_header:
            if code.strip().startswith(");"):
                in_header = False
            continue
        if tokens[0].startswith("`") or {"assert", "assume", "cover", "property"} & set(tokens):
            open_parens = code.count("(") - code.count(")")
            continue
        first = tokens[0]
        typed = re.fullmatch(r"\w+_[te]", first) and len(tokens) > 1 \
            and re.fullmatch(r"\w+", tokens[1])
        if first in DECLARATION or typed:
            continue
        if re.search(r"begin\s*:\s*g_", code) or counts[line] != 1:
            continue
        applicable = [name for name in operators if mutate(code, name) is not None]
        if not applicable:
            continue
        words = set()
        for token in tokens:
            words.update(token.lower().split("_"))
        control = bool({"if", "case", "?"} & set(tokens)) or bool(words & CONTROL_WORDS)
        found.append((path, number, "control" if control else "data", line))
    return found


# CANDIDATES
operators = [line.split("\t")[0] for line in open("dv/mutants/operators.txt").read().splitlines()]

rows = []
if os.path.exists(TABLE):
    lines = [line for line in open(TABLE).read().splitlines() if line and line[0] != "#"]
    rows = [line.split("\t") for line in lines[1:]]
taken = {(row[2], row[6]) for row in rows}
have = {"control": 0, "data": 0}
per_group = {name: 0 for name, _ in GROUPS}
for row in rows:
    have[row[4]] += 1
    per_group[row[1]] += 1
need = {"control": max(0, int(os.environ["CONTROL"]) - have["control"]),
        "data": max(0, int(os.environ["DATA"]) - have["data"])}
named = "NAMED" in os.environ
if named:
    need = {"control": int(os.environ.get("ADD_CONTROL", need["control"])),
            "data": int(os.environ.get("ADD_DATA", need["data"]))}

pool = []
for path in sys.argv[1:]:
    for found in candidates(path, operators):
        if (found[0], found[3]) not in taken:
            pool.append("%s\t%d\t%s\t%s\n" % found)

# DRAW
order = [line.rstrip("\n").split("\t", 3) for line in shuffled(sorted(pool), os.environ["SEED_TEXT"])]
picked = []


def take(entry):
    group = group_of(entry[0])
    if need[entry[2]] <= 0 or entry in picked:
        return
    if per_group[group] >= MAX_PER_GROUP and not named:
        return
    need[entry[2]] -= 1
    per_group[group] += 1
    picked.append(entry)


for name, _ in GROUPS:
    for entry in order:
        if group_of(entry[0]) == name and per_group[name] < MIN_PER_GROUP and not named:
            take(entry)
for entry in order:
    take(entry)

# OPERATORS
# Every row gets its own operator order, seeded by its id, so a later draw
# never changes the operators of earlier rows.
next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1
for entry in picked:
    path, number, kind, line = entry
    mutant_id = "m%02d" % next_id
    next_id += 1
    code, comment = (line.split("//", 1) + [None])[:2]
    operator = None
    for name in shuffled([op + "\n" for op in operators], os.environ["SEED_TEXT"] + " " + mutant_id):
        changed = mutate(code, name.strip())
        if changed is not None:
            operator = name.strip()
            break
    new = changed + ("//" + comment if comment is not None else "")
    group = group_of(path)
    rows.append([mutant_id, group, path, number, kind, operator, line, new, test_of(path, group)])

with open(TABLE, "w") as table:
    table.write(NOTE + "\n" + "\t".join(HEADER) + "\n")
    for row in rows:
        table.write("\t".join(str(field) for field in row) + "\n")
print("%d rows added, %d in the table" % (len(picked), len(rows)))
EOF
