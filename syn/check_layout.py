#!/usr/bin/env python3
"""Pass or fail one layout from the flow's reports and logs."""

import argparse
import json
import re
import sys
from pathlib import Path

# Sign-off corners: setup at the slow one, hold at the fast one
SETUP_CORNER = "WC"
HOLD_CORNER = "BC"


class CheckError(Exception):
    pass


def read_checks(path):
    """Lines of 6_checks.rpt: 'setup WC 12.34', 'unrouted_nets 0'."""
    if not path.is_file():
        raise CheckError(f"missing {path}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) == 3 and words[0] in ("setup", "hold"):
            key = (words[0], words[1])
        elif len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets"):
            key = words[0]
        else:
            raise CheckError(f"{path}:{number}: unparsed line: {line}")
        try:
            values[key] = float(words[-1])
        except ValueError:
            raise CheckError(f"{path}:{number}: not a number: {line}") from None
    return values


def count_drc(path):
    """The router's DRC report lists one 'violation type' block per fault."""
    if not path.is_file():
        raise CheckError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines()
               if re.match(r"\s*violation type", line))


def read_constraint_gaps(path):
    """Warnings of the check_setup that the flow runs at the floorplan, between
    its heading and the instance count: none when every port has both delays
    and every register and endpoint is timed."""
    if not path.is_file():
        raise CheckError(f"missing {path}")
    lines = [line.rstrip() for line in path.read_text(errors="replace").splitlines()]
    if "Floorplan check_setup" not in lines:
        raise CheckError(f"{path}: no check_setup section")
    start = lines.index("Floorplan check_setup") + 1
    if start < len(lines) and re.fullmatch(r"-+", lines[start]):
        start += 1
    gaps = []
    for line in lines[start:]:
        if line.startswith("number instances in verilog is"):
            return gaps
        # Tagged messages come from the timing update that the check starts
        if re.match(r"\[(INFO|WARNING) [A-Z]+-\d+\] ", line):
            continue
        if not re.fullmatch(r"Warning: There (is|are) \d+ .+\.", line):
            raise CheckError(f"{path}: unparsed line in check_setup: {line}")
        gaps.append(line.removeprefix("Warning: "))
    raise CheckError(f"{path}: check_setup section has no end")


def metric(path, key):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    data = json.loads(path.read_text())
    if key not in data:
        raise CheckError(f"{path}: no {key}")
    return data[key]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--name", default="layout")
    parser.add_argument("reports", type=Path, help="the flow's reports folder of the design")
    parser.add_argument("logs", type=Path, help="the flow's logs folder of the design")
    args = parser.parse_args()

    try:
        checks = read_checks(args.reports / "6_checks.rpt")
        needed = [("setup", SETUP_CORNER), ("hold", HOLD_CORNER),
                  ("setup", HOLD_CORNER), ("hold", SETUP_CORNER), "signal_nets", "unrouted_nets"]
        for key in needed:
            if key not in checks:
                raise CheckError(f"6_checks.rpt has no {' '.join(key) if isinstance(key, tuple) else key}")
        gaps = read_constraint_gaps(args.logs / "2_1_floorplan.log")
        drc = count_drc(args.reports / "5_route_drc.rpt")
        drc_metric = metric(args.logs / "5_2_route.json", "detailedroute__route__drc_errors")
        if int(drc_metric) != drc:
            raise CheckError(f"DRC report lists {drc} faults, the route log counts {drc_metric}")
    except CheckError as error:
        print(f"{args.name}: FAIL: {error}")
        return 1

    setup = checks[("setup", SETUP_CORNER)]
    hold = checks[("hold", HOLD_CORNER)]
    unrouted = int(checks["unrouted_nets"])
    print(f"{args.name}: setup {SETUP_CORNER} {setup:.1f} ps (BC {checks[('setup', HOLD_CORNER)]:.1f}), "
          f"hold {HOLD_CORNER} {hold:.1f} ps (WC {checks[('hold', SETUP_CORNER)]:.1f}), "
          f"DRC {drc}, unrouted {unrouted} of {int(checks['signal_nets'])} nets, "
          f"{len(gaps)} constraint gaps")
    for gap in gaps:
        print(f"{args.name}: {gap}")

    faults = []
    if setup < 0:
        faults.append(f"setup at {SETUP_CORNER}")
    if hold < 0:
        faults.append(f"hold at {HOLD_CORNER}")
    if drc:
        faults.append("DRC")
    if unrouted:
        faults.append("unrouted nets")
    if gaps:
        faults.append("unconstrained ports or endpoints")
    if faults:
        print(f"{args.name}: FAIL: {', '.join(faults)}")
        return 1
    print(f"{args.name}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
