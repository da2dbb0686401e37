#!/usr/bin/env bash
# Draws the mutant lines once and writes mutants.tsv; later draws only add rows.
# Usage: draw.sh [COUNT [SEED]]         first draw, half control and half data
#        draw.sh --add COUNT [SEED]     adds COUNT rows to the table
set -euo pipefail
cd "$(dirname "$0")/../.."

add=0
if [ "${1:-}" = "--add" ]; then
  add=1
  shift
fi
count="${1:-30}"
seed="${2:-bazaruto}"
table=dv/mutants/mutants.tsv
if [ "$add" = 0 ] && [ -s "$table" ]; then
  echo "draw.sh: $table exists; rows are only added (--add COUNT)" >&2
  exit 1
fi
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# one random stream for every draw, so a draw can be repeated
stream() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

# candidate lines: logic of the eight units, outside comments and assertions
for f in rtl/bzm_req*.sv rtl/bzm_mshr*.sv rtl/bzm_scope.sv rtl/bzm_fair.sv \
         rtl/bzm_data*.sv rtl/bzm_wb.sv rtl/bzm_axi*.sv rtl/bzm_csr.sv; do
  awk -v file="$f" '
    /^`ifndef SYNTHESIS/ || /ASSERTIONS/ { stop = 1 }
    stop { next }
    /^[[:space:]]*\/\// { next }
    /(assign|<=|=)/ && /(==|!=|&&|\|\||<|>|\+|-|~|!|1'\''b[01]|\?)/ && !/localparam|parameter|typedef|input|output|logic|for \(/ {
      kind = ($0 ~ /(if \(|\?|&&|\|\||==|!=|valid|ready|state|_nxt\[.*\] = 1'\''b)/) ? "control" : "data"
      printf "%s\t%d\t%s\t%s\n", file, NR, kind, $0
    }' "$f"
done > "$work/candidates.tsv"

# each class is shuffled whole; the first lines that an operator applies to are kept
grep -P '\tcontrol\t' "$work/candidates.tsv" | shuf --random-source=<(stream) > "$work/control.tsv"
grep -P '\tdata\t' "$work/candidates.tsv" | shuf --random-source=<(stream) > "$work/data.tsv"

# fixed operator list, first match on the line is mutated
python3 - "$work/control.tsv" "$work/data.tsv" "$table" "$count" "$add" <<'PY'
import re, sys, os
ops = [("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), ("<=", "<"), (">=", ">"),
       (" < ", " <= "), (" > ", " >= "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
       (" + ", " - "), (" - ", " + "), ("~", ""), ("!", "")]
units = [("bzm_req", "req"), ("bzm_mshr", "mshr"), ("bzm_scope", "scope"), ("bzm_fair", "fair"),
         ("bzm_data", "data"), ("bzm_wb", "wb"), ("bzm_axi", "axi"), ("bzm_csr", "csr")]
tests = {"mshr": "unit-mshr", "scope": "unit-scope", "csr": "unit-csr"}
control_path, data_path, table, want, add = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4]), sys.argv[5] == "1"

existing = open(table).read().splitlines() if os.path.exists(table) else []
held = [r.split("\t") for r in existing if r.startswith("M")]
taken_lines = {(r[1], r[5]) for r in held}
in_class = {"control": sum(r[4] == "control" for r in held), "data": sum(r[4] == "data" for r in held)}
next_id = max([int(r[0][1:]) for r in held] + [0]) + 1

# An added row goes to the class with fewer rows, so the table stays half control logic.
if add:
    quota = {"control": 0, "data": 0}
    for _ in range(want):
        kind = "control" if in_class["control"] + quota["control"] <= in_class["data"] + quota["data"] else "data"
        quota[kind] += 1
else:
    quota = {"control": want // 2, "data": want - want // 2}

rows = []
for kind, path in (("control", control_path), ("data", data_path)):
    taken = 0
    for line in open(path):
        if taken == quota[kind]:
            break
        f, n, _, text = line.rstrip("\n").split("\t", 3)
        if (f, text.strip()) in taken_lines:
            continue
        new = None
        for old, rep in ops:
            if old == "<=" and re.search(r"^\s*\w[\w\[\]\.\s]*<=", text):
                continue
            if old in text:
                new = text.replace(old, rep, 1)
                break
        if new is None or new == text:
            continue
        unit = next(u for p, u in units if os.path.basename(f).startswith(p))
        rows.append((f, n, unit, kind, text.strip(), new.strip(), tests.get(unit, "tb:rand_mixed")))
        taken += 1
    if taken < quota[kind]:
        sys.exit("draw.sh: only %d %s lines left to draw" % (taken, kind))

with open(table, "a") as out:
    if not existing:
        out.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        out.write("id\tfile\tline\tunit\tkind\told\tnew\ttest\n")
    for r in rows:
        out.write("M%02d\t" % next_id + "\t".join(map(str, r)) + "\n")
        next_id += 1
PY
echo "drew into $table"
