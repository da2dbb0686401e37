#!/usr/bin/env python3
# Usage: check.py PNR_DIR
import re
import sys
from pathlib import Path

root = Path(sys.argv[1])
reports = root / "flow" / "reports" / "asap7" / "bzm_top" / "base"
misses = []


def read(path):
    try:
        return path.read_text()
    except OSError:
        misses.append(f"{path} is missing")
        return None


# SIGN-OFF REPORT
figures = {}
slacks = {}
sections = set()
text = read(reports / "signoff.rpt")
if text is not None:
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            sections.add(words[1])
        elif words[0] == "slack" and len(words) == 4:
            slacks[(words[1], words[2])] = float(words[3])
        elif len(words) >= 2:
            figures[words[0]] = words[1:]
        else:
            misses.append(f"signoff.rpt: unread line '{line}'")
    for section in ("parasitics", "cells", "slack", "routing", "end"):
        if section not in sections:
            misses.append(f"signoff.rpt: section {section} is missing")
    if figures.get("parasitics") != ["extracted"]:
        misses.append("timing is not from extracted parasitics")
    for name in ("standard_cells", "macros", "cell_area_um2", "macro_area_um2", "die_um",
                 "signal_nets", "unrouted_nets"):
        if name not in figures:
            misses.append(f"signoff.rpt: {name} is missing")

for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        slack = slacks.get((corner, check))
        if slack is None:
            misses.append(f"{check} slack at {corner} is missing")
        elif slack < 0:
            misses.append(f"{check} slack at {corner} is {slack} ps")

unrouted = figures.get("unrouted_nets", [None])[0]
if unrouted is not None and int(unrouted) != 0:
    misses.append(f"{unrouted} nets are unrouted")

# FLOW
if not (root / "flow.done").exists():
    misses.append("the flow did not finish (see flow.log)")

# ROUTER DRC
# The router writes one 'violation type' record per violation left after its last
# check, and its log ends with the count of that check. An empty report counts only
# where the log agrees.
drc = None
text = read(reports / "5_route_drc.rpt")
log = read(root / "flow" / "logs" / "asap7" / "bzm_top" / "base" / "5_2_route.log")
if text is not None and log is not None:
    records = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        misses.append("5_2_route.log has no violation count")
    else:
        drc = int(counts[-1])
        if records != min(drc, 20000):
            misses.append(f"5_route_drc.rpt has {records} violations, the route log {drc}")
        if drc:
            misses.append(f"{drc} DRC violations after routing")

# EQUIVALENCE
equivalence = None
text = read(root / "equiv" / "result.txt")
if text is not None:
    match = re.fullmatch(r"exit (\d+)\s*", text)
    if not match:
        misses.append("equivalence result unread")
    else:
        equivalence = int(match.group(1))
        if equivalence != 0:
            misses.append(f"equivalence not proved (exit {equivalence})")

# FIGURES
def figure(name, index=0):
    values = figures.get(name)
    return values[index] if values and len(values) > index else "missing"


rows = [
    ("parasitics", figure("parasitics")),
    ("standard cells", figure("standard_cells")),
    ("macros", figure("macros")),
    ("standard cell area (um2)", figure("cell_area_um2")),
    ("macro area (um2)", figure("macro_area_um2")),
    ("die (um)", f"{figure('die_um')} x {figure('die_um', 1)}"),
]
for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        slack = slacks.get((corner, check))
        rows.append((f"worst {check} slack at {corner} (ps)", "missing" if slack is None else f"{slack:.1f}"))
rows += [
    ("DRC violations", "missing" if drc is None else str(drc)),
    ("unrouted nets", f"{figure('unrouted_nets')} of {figure('signal_nets')}"),
    ("equivalence", "missing" if equivalence is None else
     ("proved" if equivalence == 0 else f"not proved (exit {equivalence})")),
]
for name, value in rows:
    print(f"{name:32s} {value}")

if misses:
    for miss in misses:
        print(f"pnr: {miss}")
    sys.exit(1)
print("pnr: every check passes")
