#!/usr/bin/env python3
"""Hold merged Verilator coverage to its targets and list every cover bin not hit."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def summary(merged):
    result = subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate",
                             str(merged.parent / "annotated"), str(merged)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        raise SystemExit("verilator_coverage failed")
    kinds = {}
    for line in result.stdout.splitlines():
        found = SUMMARY.match(line)
        if found:
            kinds[found.group(1)] = (int(found.group(3)), int(found.group(4)))
    return result.stdout, kinds


def missed_bins(merged):
    """Bins of covergroups, from the points whose type field says covergroup."""
    missed, total = [], 0
    for line in merged.read_text(errors="replace").splitlines():
        found = POINT.match(line)
        if not found:
            continue
        fields = dict(part.split("\x02", 1) for part in found.group(1).split("\x01") if "\x02" in part)
        if fields.get("t") != "covergroup":
            continue
        total += 1
        if int(found.group(2)) == 0:
            missed.append(f"{fields.get('h', '?')} ({fields.get('f', '?')}:{fields.get('l', '?')})")
    return missed, total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("merged", type=Path)
    parser.add_argument("--line", type=float, default=90.0)
    parser.add_argument("--branch", type=float, default=90.0)
    args = parser.parse_args()

    if not args.merged.is_file():
        print(f"no merged coverage at {args.merged}")
        return 1
    text, kinds = summary(args.merged)
    print(text.strip())
    failed = False
    for kind, target in (("line", args.line), ("branch", args.branch)):
        if kind not in kinds or kinds[kind][1] == 0:
            print(f"{kind}: no points in the summary")
            failed = True
            continue
        hit, total = kinds[kind]
        percent = 100.0 * hit / total
        verdict = "met" if percent >= target else "MISSED"
        print(f"{kind}: {percent:.1f}% ({hit}/{total}) against {target:.0f}%: {verdict}")
        failed |= percent < target
    missed, total = missed_bins(args.merged)
    if total == 0:
        print("cover points: none found in the merged data")
        failed = True
    else:
        print(f"cover points: {total - len(missed)} of {total} bins hit")
        for name in missed:
            print(f"  not hit: {name}")
        failed |= bool(missed)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
