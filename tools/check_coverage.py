#!/usr/bin/env python3
"""Hold merged Verilator coverage to its targets and list every cover bin not hit."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
POINT = re.compile(r"^C '(.*)' (\d+)$")


def fields_of(key):
    return [part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part]


def fold(merged, folded):
    """Count each source point once, whichever bench reached it.

    Every bench names the RTL by its own relative path and records its own
    hierarchy, so the same line would otherwise count once per bench. The file
    name is normalised and the hierarchy of line and branch points dropped (they
    are per module already); covergroup points keep theirs, the bin name."""
    counts = {}
    for line in merged.read_text(errors="replace").splitlines():
        found = POINT.match(line)
        if not found:
            continue
        fields = fields_of(found.group(1))
        kind = dict(fields).get("t")
        parts = []
        for name, value in fields:
            if name == "f":
                value = os.path.normpath(value)
            elif name == "h" and kind != "covergroup":
                continue
            parts.append(f"\x01{name}\x02{value}")
        key = "".join(parts)
        counts[key] = counts.get(key, 0) + int(found.group(2))
    with open(folded, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in counts.items():
            out.write(f"C '{key}' {count}\n")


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
        fields = dict(fields_of(found.group(1)))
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
    folded = args.merged.with_name("folded.dat")
    fold(args.merged, folded)
    text, kinds = summary(folded)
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
    missed, total = missed_bins(folded)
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
