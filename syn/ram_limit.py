#!/usr/bin/env python3
"""Fail when a writable array left in flops holds more than 4,096 bits."""
import json
import sys

LIMIT_BITS = 4096

design = json.load(open(sys.argv[1]))
oversize = []
for module in design["modules"].values():
    for cell in module["cells"].values():
        if not cell["type"].startswith("$mem"):
            continue
        params = cell["parameters"]
        if int(params.get("WR_PORTS", "0"), 2) == 0:
            continue
        bits = int(params["SIZE"], 2) * int(params["WIDTH"], 2)
        if bits > LIMIT_BITS:
            source = cell.get("attributes", {}).get("src", "")
            oversize.append(f"{params['MEMID']} {int(params['SIZE'], 2)} x "
                            f"{int(params['WIDTH'], 2)} = {bits} bits ({source})")

for line in oversize:
    print("writable array over the flop limit:", line)
sys.exit(1 if oversize else 0)
