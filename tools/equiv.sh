#!/bin/sh
set -u

synth=${SYNTH:-gatesyn}
equiv=${EQUIV:-eqcheck}
out=$EQUIV_OUT
inputs="$out/in"

# eqcheck refuses inputs in its working folder and paths through symbolic links, so it
# runs in the real path of the output folder with every input one folder below.
rm -rf "$out"
mkdir -p "$inputs"
out=$(cd "$out" && pwd -P)
inputs="$out/in"

# REFERENCE
lib_options=""
for lib in $EQUIV_LIBS; do
  lib_options="$lib_options --lib $lib"
done
# shellcheck disable=SC2086
if ! $synth ref --top "$EQUIV_TOP" $lib_options -o "$inputs/ref.v" --findings "$inputs/findings.txt" \
    $(cat "$EQUIV_FILELIST") > "$out/ref.log" 2>&1; then
  tail -n 20 "$out/ref.log"
  echo "equiv: the reference was not written, log in $out/ref.log"
  exit 1
fi

# Where the RTL leaves a value open (an x default, an undriven bit, a full or parallel
# case), synthesis may pick any value for it, so those x are don't cares in the proof.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$inputs/findings.txt"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case) ' "$inputs/findings.txt" > "$out/open_values.txt"
fi

# NETLIST AND HINTS
if [ ! -f "$EQUIV_NETLIST" ] || [ ! -d "$EQUIV_STAGES" ]; then
  echo "equiv: netlist $EQUIV_NETLIST or stages $EQUIV_STAGES missing"
  exit 1
fi
cp "$EQUIV_NETLIST" "$inputs/net.v"
cp -r "$EQUIV_STAGES" "$inputs/stages"

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$EQUIV_TOP'"
  echo "verilog_design2_top: '$EQUIV_TOP'"
  printf "liberty_files: ["
  separator=""
  for lib in $EQUIV_LIBS; do
    printf "%s'%s'" "$separator" "$lib"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['$EQUIV_CLOCK']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $EQUIV_BUDGET"
  echo "threads: ${EQUIV_THREADS:-3}"
  echo "report_json: 'report.json'"
} > "$out/job.yaml"

# PROOF
# Only exit 0 is a proof. Exit 2 (no answer) can hide a real difference, so it fails too.
status=0
(cd "$out" && $equiv --config job.yaml) > "$out/equiv.log" 2>&1 || status=$?
tail -n 5 "$out/equiv.log"
echo "exit $status" > "$out/result.txt"
if [ "$status" -ne 0 ]; then
  echo "equiv: $EQUIV_TOP is not proved equal to its RTL (exit $status), log in $out/equiv.log"
  exit 1
fi
echo "equiv: $EQUIV_TOP proved equal to its RTL"
