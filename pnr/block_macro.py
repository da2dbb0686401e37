#!/usr/bin/env python3
# Usage: block_macro.py IN.lef OUT.lef LAYER
import re
import sys

source, target, layer = sys.argv[1:4]
text = open(source).read()

size = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", text, re.MULTILINE)
obstruction = re.search(r"^\s*OBS\s*$(.*?)^\s*END\s*$", text, re.MULTILINE | re.DOTALL)
if not size or not obstruction:
    sys.exit(f"block_macro: no SIZE or OBS in {source}")

# Every rectangle of the layer in the OBS section becomes the whole macro outline.
outline = f"RECT 0 0 {size.group(1)} {size.group(2)} ;"
body = obstruction.group(1)
pattern = re.compile(rf"(LAYER {re.escape(layer)} ;\s*)((?:RECT [^;]*;\s*)+)")
new_body, count = pattern.subn(lambda match: match.group(1) + outline + "\n", body)
if count != 1:
    sys.exit(f"block_macro: {count} {layer} blockages in {source}, expected 1")

open(target, "w").write(text[:obstruction.start(1)] + new_body + text[obstruction.end(1):])
