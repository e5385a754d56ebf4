#!/usr/bin/env python3
"""Reference model of the record path: stimulus, expected ring stream and the check."""

import argparse
import importlib
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from checker import check, read_meta  # noqa: E402
import decoy  # noqa: E402
from datapath import (CaseError, LATENCY_MAX, build, ideal_table,  # noqa: E402
                      removal_windows)
from registers import RegisterMap  # noqa: E402
import sifting  # noqa: E402
from script import Script, linear_table  # noqa: E402
from stimulus import (NUM_DATA_INPUTS, TICKS_PER_U, case_taps, generate_hits,  # noqa: E402
                      write_hits, write_taps)

WORDS_PER_BLOCK = 32
BEATS_PER_BLOCK = 16


def table_values(delays):
    def values(input_id, content):
        if content == "linear":
            return linear_table()
        if content == "ideal":
            return ideal_table(delays[input_id])
        if isinstance(content, list) and len(content) == 192:
            return [int(v) for v in content]
        raise ValueError("unknown table content %r" % (content,))
    return values


def ideal_skew(delays):
    def value(input_id):
        return -int(round(delays[input_id][0] / TICKS_PER_U))
    return value


def ring_block_plan(expected, plan, base, size_bytes, timeout):
    """Burst that gets the bus error, with its beat number (1-based, counting every W beat
    from the start of the run) and address."""
    items = expected.items
    words = []
    for item in items:
        for word in item["words"]:
            words.append((word, item))
    start = int(plan.get("min_word", 256))
    target = None
    for index in range(start, len(words)):
        word, item = words[index]
        if plan["mode"] == "frame_start_second":
            if (item["kind"] == "frame" and word == item["words"][0] and
                    index % WORDS_PER_BLOCK == WORDS_PER_BLOCK - 1):
                target = index + 1
                break
        elif plan["mode"] == "block":
            if index % WORDS_PER_BLOCK == 0 and word == item["words"][0]:
                target = index
                break
    if target is None:
        raise CaseError("no place for the bus error in the expected stream")
    block = target // WORDS_PER_BLOCK
    for index in range(0, target + WORDS_PER_BLOCK):
        if index < len(words) and words[index][1]["optional"]:
            raise CaseError("an optional frame start precedes the failing burst")
    # Every burst up to the failing one must be a whole block, so no moderation flush
    for number in range(block + 1):
        first = words[number * WORDS_PER_BLOCK][1]["cycle"]
        last = words[min(len(words) - 1, (number + 1) * WORDS_PER_BLOCK - 1)][1]["cycle"]
        if last - first > timeout // 2:
            raise CaseError("block %d fills too slowly; a timeout flush would split it" % number)
    done_cycle = words[min(len(words) - 1, (block + 1) * WORDS_PER_BLOCK - 1)][1]["cycle"]
    address = base + (block * 256) % size_bytes
    # The drop marker goes where the record holding the burst's first word began
    record_start = target if words[target][0] == words[target][1]["words"][0] else target - 1
    return {"error_beat": block * BEATS_PER_BLOCK + 1,
            "marker_at": record_start,
            "err_addr_lo": address & 0xFFFFFFFF,
            "err_addr_hi": (address >> 32) & 0xFF,
            "error_word": target,
            "error_cycle": done_cycle + LATENCY_MAX}


def straddle_plan(expected, plan):
    """Smallest ring size (bytes) that puts a frame-start first word in the last entry."""
    words = []
    for item in expected.items:
        for word in item["words"]:
            words.append((word, item))
    first_optional = next((i for i, (_, item) in enumerate(words) if item["optional"]),
                          len(words))
    for size in range(int(plan["min_size"]), int(plan["max_size"]) + 1, 256):
        entries = size // 8
        for index in range(entries - 1, min(first_optional, len(words)) - 1, entries):
            word, item = words[index]
            if item["kind"] == "frame" and word == item["words"][0]:
                return {"ring_size": size, "straddle_word": index}
    raise CaseError("no ring size in range puts a frame start across the ring end")


def generate(case_path, out_dir):
    with open(case_path) as handle:
        case = json.load(handle)
    case["script"] = decoy.expand_script(case["script"])
    if "extension" in case:
        return importlib.import_module(case["extension"]).generate(case, case_path, out_dir)
    rng = np.random.default_rng(int(case["seed"]))
    regmap = RegisterMap()
    delays = case_taps(rng, case)
    script = Script(regmap, case["script"], table_values(delays), ideal_skew(delays),
                    case.get("ring"))

    removal = removal_windows(script)
    for first, last in case.get("quiet", []):
        for index in range(NUM_DATA_INPUTS):
            removal[index].append((first, last))
    hits = generate_hits(rng, case, delays, removal)
    if len(hits) and hits.cycle.max() > script.end_cycle:
        raise CaseError("hits past the end step at cycle %d" % script.end_cycle)
    expected = build(case, delays, hits, script)
    records = list(expected.items)
    groups = []
    if sifting.wanted(case, script):
        result = sifting.apply(expected, script)
        expected.meta["reg_expect"] = sifting.count_reads(result, script, expected.segment)
        # Extensions that check the stream themselves return no result
        groups = result.groups if result is not None else []
    if decoy.wanted(case, script):
        decoy.apply(case, expected, records, groups, script)

    values = {}
    ring = case.get("ring", {})
    if "dma_error" in case:
        values.update(ring_block_plan(expected, case["dma_error"], int(str(ring["base"]), 0),
                                      int(str(ring["size"]), 0), ring.get("irq_timeout", 3840)))
        limit = case["dma_error"].get("before_cycle")
        if limit is not None and values["error_cycle"] > limit:
            raise CaseError("the failing burst completes near cycle %d, after cycle %d" %
                            (values["error_cycle"], limit))
    if "straddle" in case:
        values.update(straddle_plan(expected, case["straddle"]))

    os.makedirs(out_dir, exist_ok=True)
    write_taps(os.path.join(out_dir, "taps.txt"), delays)
    write_hits(os.path.join(out_dir, "hits.txt"), hits)
    with open(os.path.join(out_dir, "script.txt"), "w") as handle:
        handle.write(script.resolve(values))
    words = expected.words()
    with open(os.path.join(out_dir, "expected.txt"), "w") as handle:
        handle.writelines("%016x\n" % w for w in words)
    rows = getattr(expected, "loop_rows", None)
    if rows is not None:
        with open(os.path.join(out_dir, "expected_loop.txt"), "w") as handle:
            handle.writelines(rows)

    meta = [("case", os.path.splitext(os.path.basename(case_path))[0]),
            ("seed", case["seed"]), ("words", len(words)),
            ("records", sum(1 for i in expected.items if i["kind"] == "det")),
            ("frame_starts", sum(1 for i in expected.items if i["kind"] == "frame")),
            ("resets", expected.segment.resets), ("hits", len(hits))]
    position = 0
    for item in expected.items:
        if item["optional"]:
            meta.append(("optional", position))
        position += len(item["words"])
    for key in sorted(expected.meta):
        value = expected.meta[key]
        for entry in value if isinstance(value, list) else [value]:
            meta.append((key, entry))
    for key in sorted(expected.meta):
        if key.startswith("span_taps_"):
            meta.append(("reg_expect", "span_taps%s %08x 000000ff" % (key[10:],
                                                                     expected.meta[key])))
    for key, value in sorted(values.items()):
        meta.append((key, value))
    if len(hits):
        first_cycle = int(hits.cycle[0])
        counts = expected.counts
        tolerance = 0
        if first_cycle >= expected.segment.start:
            first_count = int(counts.count([first_cycle])[0])
            if not counts.exact:
                tolerance = max([high - low for low, high in counts.loads], default=0)
                tolerance += expected.segment.uncertainty + 2
        else:
            first_count = first_cycle + 1
        meta += [("first_hit_cycle", first_cycle), ("first_hit_count", first_count),
                 ("first_hit_count_tolerance", tolerance)]
    if "straddle" in case:
        meta.append(("ring_entries", values["ring_size"] // 8))
    checks = case.get("checks", {})
    for key, value in checks.items():
        if isinstance(value, bool):
            if value:
                meta.append((key, 1))
        elif isinstance(value, list):
            for entry in value:
                meta.append((key, " ".join(str(v) for v in entry) if isinstance(entry, list)
                             else entry))
        else:
            meta.append((key, value))
    with open(os.path.join(out_dir, "expected_meta.txt"), "w") as handle:
        for key, value in meta:
            handle.write("%s %s\n" % (key, value))

    if getattr(expected, "decoy", None) is not None:
        decoy.write(out_dir, expected.decoy)

    records = sum(1 for i in expected.items if i["kind"] == "det") + len(rows or [])
    frames = sum(1 for i in expected.items if i["kind"] == "frame")
    print("%s: %d hits, %d expected records, %d frame starts, %d words, end at cycle %d" %
          (os.path.basename(case_path), len(hits), records, frames, len(words),
           script.end_cycle))
    for key, value in sorted(values.items()):
        print("  %s = %s" % (key, value))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    gen_parser = commands.add_parser("gen", help="write stimulus and expected stream")
    gen_parser.add_argument("--case", required=True)
    gen_parser.add_argument("--out", required=True)
    check_parser = commands.add_parser("check", help="compare seen.txt with expected.txt")
    check_parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.command == "gen":
        try:
            generate(args.case, args.out)
        except (CaseError, ValueError, KeyError) as error:
            print("GEN FAILED: %s" % error)
            return 1
        return 0
    meta_path = os.path.join(args.out, "expected_meta.txt")
    meta = read_meta(meta_path) if os.path.exists(meta_path) else {}
    extension = meta.get("extension")
    if extension:
        passed = importlib.import_module(extension[0]).check(args.out)
    else:
        passed = check(args.out)
    if "decoy" in meta:
        passed = decoy.check(args.out) and passed
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
