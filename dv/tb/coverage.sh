#!/usr/bin/env bash
set -u
data="$1"
report="$2"
min="$3"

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
outside=$(grep '^SF:' "$report/merged.info" | grep -v -E '^SF:(.*/)?rtl/' ; grep '^SF:.*rtl/macros/' "$report/merged.info")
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
awk -v l="$line" -v b="$branch" -v m="$min" 'BEGIN { exit !(l >= m && b >= m) }' || {
  echo "coverage: below target"
  exit 1
}
