#!/usr/bin/env python3
# Usage: check.py PNR_DIR
import re
import sys
from pathlib import Path

root = Path(sys.argv[1])
reports = root / "flow" / "reports" / "asap7" / "bzm_top" / "base"
results = root / "flow" / "results" / "asap7" / "bzm_top" / "base"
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
ports = {}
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
        elif words[0] == "insertion" and len(words) == 4:
            ports[(words[0], words[1])] = (float(words[2]), float(words[3]))
        elif words[0] in ("input_hold", "output_earliest") and len(words) == 3:
            ports[(words[0], words[1])] = (float(words[2]),)
        elif len(words) >= 2:
            figures[words[0]] = words[1:]
        else:
            misses.append(f"signoff.rpt: unread line '{line}'")
    for section in ("parasitics", "cells", "slack", "ports", "routing", "end"):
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

# PORT TIMING
# The inputs' minimum delay counts on a neighbour whose insertion is no smaller than
# the figure of the constraints, which the slice's own tree must then bear out at
# every corner.
for corner in ("WC", "BC"):
    for name in ("insertion", "input_hold", "output_earliest"):
        if (name, corner) not in ports:
            misses.append(f"{name} at {corner} is missing")
text = read(results / "1_2_yosys.sdc")
neighbour = None
if text is not None:
    match = re.search(r"^set neighbour_insertion\s+([\d.]+)\s*$", text, re.MULTILINE)
    if not match:
        misses.append("the constraints give no neighbour_insertion")
    else:
        neighbour = float(match.group(1))
        for corner in ("WC", "BC"):
            insertion = ports.get(("insertion", corner))
            if insertion is not None and insertion[0] < neighbour:
                misses.append(f"smallest insertion at {corner} is {insertion[0]} ps, "
                              f"below the neighbour's {neighbour} ps of the constraints")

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
for corner in ("WC", "BC"):
    insertion = ports.get(("insertion", corner))
    rows.append((f"clock insertion at {corner} (ps)",
                 "missing" if insertion is None else f"{insertion[0]:.1f} to {insertion[1]:.1f}"))
    for name, label in (("input_hold", "worst input hold slack"),
                        ("output_earliest", "earliest output change")):
        value = ports.get((name, corner))
        rows.append((f"{label} at {corner} (ps)", "missing" if value is None else f"{value[0]:.1f}"))
rows += [
    ("neighbour insertion (ps)", "missing" if neighbour is None else f"{neighbour:.1f}"),
    ("DRC violations", "missing" if drc is None else str(drc)),
    ("unrouted nets", f"{figure('unrouted_nets')} of {figure('signal_nets')}"),
    ("equivalence", "missing" if equivalence is None else
     ("proved" if equivalence == 0 else f"not proved (exit {equivalence})")),
]
for name, value in rows:
    print(f"{name:34s} {value}")

if misses:
    for miss in misses:
        print(f"pnr: {miss}")
    sys.exit(1)
print("pnr: every check passes")
