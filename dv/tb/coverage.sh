#!/usr/bin/env bash
set -u
data="$1"
report="$2"
min="$3"
plan="${4:-}"
known="${5:-}"

merged="$data/merged.dat"
if [ ! -s "$merged" ]; then
  echo "coverage: no merged coverage data in $data"
  exit 1
fi
rm -rf "$report"
mkdir -p "$report"
cp "$merged" "$report/merged.dat"
verilator_coverage --write-info "$report/merged.info" "$merged" || exit 1
verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$merged" > "$report/summary.txt" 2>&1 || {
  cat "$report/summary.txt"
  exit 1
}

# Every point must come from the slice's own RTL, because the excluded files are built without points.
outside=$(grep '^SF:' "$report/merged.info" | grep -v -E '^SF:(.*/)?rtl/' ; grep '^SF:.*/macros/' "$report/merged.info")
if [ -n "$outside" ]; then
  echo "coverage: points from files outside rtl/ or in rtl/macros/:"
  echo "$outside"
  exit 1
fi

# per file, from the point counts
{
  printf "%-28s %-18s %-18s\n" file lines branches
  awk -F"\001" '
    /^C / {
      file = ""; type = ""
      for (i = 2; i <= NF; i++) {
        split($i, kv, "\002")
        if (kv[1] == "f") file = kv[2]
        if (kv[1] == "t") type = kv[2]
      }
      count = $NF; sub(/.*'"'"' /, "", count)
      if (type != "line" && type != "branch") next
      total[file, type]++
      if (count + 0 > 0) hit[file, type]++
      files[file] = 1
    }
    END {
      for (f in files) {
        lt = total[f, "line"] + 0; lh = hit[f, "line"] + 0
        bt = total[f, "branch"] + 0; bh = hit[f, "branch"] + 0
        printf "%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%\n", f, lh, lt, lt ? 100 * lh / lt : 100, bh, bt, bt ? 100 * bh / bt : 100
      }
    }' "$merged" | sort
} | tee "$report/files.txt"

line=$(awk '$1 == "line" && $2 == ":" { print $3 }' "$report/summary.txt" | tr -d '%')
branch=$(awk '$1 == "branch" && $2 == ":" { print $3 }' "$report/summary.txt" | tr -d '%')
if [ -z "$line" ] || [ -z "$branch" ]; then
  echo "coverage: no line or branch figure in $report/summary.txt"
  exit 1
fi
echo "rtl/ line coverage $line% (target $min%), branch coverage $branch% (target $min%)"
echo "annotated sources in $report/annotated"
status=0
awk -v l="$line" -v b="$branch" -v m="$min" 'BEGIN { exit !(l >= m && b >= m) }' || {
  echo "coverage: below target"
  status=1
}

# TEST PLAN COVER POINTS
# Cover properties are named module.label from the coverage data, and the testbench points
# tb.name from the files the harness writes beside each run's data.
[ -z "$plan" ] && exit $status
if [ ! -s "$plan" ]; then
  echo "coverage: no cover point list $plan"
  exit 1
fi
{
  awk -F"\001" '
    /^C / {
      page = ""; label = ""
      for (i = 2; i <= NF; i++) {
        split($i, kv, "\002")
        if (kv[1] == "page") page = kv[2]
        if (kv[1] == "o") label = kv[2]
      }
      if (page !~ /^v_user\//) next
      count = $NF; sub(/.*'"'"' /, "", count)
      sum[substr(page, 8) "." label] += count
    }
    END { for (p in sum) print p, sum[p] }' "$merged"
  cat "$data"/*.points 2>/dev/null | awk 'NF == 2 { sum[$1] += $2 } END { for (p in sum) print p, sum[p] }'
} | sort > "$report/points.txt"

# the runs that reach each point, to keep the test plan's table current
for run in "$data"/*.dat; do
  [ "$run" = "$merged" ] && continue
  name=$(basename "$run" .dat)
  awk -F"\001" -v run="$name" '
    /^C / && /v_user\// {
      page = ""; label = ""
      for (i = 2; i <= NF; i++) {
        split($i, kv, "\002")
        if (kv[1] == "page") page = kv[2]
        if (kv[1] == "o") label = kv[2]
      }
      count = $NF; sub(/.*'"'"' /, "", count)
      if (count + 0 > 0) print substr(page, 8) "." label, run
    }' "$run"
  [ -f "${run%.dat}.points" ] && awk -v run="$name" '$2 > 0 { print $1, run }' "${run%.dat}.points"
done | sort -u | awk '{ runs[$1] = runs[$1] " " $2 } END { for (p in runs) print p ":" runs[p] }' | sort > "$report/point_runs.txt"

# A point of a feature not yet built can be listed in the known-issues list, where it is
# reported on every run and does not fail it.
[ -n "$known" ] && [ -f "$known" ] || known=/dev/null
awk '
  FILENAME == ARGV[1] { count[$1] = $2; next }
  FILENAME == ARGV[2] { if ($1 ~ /\./) { reason = $0; sub(/^[^ ]+ +/, "", reason); waived[$1] = reason }; next }
  /^[[:space:]]*(#|$)/ { next }
  {
    name = $1; expected[name] = 1; total++
    if (!(name in count)) { printf "%-52s %s\n", name, "missing"; bad++ }
    else if (count[name] == 0 && (name in waived)) { printf "%-52s 0 KNOWN: %s\n", name, waived[name]; known++ }
    else if (count[name] == 0) { printf "%-52s %s\n", name, "never reached"; bad++ }
    else if (name in waived) { printf "%-52s %d (listed as a known issue: remove it)\n", name, count[name]; reached++ }
    else { printf "%-52s %d\n", name, count[name]; reached++ }
  }
  END {
    for (p in count) if (!(p in expected)) printf "%-52s %d (not in the list)\n", p, count[p]
    printf "cover points: %d of %d reached, %d known unreached\n", reached, total, known
    exit bad > 0
  }' "$report/points.txt" "$known" "$plan" | tee "$report/plan.txt"
if [ "${PIPESTATUS[0]}" != 0 ]; then
  echo "coverage: cover points missing or never reached:"
  grep -E ' (missing|never reached)$' "$report/plan.txt" | awk '{ print "  " $1 }'
  status=1
fi
exit $status
