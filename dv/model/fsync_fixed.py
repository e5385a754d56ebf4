"""Frame-sync cases with a fixed number of marker photons in every frame and the offset found
at a chosen scan, so that the records, the registers and the one realignment are known.

The transmitter's marker sits at offset 0, the offset in effect, so a lock arms the offset that
the slot map already uses. The records keep their frame and slot, and the frame start at the
next m = 0 after the arm carries the realign flag. The case names that frame start by its place
among the frame starts after a rise of RUN, and the model checks that the arm cannot come
after it. Frame sync's registers are read by the script with the values that the
specification gives for the case.
"""

import numpy as np

import datapath
import frames
import runs
from stimulus import SLOT_PS, TICKS_PER_CYCLE, TICKS_PER_PS

# Cycles from a frame start to the arm of a pilot-aligned scan that tests it: the scan's
# groups with every needed word counted, its start and finish, and the arm
ARM_CYCLES_MAX = 70
# Cycles a frame start may take to reach frame sync at light traffic
STREAM_LAG = datapath.STREAM_LAG_LIGHT


def photons(case, delays, marker, script):
    """One photon per listed input in every frame, each at the centre of its own slot among the
    first marker slots with the bit set. Frames whose photons would reach the slot map while
    RUN changes get none."""
    spec = case["fsync_fixed"]
    pilot = case["pilot"]
    if pilot.get("jitter_ps", 0.0) or pilot.get("offset_ppm", 0.0):
        raise datapath.CaseError("marker photons are placed on an ideal pilot grid")
    length = int(spec["length"])
    ones = [j for j, bit in enumerate(marker) if bit][:len(spec["inputs"])]
    if len(ones) < len(spec["inputs"]) or ones[-1] >= int(spec["last_marker_slot"]):
        raise datapath.CaseError("the marker has too few ones in its first slots")
    first_pilot = pilot["start_cycle"] * TICKS_PER_CYCLE
    slot_ticks = SLOT_PS * TICKS_PER_PS
    run = datapath.Segment(script).timeline("RUN", lambda w: w & 1)
    changes = [(lo - datapath.LATENCY_MAX - 10, hi + 10) for lo, hi, _, _ in run.changes()]
    hits = []
    for frame in range(int(spec["first_frame"]), int(spec["last_frame"]) + 1):
        placed = []
        for input_id, j in zip(spec["inputs"], ones):
            ticks = int(round(first_pilot + (frame * length + j + 0.5) * slot_ticks))
            placed.append(runs.placed_hit(delays, int(input_id), ticks))
        if not any(lo <= hit[0] <= hi for hit in placed for lo, hi in changes):
            hits += placed
    return hits


def place_realigns(expected, script, realigns):
    """Set the realign flag on the frame start named by each [rise, number]: frame start
    number (from 1) after rise number (from 1) of RUN. The arm comes within ARM_CYCLES_MAX of
    the frame start before it reaches frame sync, which must leave the slot map's place in the
    stream short of the flagged one."""
    segment = datapath.Segment(script)
    run = segment.timeline("RUN", lambda w: w & 1)
    rises = [hi for lo, hi, old, new in run.changes() if new == 1]
    starts = [item for item in expected.items if item["kind"] == "frame"]
    for rise, number in realigns:
        after = [item for item in starts if item["cycle"] > rises[int(rise) - 1]]
        if len(after) < int(number) or int(number) < 2:
            raise datapath.CaseError("no frame start %d after rise %d of RUN" % (number, rise))
        scanned, flagged = after[int(number) - 2], after[int(number) - 1]
        if scanned["optional"] or flagged["optional"]:
            raise datapath.CaseError("the realignment falls on an optional frame start")
        if scanned["cycle"] + STREAM_LAG + ARM_CYCLES_MAX >= flagged["cycle"]:
            raise datapath.CaseError("the arm may pass frame start %d" % flagged["frame"])
        flagged["words"][0] |= 1 << 58
        flagged["realign"] = True
        print("  realign flag on frame %d, the arm at the scan of frame %d" %
              (flagged["frame"], scanned["frame"]))


def generate(case, case_path, out_dir):
    spec = case["fsync_fixed"]
    marker = frames.marker_bits(spec["marker_seed"], spec["marker_len"])
    case = dict(case)
    case["script"] = frames.expand_script(case, marker)
    delays = runs.delays_of(case)
    script = runs.timed_script(case, delays)
    case["extra_hits"] = list(case.get("extra_hits", [])) + photons(case, delays, marker, script)

    def build(build_case, build_delays, hits, build_script):
        expected = datapath.build(build_case, build_delays, hits, build_script)
        place_realigns(expected, build_script, spec.get("realigns", []))
        return expected

    runs.run_core(case, case_path, out_dir, build=build)
    return 0


if __name__ == "__main__":
    raise SystemExit("run through abq_model.py")
