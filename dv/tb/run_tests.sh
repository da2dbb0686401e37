#!/usr/bin/env bash
set -u

bin=""
sim_bin=""
list="dv/tests/cases/regress.list"
known="dv/tests/known_issues.list"
logs="build/tb/logs"
coverage=""
no_sim=0
only=""
jobs=$(nproc)
wall=600
init_base=""

while [ $# -gt 0 ]; do
  case "$1" in
    --bin) bin="$2"; shift 2 ;;
    --sim-bin) sim_bin="$2"; shift 2 ;;
    --list) list="$2"; shift 2 ;;
    --known) known="$2"; shift 2 ;;
    --logs) logs="$2"; shift 2 ;;
    --coverage) coverage="$2"; shift 2 ;;
    --no-sim) no_sim=1; shift ;;
    --only) only="$2"; shift 2 ;;
    -j) jobs="$2"; shift 2 ;;
    --init-seed) init_base="$2"; shift 2 ;;
    *) echo "run_tests.sh: unknown option $1" >&2; exit 2 ;;
  esac
done

if [ -z "$bin" ] || [ ! -f "$list" ]; then
  echo "run_tests.sh: need --bin and a readable --list" >&2
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$logs"
[ -n "$coverage" ] && mkdir -p "$coverage"

# INITIAL STATE SEEDS
# Each run starts from its own random initial state. Its seed follows from the base seed, the
# test and its seed, so --init-seed with the printed base replays the whole list.
[ -n "$init_base" ] || init_base=$(od -An -N4 -tu4 /dev/urandom | tr -d ' ')
echo "initial state base seed $init_base (replay with --init-seed $init_base)"
init_seed() {
  local sum
  sum=$(printf '%s %s %s' "$init_base" "$1" "$2" | cksum | cut -d' ' -f1)
  echo $(( sum % 2147483647 + 1 ))
}

# one test per line: name seed cycles [sim]
run_one() {
  local name="$1" seed="$2" cycles="$3" flag="$4"
  local exe="$bin" log="$logs/$name.$seed.log" extra="" init
  if [ "$flag" = "sim" ] && [ "$no_sim" = 0 ]; then
    exe="$sim_bin"
    log="$logs/$name.$seed.sim.log"
  fi
  [ -n "$coverage" ] && extra="+cov=$coverage/$name.$seed.dat"
  init=$(init_seed "$name" "$seed")
  echo "$exe +test=$name +seed=$seed +cycles=$cycles +init_seed=$init" > "$log.cmd"
  local start=$(date +%s)
  if [ -z "$exe" ] || [ ! -x "$exe" ]; then
    echo "no executable for $name ($flag)" > "$log"
    echo "1" > "$log.rc"
    return
  fi
  timeout "$wall" "$exe" +test="$name" +seed="$seed" +cycles="$cycles" +init_seed="$init" $extra > "$log" 2>&1
  local rc=$?
  # a run that did not start from the seed it was given fails, whatever it reports
  if [ "$rc" = 0 ] && ! grep -q "^initial state: random, seed $init (given" "$log"; then
    echo "ERROR: the log does not show a random initial state from seed $init" >> "$log"
    rc=1
  fi
  echo "$rc" > "$log.rc"
  echo "$(( $(date +%s) - start ))" > "$log.time"
}

declare -a names seeds cycles flags
while read -r name seed budget flag _; do
  case "$name" in ''|\#*) continue ;; esac
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  names+=("$name"); seeds+=("$seed"); cycles+=("$budget"); flags+=("${flag:-}")
done < "$list"

# longest budgets first, so the last test to start is a short one
running=0
for i in $(for k in "${!names[@]}"; do echo "${cycles[$k]} $k"; done | sort -rn -k1,1 -s | cut -d' ' -f2); do
  run_one "${names[$i]}" "${seeds[$i]}" "${cycles[$i]}" "${flags[$i]}" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
known_failed=0
for i in "${!names[@]}"; do
  name="${names[$i]}"; seed="${seeds[$i]}"; flag="${flags[$i]}"
  log="$logs/$name.$seed.log"
  [ "$flag" = "sim" ] && [ "$no_sim" = 0 ] && log="$logs/$name.$seed.sim.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 1)
  secs=$(cat "$log.time" 2>/dev/null || echo "?")
  reason=""
  # an entry names a test (every seed) or test/seed
  [ -f "$known" ] && reason=$(awk -v n="$name" -v ns="$name/$seed" \
    '$1 == ns || $1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known")
  figures=$(grep -E '^UC[0-9]' "$log" 2>/dev/null)
  [ -n "$figures" ] && echo "$figures"
  if [ "$rc" = 0 ] && grep -q "^PASS $name " "$log"; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS  $name seed $seed ${flag:+($flag) }${secs}s  (listed as a known issue: remove it from the list)"
    else
      echo "PASS  $name seed $seed ${flag:+($flag) }${secs}s"
    fi
  else
    [ "$rc" = 124 ] && echo "wall-clock limit of ${wall}s reached" >> "$log"
    if [ -n "$reason" ]; then
      known_failed=$((known_failed + 1))
      echo "KNOWN $name seed $seed ${flag:+($flag) }: $reason"
    else
      failed=$((failed + 1))
      echo "FAIL  $name seed $seed ${flag:+($flag) }${secs}s  (log $log)"
      echo "      replay: $(cat "$log.cmd" 2>/dev/null)"
    fi
    grep -E '^ERROR|no executable|wall-clock' "$log" 2>/dev/null | sed -E 's/^ERROR @[0-9]+: //; s/[0-9a-f]*[0-9][0-9a-f]*/N/g' \
      | sort | uniq -c | sort -rn | head -4 | cut -c1-160 | sed 's/^/      /'
  fi
done

if [ -n "$coverage" ]; then
  dats=$(ls "$coverage"/*.dat 2>/dev/null | grep -v merged.dat)
  if [ -n "$dats" ]; then
    verilator_coverage --write "$coverage/merged.dat" $dats > /dev/null
    verilator_coverage --write-info "$coverage/merged.info" "$coverage/merged.dat" > /dev/null
    echo "coverage data: $coverage/merged.dat, $coverage/merged.info"
  fi
fi

echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" = 0 ]
