"""Table swaps under full load with different tables in the two banks.

Every table written here differs from the other bank at every code, so each record shows which
bank its event read. The model builds the stream twice, with every swap placed after and before
the cycles in which it can land, and the check takes each record's bank from its value.
"""

import os
import shutil

import numpy as np

import datapath
import runs
from checker import check as check_stream
from script import linear_table

# Cycles from a hit's port cycle to its table read: four in the front end, five in the lookup
LOOKUP_FIRST = 4
LOOKUP_LAST = 9
# Commands act within this many cycles of their write
COMMAND_CYCLES = 16


def shifted_table(shift):
    return [min(4096, value + int(shift)) for value in linear_table()]


def expand_script(steps):
    expanded = []
    swaps = 0
    for step in steps:
        if step[0] == "shifted_table":
            expanded.append(["load_table", step[1], step[2], shifted_table(step[3])])
        elif step[0] == "swap":
            swaps += 1
            expanded.append(["rd_log", "COUNT_LO", "swap%d_before" % swaps])
            expanded.append(["wr", "CAL_CTRL", {"SWAP": 1}])
            expanded.append(["rd_log", "COUNT_LO", "swap%d_after" % swaps])
            expanded.append(["wait", 16])
            expanded.append(["rd", "CAL_STAT", "0x%08x" % (0x3FF0000 if step[1] else 0),
                             "0x03FF0000"])
        else:
            expanded.append(step)
    return expanded


def swap_events(script):
    return [event for event in script.events
            if event.kind == "write" and event.name == "CAL_CTRL" and not event.error and
            (event.value >> 1) & 1]


def generate(case, case_path, out_dir):
    case = dict(case)
    case["script"] = expand_script(case["script"])
    slack = datapath.FRONT_END_SLACK
    kept = {}

    def removal(script):
        windows = datapath.removal_windows(script)
        # The core keeps swaps of written tables quiet; here they land under load
        for event in swap_events(script):
            window = (event.lo - slack - 8, event.hi + slack + 8)
            for index in range(8):
                if window in windows[index]:
                    windows[index].remove(window)
        return windows

    def build(build_case, delays, hits, script):
        events = swap_events(script)
        original = [(event.lo, event.hi) for event in events]
        variants = {}
        try:
            for side in ("old", "new"):
                for event, (lo, hi) in zip(events, original):
                    switch = hi + slack if side == "old" else lo - slack - 1
                    # A window with lo past hi holds no hit, so the core never refuses it
                    event.hi = switch
                    event.lo = switch + 2 * slack + 1
                variants[side] = datapath.build(build_case, delays, hits, script)
        finally:
            for event, (lo, hi) in zip(events, original):
                event.lo, event.hi = lo, hi
        kept["variants"] = variants
        kept["swaps"] = original
        return variants["old"]

    runs.run_core(case, case_path, out_dir, build=build, removal=removal)
    old, new = kept["variants"]["old"], kept["variants"]["new"]

    def records(expected):
        table = {}
        for item in expected.items:
            if item["kind"] == "det":
                key = (int(item["words"][0] >> 60), item["cycle"])
                table[key] = item
        return table

    old_records, new_records = records(old), records(new)
    if set(old_records) != set(new_records):
        raise datapath.CaseError("the two swap placements accept different hits")
    rows = []
    differ = 0
    for key in sorted(old_records, key=lambda k: (old_records[k]["time"], k[0])):
        first, second = old_records[key], new_records[key]
        if first["words"][0] != second["words"][0]:
            differ += 1
        rows.append({"input": key[0], "port": key[1],
                     "count": int(old.counts.count([key[1]])[0]),
                     "time": [first["time"], second["time"]],
                     "word": [first["words"][0], second["words"][0]]})
    frames = [{"words": item["words"], "frame": item["frame"], "optional": item["optional"]}
              for item in old.items if item["kind"] == "frame"]
    swaps = [{"lo": lo, "hi": hi,
              "first_port": lo - slack, "last_port": hi + slack} for lo, hi in kept["swaps"]]
    runs.write_json(out_dir, "banks_expected.json", {"records": rows, "frames": frames,
                                                     "swaps": swaps})
    runs.append_meta(out_dir, [("extension", "banks")])
    print("  %d records, %d of them in a swap window with two candidate values" %
          (len(rows), differ))
    return 0


def resolve(rows, seen):
    """Bank of every record from its value, per input in order. Returns (banks, problems)."""
    banks = [None] * len(rows)
    problems = []
    by_input = {}
    for position, row in enumerate(rows):
        by_input.setdefault(row["input"], []).append(position)
    seen_by_input = {}
    for word in seen:
        if word >> 60 <= 7:
            seen_by_input.setdefault(int(word >> 60), []).append(word)
    for index, positions in sorted(by_input.items()):
        words = seen_by_input.get(index, [])
        if len(words) != len(positions):
            problems.append("input %d: %d records seen, the model has %d" %
                            (index, len(words), len(positions)))
        for position, word in zip(positions, words):
            row = rows[position]
            if word == row["word"][0]:
                banks[position] = 0 if word != row["word"][1] else None
            elif word == row["word"][1]:
                banks[position] = 1
            else:
                problems.append("input %d record at port cycle %d reads %016x, the model has "
                                "%016x (old bank) or %016x (new bank)" %
                                (index, row["port"], word, row["word"][0], row["word"][1]))
                break
    return banks, problems


def check(out_dir):
    data = runs.read_json(out_dir, "banks_expected.json")
    rows = data["records"]
    seen = runs.seen_words(out_dir)
    banks, failures = resolve(rows, seen)
    logged = dict(runs.logged_registers(out_dir))

    for number, swap in enumerate(data["swaps"], start=1):
        inside = [p for p, row in enumerate(rows)
                  if swap["first_port"] <= row["port"] <= swap["last_port"]]
        old = [rows[p]["count"] for p in inside if banks[p] == 0]
        new = [rows[p]["count"] for p in inside if banks[p] == 1]
        last_old = max(old) if old else None
        first_new = min(new) if new else None
        print("swap %d: %d records in its window, %d read the old bank, %d the new; last old "
              "at count %s, first new at count %s" % (number, len(inside), len(old), len(new),
                                                     last_old, first_new))
        if old and new and last_old >= first_new:
            failures.append("swap %d: a record at count %d read the old bank after one at "
                            "count %d read the new bank" % (number, last_old, first_new))
        before = logged.get("swap%d_before" % number)
        after = logged.get("swap%d_after" % number)
        if before is None or after is None:
            failures.append("swap %d: COUNT_LO around the write was not logged" % number)
            continue
        # COUNT_LO holds the low 32 bits of the count
        base = (rows[inside[0]]["count"] if inside else 0) & ~0xFFFFFFFF
        before += base
        after += base
        print("  the write lies between counts %d and %d" % (before, after))
        if first_new is not None and first_new + LOOKUP_LAST < before:
            failures.append("swap %d: a hit at count %d read the new bank before the write" %
                            (number, first_new))
        if last_old is not None and last_old + LOOKUP_FIRST > after + COMMAND_CYCLES:
            failures.append("swap %d: a hit at count %d read the old bank more than %d cycles "
                            "after the write" % (number, last_old, COMMAND_CYCLES))
        if not old or not new:
            failures.append("swap %d: no record on %s side of the swap inside its window" %
                            (number, "the old" if not old else "the new"))

    # Records outside every window have one value; check the whole stream in order
    resolved = os.path.join(out_dir, "resolved")
    os.makedirs(resolved, exist_ok=True)
    chosen = []
    for position, row in enumerate(rows):
        side = 1 if banks[position] == 1 else 0
        chosen.append((row["time"][side], row["input"], row["word"][side]))
    chosen.sort()
    items = []
    frames = data["frames"]
    position = 0
    for time, index, word in chosen:
        frame = word & 0xFFFFFFF
        while position < len(frames) and frames[position]["frame"] & 0xFFFFFFF <= frame:
            items.append(frames[position])
            position += 1
        items.append({"words": [word], "optional": False})
    items.extend(frames[position:])
    with open(os.path.join(resolved, "expected.txt"), "w") as handle:
        for item in items:
            handle.writelines("%016x\n" % w for w in item["words"])
    with open(os.path.join(out_dir, "expected_meta.txt")) as source, \
            open(os.path.join(resolved, "expected_meta.txt"), "w") as target:
        offset = 0
        lines = [line for line in source if not line.startswith(("optional ", "extension "))]
        target.writelines(lines)
        for item in items:
            if item["optional"]:
                target.write("optional %d\n" % offset)
            offset += len(item["words"])
    shutil.copy(os.path.join(out_dir, "seen.txt"), os.path.join(resolved, "seen.txt"))
    print("stream against the model, each record with the bank it read:")
    passed = check_stream(resolved)
    counts = np.bincount([b for b in banks if b is not None], minlength=2)
    print("records in the swap windows matched to the old bank %d, to the new bank %d" %
          (counts[0], counts[1]))
    for failure in failures:
        print("FAIL: " + failure)
    ok = passed and not failures
    print("BANK CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
