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

# Input to output paths: one line per output port, or the timer's own words for none.
through="$SYNTH_OUT/through.rpt"
if grep -q '^no path is found' "$through"; then
  echo "synth: no path from an input port to an output port"
elif grep -q '^Endpoint ' "$through" && ! grep -v -q -e '^Endpoint ' -e '^$' "$through"; then
  echo "synth: $(grep -c '^Endpoint ' "$through") output ports reached from an input port:"
  cat "$through"
else
  echo "synth: could not read $through"
  exit 1
fi
