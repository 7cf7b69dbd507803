#!/usr/bin/env python3
# =============================================================================
# report.py : timing, cells and layout checks read from the flow's reports
# =============================================================================
import re
import sys
from collections import defaultdict
from pathlib import Path

CLOCKS = ["clk", "rx_clk0", "rx_clk1", "dmtd_clk", "pclk"]
CORNERS = ["WC", "BC"]
STAMP = re.compile(r"^stamp (\S+) (\S+) (WC|BC) (none|-?\d+\.\d) (-?\d+\.\d) (PASS|FAIL)$")


def synth(out):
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
            cells[module.split("$")[0]] += int(count.group(1))
    total = sum(cells.values())
    if total == 0:
        sys.exit("no cell counts parsed")

    slack = {}
    for line in timing.read_text().splitlines():
        match = re.match(r"^worst_slack (\S+) (\S+)$", line)
        if match:
            slack[match.group(1)] = match.group(2)
    missing = [c for c in CLOCKS if c not in slack]
    if missing:
        sys.exit(f"no slack parsed for {' '.join(missing)}")

    print("clock      worst setup slack (ps)")
    for clock in CLOCKS:
        print(f"{clock:<10} {slack[clock]}")
    print(f"\ncells {total}")
    for unit, count in sorted(cells.items(), key=lambda item: -item[1]):
        print(f"{unit:<24} {count}")
    return any(slack[c] != "none" and float(slack[c]) < 0 for c in CLOCKS)


def layout(out, unit):
    """One unit's figures, or the reason they could not be read."""
    signoff = out / unit / "signoff.rpt"
    route = out / unit / f"logs/asap7/{unit}/base/5_2_route.log"
    for needed in (signoff, route):
        if not needed.exists():
            return None, f"missing report: {needed.name}"

    figures = {}
    stamps = []
    expected = None
    for line in signoff.read_text().splitlines():
        if match := re.match(r"^stamp expected (\d+)$", line):
            expected = int(match.group(1))
        elif match := STAMP.match(line):
            stamps.append(match.groups())
        elif line.startswith("stamp "):
            return None, f"unparsed timestamp line: {line}"
        elif match := re.match(r"^nets (\d+) unrouted (\d+)$", line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := re.match(r"^cells (\d+)$", line):
            figures["cells"] = int(match.group(1))
        elif match := re.match(r"^slack (setup|hold) (WC|BC) (\S+)$", line):
            value = match.group(3)
            if value == "none":
                return None, f"no {match.group(1)} path at {match.group(2)}"
            figures[f"{match.group(1)}_{match.group(2)}"] = float(value)

    violations = re.findall(r"Number of violations = (\d+)", route.read_text())
    if not violations:
        return None, "no violation count in the router log"
    figures["drc"] = int(violations[-1])

    needed = ["nets", "unrouted", "cells"] + [f"{c}_{k}" for k in CORNERS for c in ("setup", "hold")]
    missing = [key for key in needed if key not in figures]
    if missing:
        return None, f"not parsed: {' '.join(missing)}"

    # Timestamp nets, every expected check present
    if expected is None:
        return None, "no timestamp section"
    if len(stamps) != expected:
        return None, f"{len(stamps)} of {expected} timestamp checks reported"
    figures["stamps"] = stamps
    return figures, None


def pnr(out, units):
    failing = False
    stamps = []
    print(f"{'unit':<18} {'cells':>7} {'unrouted':>8} {'drc':>5} "
          f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'stamp':>6}")
    for unit in units:
        figures, reason = layout(out, unit)
        if figures is None:
            failing = True
            print(f"{unit:<18} FAIL {reason}")
            continue
        slacks = [figures[f"{c}_{k}"] for k in CORNERS for c in ("setup", "hold")]
        stamp_bad = any(row[-1] == "FAIL" for row in figures["stamps"])
        stamp = "-" if not figures["stamps"] else "FAIL" if stamp_bad else "pass"
        bad = figures["unrouted"] > 0 or figures["drc"] > 0 or min(slacks) < 0 or stamp_bad
        failing |= bad
        stamps += [(unit, *row) for row in figures["stamps"]]
        print(f"{unit:<18} {figures['cells']:>7} {figures['unrouted']:>8} {figures['drc']:>5} "
              f"{slacks[0]:>9.1f} {slacks[1]:>8.1f} {slacks[2]:>9.1f} {slacks[3]:>8.1f} {stamp:>6}"
              f"{'  FAIL' if bad else ''}")

    if stamps:
        print(f"\n{'unit':<18} {'timestamp check':<16} {'port':>4} {'corner':>6} "
              f"{'value (ps)':>10} {'bound (ps)':>10}")
        for unit, check, port, corner, value, bound, verdict in stamps:
            print(f"{unit:<18} {check:<16} {port:>4} {corner:>6} {value:>10} {bound:>10}"
                  f"{'  FAIL' if verdict == 'FAIL' else ''}")
    return failing


if __name__ == "__main__":
    stage, out = sys.argv[1], Path(sys.argv[2])
    failed = synth(out) if stage == "synth" else pnr(out, sys.argv[3:])
    sys.exit(1 if failed else 0)
