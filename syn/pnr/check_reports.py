#!/usr/bin/env python3
"""Routed report check of one layout run."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SUPPLIES = ("VDD", "VSS")


def fail(message):
    print(f"[pnr] FAIL {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def main():
    if len(sys.argv) != 4:
        fail("usage: check_reports.py UNIT SIGNOFF_LOG ROUTE_LOG")
    unit, signoff_path, route_path = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])

    # Read the signoff figures
    signoff = read(signoff_path)
    figures = {}
    for line in signoff.splitlines():
        words = line.split()
        if len(words) >= 3 and words[0] == "signoff":
            if words[1] in CHECKS:
                figures[(words[1], words[2])] = words[3]
            elif words[1] in ("cells", "area", "unrouted"):
                figures[words[1]] = words[2]
            elif words[1] == "constraint" and len(words) == 4:
                figures["constraint findings"] = words[3]
            elif words[1] == "power":
                figures[("power", words[2])] = words[3]
            elif words[1] == "macros" and len(words) == 7:
                figures["macros"] = words[2]
                figures["unplaced macros"] = words[4]
                figures["halo cells"] = words[6]
    for name in ("cells", "area", "unrouted"):
        if name not in figures:
            fail(f"no {name} section in {signoff_path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (check, corner) not in figures:
                fail(f"no {check} section for corner {corner} in {signoff_path}")
    for supply in SUPPLIES:
        if ("power", supply) not in figures:
            fail(f"no power grid section for {supply} in {signoff_path}")
    if "macros" not in figures:
        fail(f"no macro section in {signoff_path}")
    if "constraint findings" not in figures:
        fail(f"no constraint check section in {signoff_path}")

    # Take the router's last violation count
    counts = re.findall(r"Number of violations = (\d+)", read(route_path))
    if not counts:
        fail(f"no violation count in {route_path}")
    drc = int(counts[-1])

    # Print the table row
    slacks = [figures[(check, corner)] for corner in CORNERS for check in CHECKS]
    print("[pnr] | unit | cells | area (um2) | setup WC | hold WC | setup BC | hold BC | DRC |")
    print(f"[pnr] | {unit} | {figures['cells']} | {figures['area']} | "
          + " | ".join(slacks) + f" | {drc} |")
    print(f"[pnr] RAM macros {figures['macros']}, power grid "
          + ", ".join(f"{supply} {figures[('power', supply)]}" for supply in SUPPLIES))

    # Judge the run
    problems = []
    if int(figures["unrouted"]) != 0:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    for supply in SUPPLIES:
        if figures[("power", supply)] != "connected":
            problems.append(f"power grid of {supply} does not reach every pin")
    if int(figures["constraint findings"]) != 0:
        problems.append(f"{figures['constraint findings']} constraint findings (check_setup)")
    if int(figures["unplaced macros"]) != 0:
        problems.append(f"{figures['unplaced macros']} unplaced RAM macros")
    if int(figures["halo cells"]) != 0:
        problems.append(f"{figures['halo cells']} cells in RAM macro halos")
    for corner in CORNERS:
        for check in CHECKS:
            value = figures[(check, corner)]
            if value == "none":
                problems.append(f"no {check} path timed at {corner}")
            elif float(value) < 0:
                problems.append(f"{check} slack {value} ps at {corner}")
    if problems:
        fail(f"{unit}: " + ", ".join(problems))
    print(f"[pnr] PASS {unit}")


if __name__ == "__main__":
    main()
