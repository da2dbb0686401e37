#!/usr/bin/env bash
set -u

out=${BUILD:-build}/review
jobs=${JOBS:-2}
all="a1 a2_fences a2_hold a3 a3_drop a4 a5"
copies=${*:-$all}

# Replaces exactly one occurrence of a literal text in a file of the copy.
swap() {
  local file="$1" old="$2" new="$3"
  OLD="$old" NEW="$new" perl -0 -i -pe '$n = s/\Q$ENV{OLD}\E/$ENV{NEW}/g; END { exit($n == 1 ? 0 : 1) }' "$file" \
    || { echo "$copy: text not found once in $file: $old" >&2; return 1; }
}

# REMOVALS
remove() {
  local rtl="$1/rtl/amo"
  bench=unit
  case "$copy" in
    a1)
      tests="amo_review_a1_write amo_review_a1_drop"
      swap $rtl/bzm_amo_down.sv "write_clear = bucket_zero_r[write_bucket];" "write_clear = 1'b1;" &&
      swap $rtl/bzm_amo_down.sv "fetch_clear = bucket_zero_r[fetch_bucket];" "fetch_clear = 1'b1;" &&
      swap $rtl/bzm_amo_down.sv "drop_clear = bucket_zero_r[drop_bucket];" "drop_clear = 1'b1;" ;;
    a2_fences)
      tests="amo_review_a2"
      swap $rtl/bzm_amo_down.sv "answer && !answer_own && answer_slot.kind == SLOT_PASS;" "answer && !answer_own;" &&
      swap $rtl/bzm_amo_down.sv "answer && !answer_own && answer_slot.kind == SLOT_ACQUIRE;" "1'b0;" &&
      swap $rtl/bzm_amo_down.sv "(!answer_own && answer_slot.kind == SLOT_RELEASE)" "1'b0" ;;
    a2_hold)
      tests="amo_review_a2"
      swap $rtl/bzm_amo_down.sv "o_rel_room[r] = rel_count_r[r] < REL_CNT_W'(REL_LIMIT);" "o_rel_room[r] = 1'b1;" ;;
    a3)
      tests="amo_review_a3"
      swap $rtl/bzm_amo_far.sv "i_req.buf_hit ? SLOT_EVICT : SLOT_DROP;" "SLOT_DROP;" ;;
    a3_drop)
      # An empty drop (nothing dirty to write back) is answered without waiting for the B of
      # older writes of its line. This is the slice, so the test runs in front of the slice.
      tests="amo_review_a3"
      bench=slice
      swap $1/rtl/bzm_wb.sv "empty[i] && !fresh_r[i] && !(|(ahead_r[i] & live));" "empty[i] && !fresh_r[i];" ;;
    a4)
      tests="amo_review_a4 amo_review_a4_error"
      swap $rtl/bzm_amo_in.sv "step_nxt = STEP_OWN;" "step_nxt = STEP_DONE;" ;;
    a5)
      tests="amo_review_a5"
      swap $rtl/bzm_amo_hold.sv "      end else begin
        go = GO_LOCAL;" "      end else if (i_buf_tags[hit_entry].writing) begin
        go_kind  = WAIT_BUF;
        go_index = WAIT_INDEX_W'(hit_entry);
      end else begin
        go = GO_LOCAL;" ;;
    *) echo "unknown copy $copy" >&2; return 1 ;;
  esac
}

status=0
for copy in $copies; do
  dir=$out/$copy
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! remove "$dir"; then
    echo "NO KILL  $copy: the removal does not apply"
    status=1
    continue
  fi
  diff -ru rtl "$dir/rtl" > "$dir/removal.diff"

  if [ "$bench" = slice ]; then
    units=$(grep -v '^\.\./' "$dir/rtl/amo/bzm_amo_files.f" | sed "s|^|$dir/rtl/amo/|" | tr '\n' ' ')
    target=(amo-slice-build RTL_SIM_F="$dir/rtl/bzm_sim.f" AMO_UNIT_FILES="$units")
    bin=$dir/amo/tb-slice/vl/Vbzm_amo_slice_tb
    list=dv/amo/tests_slice.list
  else
    target=(amo-tb-build AMO_TB_SIM_F="$dir/rtl/amo/bzm_amo_sim.f")
    bin=$dir/amo/tb/vl/Vbzm_amo_top
    list=dv/amo/tests.list
  fi
  if ! make --no-print-directory "${target[@]}" BUILD="$dir" JOBS="$jobs" > "$dir/build.log" 2>&1; then
    echo "NO KILL  $copy: build error (log $dir/build.log)"
    status=1
    continue
  fi

  for test in $tests; do
    grep -E "^$test[[:space:]]" $list | head -1 > "$dir/$test.list"
    bash dv/tb/run_tests.sh --bin "$bin" --list "$dir/$test.list" --known /dev/null \
      --logs "$dir/logs" --no-sim -j 1 --init-seed 1 > "$dir/$test.run" 2>&1
    log=$(ls "$dir"/logs/$test.*.log 2>/dev/null | grep -v '\.cmd$' | head -1)
    rc=$(cat "$log.rc" 2>/dev/null || echo none)
    # A build error or a wall-clock time-out is no kill.
    first=$(grep -m1 -E "ERROR|%Error|Assertion|watchdog" "$log" 2>/dev/null)
    if [ "$rc" = 124 ] || [ "$rc" = none ]; then
      echo "NO KILL  $copy $test: wall-clock time-out or no run (log $log)"
      status=1
    elif [ "$rc" != 0 ] && [ -n "$first" ]; then
      echo "KILLED   $copy $test: $first"
    else
      echo "SURVIVED $copy $test (log $log)"
      status=1
    fi

    # An assertion stops the run at once. The second run lets assertions go on, to show
    # whether the test's own checks or the watchdog also catch the copy.
    timeout 600 $(cat "$log.cmd") +verilator+error+limit+1000000 > "$log.on" 2>&1
    own=$(grep -m1 -E "^ERROR @" "$log.on")
    echo "         $copy $test, assertions not stopping: ${own:-no testbench error}"
  done
done
exit $status
