#!/usr/bin/env bash
# Compares one unit with a mutant row applied against the unit itself, from reset, with eqcheck.
# Usage: mutant_equiv.sh OUT_DIR ID TOP FILE...   (FILE: the unit's sources, macro models among them)
# SYNTH_LIBS names the Liberty files, macros last. Exit 0: equivalent, 1: a difference, else no answer.
set -u
cd "$(dirname "$0")/.."
out="${1:?output folder}"
id="${2:?mutant id}"
top="${3:?top module}"
shift 3
synth="${SYNTH:-gatesyn}"
equiv="${EQUIV:-eqcheck}"
export TMPDIR=/tmp

row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "mutant_equiv: no row $id"; exit 2; }
file=$(echo "$row" | cut -f2)
line=$(echo "$row" | cut -f3)
old=$(echo "$row" | cut -f6)
new=$(echo "$row" | cut -f7)

rm -rf "$out"
mkdir -p "$out/gold" "$out/mut" "$out/in"
out=$(cd "$out" && pwd)
cp "$@" "$out/gold/"
cp "$@" "$out/mut/"

# MUTANT COPY
python3 - "$out/mut/$(basename "$file")" "$line" "$old" "$new" <<'PY' || { echo "mutant_equiv: line of $id not found"; exit 2; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(3)
i = min(hits, key=lambda k: abs(k + 1 - line))
lines[i] = lines[i][:len(lines[i]) - len(lines[i].lstrip())] + new
open(path, "w").write("\n".join(lines))
PY

# REFERENCE OF THE DESIGN, NETLIST OF THE MUTANT
# Macro models are boxes in the reference and library cells in the netlist.
names=""
boxes=""
for f in "$@"; do
  names="$names $(basename "$f")"
  case "$f" in */macros/fake*) boxes="$boxes --blackbox $(basename "$f" .sv)" ;; esac
done
libs=""
for l in $SYNTH_LIBS; do libs="$libs --lib $l"; done
(cd "$out/gold" && $synth ref --top "$top" $boxes -o ref.v $names) > "$out/ref.log" 2>&1 \
  || { tail -5 "$out/ref.log"; exit 2; }
(cd "$out/mut" && $synth --top "$top" $libs --same-polarity --threads 2 --stages st -o net.v \
  $(for n in $names; do case "$n" in fake*) ;; *) echo "$n" ;; esac; done)) > "$out/synth.log" 2>&1 \
  || { tail -5 "$out/synth.log"; exit 2; }
cp "$out/gold/ref.v" "$out/in/gold.v"
cp "$out/mut/net.v" "$out/in/mut.v"
cp -r "$out/mut/st" "$out/in/st"

# CHECK FROM RESET
{
  echo "input_paths:"
  echo "  - ['in/gold.v']"
  echo "  - ['in/mut.v']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(for l in $SYNTH_LIBS; do printf "'%s', " "$l"; done | sed 's/, $//')]"
  echo "mode: reset"
  echo "reset: {i_rst_n: 0}"
  echo "reset_cycles: 1"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/st']"
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
  echo "trace_vcd: 'difference.vcd'"
  echo "budget_wall_s: 600"
} > "$out/job.yaml"
(cd "$out" && $equiv --config job.yaml) > "$out/run.log" 2>&1
status=$?
grep -E "Verdict|differ|diagnosis" "$out/run.log" | sed 's/^\[[^]]*\] \[[^]]*\] \[[^]]*\] //'
python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['why'])" "$out/report.json" 2>/dev/null
exit $status
