#!/usr/bin/env python3
# =============================================================================
# report.py : slack per clock and cells per unit from the flow
# =============================================================================
import re
import sys
from collections import defaultdict
from pathlib import Path

out = Path(sys.argv[1])
stat = out / "reports/asap7/wtt_core/base/synth_stat.txt"
timing = out / "timing.rpt"
for needed in (stat, timing):
    if not needed.exists():
        sys.exit(f"missing report: {needed.name}")

# Cells per unit, instances of one module summed under their unit name
cells = defaultdict(int)
module = None
for line in stat.read_text().splitlines():
    header = re.match(r"^=== (.+) ===", line)
    if header:
        module = header.group(1)
        if module == "design hierarchy":
            break
        continue
    count = re.match(r"^\s+(\d+)\s+\S+\s+cells$", line)
    if count and module:
        unit = module.split("$")[0]
        cells[unit] += int(count.group(1))
total = sum(cells.values())
if total == 0:
    sys.exit("no cell counts parsed")

slack = {}
for line in timing.read_text().splitlines():
    match = re.match(r"^worst_slack (\S+) (\S+)$", line)
    if match:
        slack[match.group(1)] = match.group(2)
clocks = ["clk", "rx_clk0", "rx_clk1", "dmtd_clk", "pclk"]
missing = [c for c in clocks if c not in slack]
if missing:
    sys.exit(f"no slack parsed for {' '.join(missing)}")

print("clock      worst setup slack (ps)")
for clock in clocks:
    print(f"{clock:<10} {slack[clock]}")
print(f"\ncells {total}")
for unit, count in sorted(cells.items(), key=lambda item: -item[1]):
    print(f"{unit:<24} {count}")
failing = [c for c in clocks if slack[c] != "none" and float(slack[c]) < 0]
sys.exit(1 if failing else 0)
