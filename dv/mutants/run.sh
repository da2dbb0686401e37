#!/usr/bin/env bash
# Applies each mutant of the table to a copy of the RTL and runs its catching test.
# Usage: run.sh OUT_DIR [UNIT...]   (no units: every row)
# MUTANT_JOBS rows run at once (default: every core), each in its own copy and build folder,
# with MUTANT_BUILD_JOBS compile jobs each. MUTANT_IDS="M01 M20" limits the run to those rows.
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)
out="${1:?output folder}"
shift
mkdir -p "$out"
out=$(cd "$out" && pwd)
units=" $* "
ids=" ${MUTANT_IDS:-} "
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
sim="${SIM:?SIM must name the simulator command}"
sim_verilate="${SIM_VERILATE:?SIM_VERILATE must name the simulator build command}"
sim_elab="${SIM_ELAB:?SIM_ELAB must name the simulator elaboration command}"
cores=$(nproc)
jobs="${MUTANT_JOBS:-$cores}"
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
# cores of one row's build, so that the rows together fill the machine once
build_jobs="${MUTANT_BUILD_JOBS:-$(( cores / jobs ))}"
[ "$build_jobs" -ge 1 ] 2>/dev/null || build_jobs=1
results="$out/results.tsv"
# every row starts its test from the same random initial state, so a kill repeats run to run
init_seed="${MUTANT_INIT_SEED:-1}"

# apply one row to a fresh copy, matching the old text nearest the recorded line
apply() {
  local dir="$1" file="$2" line="$3" old="$4" new="$5"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  ln -s "$root/dv" "$dir/dv"
  ln -s "$root/include" "$dir/include"
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(3)
hits = [i for i, text in enumerate(lines) if text.strip() == old]
if not hits:
    sys.exit(3)
i = min(hits, key=lambda k: abs(k + 1 - line))
indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
lines[i] = indent + new
open(path, "w").write("\n".join(lines))
PY
}

# exit 0 passed, 2 no build, 124 wall-clock limit, anything else failed
run_test() {
  local dir="$1" test="$2" log="$3"
  case "$test" in
    unit-csr)
      (cd "$dir" && verilator --cc --exe --build -j "$build_jobs" --assert --public-flat-rw -x-initial unique \
        -x-assign unique --top-module csr_harness --Mdir build -o tb -CFLAGS -I"$dir/include" \
        -f dv/unit/csr/files.f dv/unit/csr/tb.cpp) > "$log.build" 2>&1 || return 2
      (cd "$dir" && timeout 600 ./build/tb +seed=1 +verilator+rand+reset+2 +verilator+seed+1) > "$log" 2>&1
      ;;
    unit-*)
      local unit="${test#unit-}"
      (cd "$dir" && $sim_elab -f "dv/unit/$unit/files.f" "dv/unit/$unit/tb.sv" --top tb) > "$log.build" 2>&1 \
        || return 2
      (cd "$dir" && timeout 600 $sim -f "dv/unit/$unit/files.f" "dv/unit/$unit/tb.sv" --top tb --seed 1) > "$log" 2>&1
      ;;
    tb:*)
      local name="${test#tb:}"
      (cd "$dir" && $sim_verilate --cc --exe --build -j "$build_jobs" --output-groups 64 --top-module bzm_top \
        --assert -x-assign unique \
        -x-initial unique -Wno-fatal -Wno-lint -Wno-style \
        -CFLAGS "-O2 -std=c++17 -I$root/dv/tb -I$root/include" \
        -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2" --Mdir build -F rtl/bzm_sim.f \
        "$root"/dv/tb/*.cpp) > "$log.build" 2>&1 || return 2
      local cycles
      cycles=$(awk -v n="$name" '$1 == n && $2 == 1 { print $3; exit }' dv/tests/cases/regress.list)
      (cd "$dir" && timeout 900 ./build/Vbzm_top +test="$name" +seed=1 +cycles="${cycles:-60000}" \
        +init_seed="$init_seed") > "$log" 2>&1
      ;;
    *)
      echo "unknown test kind $test" > "$log"
      return 2
      ;;
  esac
}

# one row in its own copy, with the outcome in OUT/ID.outcome
run_row() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6"
  local dir="$out/$id" outcome start
  start=$(date +%s)
  if ! apply "$dir" "$file" "$line" "$old" "$new"; then
    outcome="gone"
  else
    run_test "$dir" "$test" "$out/$id.log"
    case $? in
      0) outcome="survived" ;;
      2) outcome="no-build" ;;
      124) outcome="timeout" ;;
      *) outcome="killed" ;;
    esac
  fi
  if [ "$outcome" = "survived" ] && [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    outcome="waived"
  fi
  rm -rf "$dir"
  printf '%s\t%s\n' "$outcome" "$(( $(date +%s) - start ))" > "$out/$id.outcome"
  printf '%-4s %-9s %4ss  %s\n' "$id" "$outcome" "$(( $(date +%s) - start ))" "$test"
}

declare -a rows
while IFS=$'\t' read -r id file line unit kind old new test; do
  case "$id" in ''|'#'*|id) continue ;; esac
  [ "$units" = "  " ] || case "$units" in *" $unit "*) ;; *) continue ;; esac
  [ "$ids" = "  " ] || case "$ids" in *" $id "*) ;; *) continue ;; esac
  rows+=("$id")
  rm -f "$out/$id.outcome"
  run_row "$id" "$file" "$line" "$old" "$new" "$test" < /dev/null &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done < "$table"
wait

echo "rows: ${#rows[@]}, $jobs at once, builds with -j $build_jobs"
if [ "${#rows[@]}" -eq 0 ]; then
  echo "mutants: no row selected"
  exit 1
fi

# A survivor, a wall-clock time-out, a row that does not build and a row whose line is gone
# all fail the run. Only a kill or a written waiver passes.
printf 'id\tunit\toutcome\tseconds\n' > "$results"
failed=0
while IFS=$'\t' read -r id file line unit kind old new test; do
  case " ${rows[*]} " in *" $id "*) ;; *) continue ;; esac
  outcome=$(cut -f1 "$out/$id.outcome" 2>/dev/null || echo "lost")
  seconds=$(cut -f2 "$out/$id.outcome" 2>/dev/null || echo "?")
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$outcome" "$seconds" >> "$results"
  case "$outcome" in killed|waived) ;; *) failed=$((failed + 1)) ;; esac
done < "$table"

column -t "$results"
killed=$(grep -c "	killed	" "$results")
waived=$(grep -c "	waived	" "$results")
echo "mutants: $killed killed, $waived waived, $failed not killed (survived, timed out, no build or gone)"
# the requirements allow two waivers over the whole table
listed=$(grep -c "^M[0-9]" "$waivers" 2>/dev/null)
if [ "${listed:-0}" -gt 2 ]; then
  echo "mutants: $listed waivers listed, at most 2 allowed"
  failed=$((failed + 1))
fi
[ "$failed" -eq 0 ]
