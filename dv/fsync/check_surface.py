#!/usr/bin/env python3
"""Check the correlator scores a frame-sync bench wrote against SciPy."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal


def read_surface(path):
    lines = path.read_text().splitlines()
    words = lines[0].split()
    settings = dict(zip(words[0::2], (int(word) for word in words[1::2])))
    marker = np.array([int(bit) for bit in lines[1].strip()], dtype=np.int64)
    hist = []
    scores = []
    for line in lines[2:]:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "h" and len(fields) == 2:
            hist.append(int(fields[1]))
        elif fields[0] == "s" and len(fields) == 3:
            scores.append((int(fields[1]), int(fields[2])))
        else:
            raise ValueError(f"unparsed line: {line!r}")
    return settings, marker, np.array(hist, dtype=np.int64), scores


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="test folder holding surface.txt")
    args = parser.parse_args()

    settings, marker, hist, scores = read_surface(Path(args.out) / "surface.txt")
    length = settings["len"]
    marker_len = settings["marker_len"]
    if len(hist) != length or len(marker) != marker_len:
        print(f"error: {len(hist)} bins and {len(marker)} marker bits, "
              f"expected {length} and {marker_len}")
        return 1

    # The hardware is cyclic in the histogram, so wrap it by the marker
    # length (several times over when the marker is longer than a frame)
    if marker_len == 0:
        reference = np.zeros(length, dtype=np.int64)
    else:
        weights = np.where(marker == 1, 1, -1)
        wrapped = np.resize(hist, length + marker_len - 1)
        reference = signal.correlate(wrapped, weights, mode="valid", method="direct")

    step = 1 if settings["all"] else 256
    expected = list(range(0, length, step))
    offsets = [offset for offset, _ in scores]
    if offsets != expected:
        print(f"error: {len(offsets)} scores in the order {offsets[:8]}..., "
              f"expected {len(expected)} offsets {expected[:8]}...")
        return 1
    wrong = [(offset, score, int(reference[offset])) for offset, score in scores
             if score != reference[offset]]
    for offset, score, want in wrong[:10]:
        print(f"error: offset {offset} scored {score}, scipy {want}")
    peak = max(scores, key=lambda item: item[1])
    print(f"{len(scores)} scores checked, {len(wrong)} differ, "
          f"peak {peak[1]} at {peak[0]}, {int(np.count_nonzero(hist))} bins set")
    return 1 if wrong else 0


if __name__ == "__main__":
    sys.exit(main())
