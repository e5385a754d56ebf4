#!/usr/bin/env python3
"""Check the spread of repeated acquisitions against the specification's accuracy."""

import argparse
import math
import re
import statistics
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from bench_file import read_bench_file  # noqa: E402

# Chance that a design with exactly the stated RMS fails the RMS check
RMS_RISK = 0.001


def chi_square_quantile(probability, freedom):
    # Wilson and Hilferty's cube-root approximation, good to a few tenths of a percent here
    z = statistics.NormalDist().inv_cdf(probability)
    scale = 2.0 / (9.0 * freedom)
    return freedom * (1.0 - scale + z * math.sqrt(scale)) ** 3


def read_spread(path):
    stated = None
    draws = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        fields = dict(word.split("=", 1) for word in words[1:] if "=" in word)
        if words[0] == "stated" and stated is None:
            stated = {key: float(value) for key, value in fields.items()}
        elif words[0] == "draw" and "err_ppb" in fields and "pass_us" in fields:
            draws.append((float(fields["err_ppb"]), float(fields["pass_us"])))
        else:
            raise ValueError(f"{path.name}:{number}: unexpected line {line[:60]!r}")
    if stated is None:
        raise ValueError(f"{path.name}: no stated line")
    for key in ("dwell_us", "rms_ppb", "bound_ppb", "draws"):
        if key not in stated:
            raise ValueError(f"{path.name}: stated line lacks {key}")
    return stated, draws


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="test folder")
    args = parser.parse_args()

    spread = read_bench_file(args.out, "spread.txt", read_spread)
    if spread is None:
        return 1
    stated, draws = spread

    expected = int(stated["draws"])
    if len(draws) != expected or expected < 2 or stated["rms_ppb"] <= 0.0:
        print(f"FAIL: {len(draws)} draws of {expected}, stated RMS {stated['rms_ppb']} ppb")
        return 1

    errors = [error for error, _ in draws]
    count = len(errors)
    rms = math.sqrt(sum(error * error for error in errors) / count)
    mean = sum(errors) / count
    largest = max(abs(error) for error in errors)
    outside = sum(abs(error) > stated["bound_ppb"] for error in errors)
    limit = stated["rms_ppb"] * math.sqrt(chi_square_quantile(1.0 - RMS_RISK, count) / count)
    pass_us = statistics.median(step for _, step in draws)

    print(f"DWELL_US {stated['dwell_us']:.0f}, {count} draws: RMS {rms:.1f} ppb against the "
          f"stated {stated['rms_ppb']:.1f} ppb (limit {limit:.1f} ppb for {count} draws), "
          f"mean {mean:.1f} ppb, largest {largest:.1f} ppb against the bound "
          f"{stated['bound_ppb']:.1f} ppb, coarse to final pass {pass_us:.3f} us")
    failed = False
    if outside:
        print(f"FAIL: {outside} draws outside the bound")
        failed = True
    if rms > limit:
        print(f"FAIL: RMS {rms:.1f} ppb is above {limit:.1f} ppb")
        failed = True
    if failed:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
