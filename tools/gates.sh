#!/bin/sh
set -u

sim=${SIM:-poppy sim}
sim_verilate=${SIM_VERILATE:-poppy verilate}
out=$GATES_OUT
netlist=$GATES_NETLIST
mkdir -p "$out"

fail() {
  echo "gates: $*"
  exit 1
}

test -f "$netlist" || fail "no netlist at $netlist (run make synth first)"
test -d "$GATES_CELLS" || fail "no cell models in $GATES_CELLS"

# Kit cell models: the RVT functions and the empty physical cells.
cells=$(ls "$GATES_CELLS"/*RVT*.v "$GATES_CELLS"/empty.v 2>/dev/null | tr '\n' ' ')
test -n "$cells" || fail "no RVT cell models in $GATES_CELLS"
netlist=$(realpath "$netlist")

seconds() {
  date +%s
}

# TOP-LEVEL TEST ON THE NETLIST
# The testbench sets every flop of the netlist to a random value before reset.
start=$(seconds)
status=0
# The testbench flags hold quoted compiler options, so the line is evaluated once more.
eval "$sim_verilate $GATES_TB_FLAGS --Mdir \"$out/vl\" $cells $GATES_MACROS \"$netlist\" $GATES_TB_SRCS" \
  > "$out/vl-build.log" 2>&1 || status=$?
build_time=$(($(seconds) - start))
if [ "$status" -ne 0 ]; then
  tail -n 30 "$out/vl-build.log"
  fail "build of the netlist testbench failed with status $status after ${build_time} s"
fi

start=$(seconds)
status=0
"$out/vl/Vbzm_top" +test="$GATES_TEST" +seed="$GATES_SEED" +cycles="$GATES_CYCLES" > "$out/test.log" 2>&1 \
  || status=$?
test_time=$(($(seconds) - start))
tail -n 3 "$out/test.log"
if [ "$status" -ne 0 ] || ! grep -q "^PASS $GATES_TEST seed $GATES_SEED " "$out/test.log"; then
  fail "$GATES_TEST failed on the netlist (status $status), log in $out/test.log"
fi

# RUN FROM UNKNOWN VALUES
# Four-state, every flop and macro word unknown at the start, timing checks off.
start=$(seconds)
status=0
$sim -nospecify $cells $GATES_MACROS $GATES_PKG "$netlist" $GATES_X_TB --top "$GATES_X_TOP" \
  > "$out/x_reset.log" 2>&1 || status=$?
x_time=$(($(seconds) - start))
grep "^$GATES_X_TOP:" "$out/x_reset.log" | tail -n 5
if [ "$status" -ne 0 ] || ! grep -q "^$GATES_X_TOP: PASS" "$out/x_reset.log"; then
  fail "the run from unknown values failed (status $status), log in $out/x_reset.log"
fi

echo "gates: netlist testbench built in ${build_time} s, $GATES_TEST ran in ${test_time} s," \
  "run from unknown values took ${x_time} s"
