#!/usr/bin/env python3
# =============================================================================
# x_drivers.py : x-valued constant drivers in an elaborated RTLIL dump
# =============================================================================
"""Fails when a constant with x bits drives a net or a cell input other than
the data inputs of a multiplexer, where proc leaves don't-care branches."""

import re
import sys

DONT_CARE = {("$mux", "\\A"), ("$mux", "\\B"), ("$pmux", "\\A"), ("$pmux", "\\B"),
             ("$bmux", "\\A"), ("$memrd_v2", "\\CLK"), ("$memrd", "\\CLK")}
X_CONST = re.compile(r"\b\d+'[01xz]*x")

found = []
cell = None
with open(sys.argv[1], encoding="utf-8") as dump:
    for number, line in enumerate(dump, 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "cell":
            cell = words[1]
        elif words[0] == "end":
            cell = None
        elif words[0] == "connect" and X_CONST.search(line):
            if cell is None or (cell, words[1]) not in DONT_CARE:
                found.append(f"{number}: {cell or 'net'} {line.strip()[:160]}")

for row in found:
    print(row)
if found:
    print(f"{len(found)} x-valued constant drivers")
    sys.exit(1)
print("no x-valued constant drivers")
