#!/usr/bin/env python3
"""Compare the acquisition correlator's scores with scipy.signal.correlate."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from bench_file import read_bench_file  # noqa: E402

BINS = 2048
TAPS = 16
PREROLL = TAPS - 1


def read_rounds(path):
    rounds = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key == "round":
            current = {"round": int(values[0])}
            rounds.append(current)
        elif key in ("taps", "bins", "scores") and current is not None:
            current[key] = np.array([int(v) for v in values], dtype=np.int64)
        else:
            raise ValueError(f"{path.name}:{number}: unexpected line starting {key!r}")
    return rounds


def expected_scores(bins, taps):
    # Cyclic: the last fifteen bins go ahead of bin 0, as the scan streams them
    wrapped = np.concatenate([bins[-PREROLL:], bins])
    return signal.correlate(wrapped, taps, mode="valid", method="direct")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="test folder")
    args = parser.parse_args()

    rounds = read_bench_file(args.out, "surface.txt", read_rounds)
    if rounds is None:
        return 1
    if not rounds:
        print("FAIL: no rounds in the surface file")
        return 1

    failed = 0
    for entry in rounds:
        sizes = {key: len(entry.get(key, [])) for key in ("taps", "bins", "scores")}
        if sizes != {"taps": TAPS, "bins": BINS, "scores": BINS}:
            print(f"FAIL: round {entry['round']}: sizes {sizes}")
            failed += 1
            continue
        expected = expected_scores(entry["bins"], entry["taps"])
        wrong = np.flatnonzero(expected != entry["scores"])
        if wrong.size:
            k = wrong[0]
            print(f"FAIL: round {entry['round']}: {wrong.size} scores differ, first at bin {k}: "
                  f"{entry['scores'][k]} against {expected[k]}")
            failed += 1

    print(f"{len(rounds)} rounds of {BINS} scores, {failed} rounds with differences")
    if failed:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
