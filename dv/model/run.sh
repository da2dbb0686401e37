#!/bin/sh
# Build and run one protocol model: run.sh NAME [CONSTANT=VALUE ...]
# Overrides select a configuration or reproduce a recorded counterexample.
set -e
name=$1
[ -n "$name" ] || { echo "usage: $0 NAME [CONSTANT=VALUE ...]" >&2; exit 2; }
shift
here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_OUT:-$here/../../build/model}
src=$here/$name.m
[ -f "$src" ] || { echo "no model $src" >&2; exit 2; }
mkdir -p "$out"

tag=$name
for kv in "$@"; do
  tag=$tag-$(echo "$kv" | tr -d '=')
done
cp "$src" "$out/$tag.m"
for kv in "$@"; do
  key=${kv%%=*}
  value=${kv#*=}
  grep -q "^  $key: [0-9]*;" "$out/$tag.m" || { echo "no constant $key in $name" >&2; exit 2; }
  sed -i "s/^  $key: [0-9]*;/  $key: $value;/" "$out/$tag.m"
done

rumur --threads 1 --pack-state off --deadlock-detection stuttering \
  --output "$out/$tag.c" "$out/$tag.m"
cc -O2 -mcx16 -o "$out/$tag" "$out/$tag.c" -lpthread

# a run past the time limit counts as a failure
log=$out/$tag.log
status=0
timeout "${MODEL_TIMEOUT:-300}" "$out/$tag" >"$log" 2>&1 || status=$?
grep -v "states explored in" "$log" | tail -n 40
if [ $status -ne 0 ] || ! grep -q "No error found" "$log"; then
  echo "$tag: FAILED (exit $status, log $log)" >&2
  exit 1
fi
echo "$tag: passed"
