#!/usr/bin/env python3
# Box port widths of a proof side

import json
import sys

if len(sys.argv) != 2:
    sys.exit("usage: scripts/box_widths.py DESIGN_JSON")

with open(sys.argv[1]) as handle:
    modules = json.load(handle)["modules"]


def is_box(module):
    flag = module.get("attributes", {}).get("blackbox", 0)
    return int(flag, 2) != 0 if isinstance(flag, str) else bool(flag)


# Compare every connection of a boxed cell with the port of its box
boxes = 0
wrong = []
for module_name, module in modules.items():
    for cell_name, cell in module.get("cells", {}).items():
        box = modules.get(cell["type"])
        if box is None or not is_box(box):
            continue
        boxes += 1
        for port, bits in cell["connections"].items():
            width = len(box["ports"][port]["bits"])

            # An unconnected port is not compared, so only a connected one must fit
            if bits and len(bits) != width:
                wrong.append(f"{module_name}/{cell_name}.{port} is {len(bits)} bits, its box port {width}")

for line in wrong:
    print(f"box width: {line}")
print(f"box width: {boxes} boxed cells, {len(wrong)} ports of another width")
sys.exit(1 if wrong else 0)
