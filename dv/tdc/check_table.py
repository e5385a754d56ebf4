#!/usr/bin/env python3
"""Compare the tables that the calibration built with the reference model's, entry by entry."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from bench_file import read_bench_file  # noqa: E402
from datapath import code_density_table  # noqa: E402
from inl import line_figures  # noqa: E402
from stimulus import TAPS  # noqa: E402

FIELDS = ("taps", "hist", "table")


def read_inputs(path):
    inputs = []
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key, values = words[0], words[1:]
        if key == "input" and len(values) == 3 and values[1] == "hits_log2":
            current = {"input": int(values[0]), "hits_log2": int(values[2])}
            inputs.append(current)
        elif key in FIELDS and current is not None and key not in current:
            current[key] = np.array([int(v) for v in values], dtype=np.int64)
        else:
            raise ValueError(f"{path.name}:{number}: unexpected line starting {key!r}")
    return inputs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path, help="test folder")
    args = parser.parse_args()

    inputs = read_bench_file(args.out, "tables.txt", read_inputs)
    if inputs is None:
        return 1
    if not inputs:
        print("FAIL: no tables in the file")
        return 1

    failed = 0
    for entry in inputs:
        name = f"input {entry['input']}"
        sizes = {key: len(entry.get(key, [])) for key in FIELDS}
        if sizes != {key: TAPS for key in FIELDS}:
            print(f"FAIL: {name}: sizes {sizes}")
            failed += 1
            continue
        total = int(entry["hist"].sum())
        if total != 1 << entry["hits_log2"]:
            print(f"FAIL: {name}: the histogram holds {total} hits, not 2^{entry['hits_log2']}")
            failed += 1
            continue
        expected = code_density_table(entry["hist"], entry["hits_log2"])
        wrong = np.flatnonzero(expected != entry["table"])
        if wrong.size:
            k = wrong[0]
            print(f"FAIL: {name}: {wrong.size} entries differ, first at address {k}: "
                  f"{entry['table'][k]} against {expected[k]}")
            failed += 1
            continue
        figures = line_figures(entry["taps"], entry["table"])
        print(f"FIGURE input={entry['input']} hits_log2={entry['hits_log2']} "
              f"inl_ps={figures['inl']:.3f} inl_d0_ps={figures['inl_d0']:.3f} "
              f"rms_ps={figures['rms']:.3f} bound_ps={figures['bound']:.3f}")

    print(f"{len(inputs)} tables of {TAPS} entries, {failed} differ from the model")
    if failed:
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
