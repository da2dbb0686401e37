#!/bin/sh
set -u

synth=${SYNTH:-gatesyn}
log="$SYNTH_OUT/synth.log"
mkdir -p "$SYNTH_OUT"

export TMPDIR=/tmp

status=0
$synth "$(dirname "$0")/synth.tcl" > "$log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  tail -n 40 "$log"
  echo "synth: synthesis failed with status $status, log in $log"
  exit 1
fi

# A clock that is out of reach is replaced by the period the design reaches, so the
# netlist no longer answers for the specified clock.
if grep -q 'FLOW-042' "$log"; then
  grep 'FLOW-04[026]' "$log"
  echo "synth: the clock was relaxed, so this netlist is not timed at the specified period"
  exit 1
fi

grep 'FLOW-040' "$log"
cat "$SYNTH_OUT/units.rpt"
