"""Sifting cases with pulses placed in chosen slots, and with an open-loop RESTART at RUN = 1
on the frame-sync model's epoch split."""

import numpy as np

import datapath
import frames
import runs
from registers import field
from script import linear_table
from stimulus import PILOT_INPUT, SLOTS_PER_PILOT, code_of, pilot_grid

ATTEMPTS = 6
SETTLE_ROUNDS = 12


def frame_length(script):
    segment = datapath.Segment(script)
    last = int(segment.timeline("FRAME_CFG").values[-1])
    return 256 * (field("FRAME_CFG", last, "LEN_PILOTS_M1") + 1)


def pulse_hits(case, delays):
    """extra_hits for the case's sift_pulses: [slot A counted from the first pilot, inputs,
    phase as a fraction of the slot], on the pilot's undisturbed grid."""
    pilot = case["pilot"]
    if pilot.get("jitter_ps", 0.0) or pilot.get("offset_ppm", 0.0):
        raise datapath.CaseError("pulses are placed on an ideal pilot grid")
    origin, period = pilot_grid(pilot)
    slot_ticks = period / SLOTS_PER_PILOT
    hits = []
    for entry in case.get("sift_pulses", []):
        slot, inputs = int(entry[0]), entry[1]
        phase = float(entry[2]) if len(entry) > 2 else 0.5
        ticks = int(round(origin + (slot + phase) * slot_ticks))
        hits += [runs.placed_hit(delays, int(input_id), ticks) for input_id in inputs]
    return hits


def random_settings(spec, script):
    """Script with a ["sift_random"] step replaced by seeded changes of the SIFT_* registers,
    each written in the middle of a frame at RUN = 1 and committed at the next frame start.
    Frames are LEN slots from the pilot's first period, FRAME_CYCLES long."""
    rng = np.random.default_rng(int(spec["seed"]))
    cycles = float(spec["frame_cycles"])
    first = float(spec["first_frame_cycle"])
    steps = []
    for number in range(int(spec["changes"])):
        frame = int(spec["first_change"]) + number * int(spec["every"])
        steps.append(["wait_cycle", int(first + (frame + 0.4) * cycles)])
        names = rng.choice(["SIFT_MAP", "SIFT_CTRL", "SIFT_EARLY", "SIFT_LATE", "SIFT_ACCEPT",
                            "SIFT_SEED"], size=int(rng.integers(1, 4)), replace=False)
        for name in names:
            if name == "SIFT_MAP":
                value = int(rng.integers(0, 1 << 32))
            elif name == "SIFT_CTRL":
                value = int(rng.random() < 0.8) | int(rng.integers(0, 2)) << 1 | \
                    int(rng.integers(0, 16)) << 8
            elif name == "SIFT_SEED":
                value = int(rng.integers(0, 1 << 32)) if rng.random() < 0.8 else 0
            else:
                start = int(rng.integers(0, 4096))
                end = int(rng.integers(0, 4097)) if rng.random() < 0.2 else \
                    int(rng.integers(start, 4097))
                value = start | end << 16
            steps.append(["wr", str(name), "0x%08X" % value])
    result = []
    for step in script:
        result += steps if step[0] == "sift_random" else [step]
    return result


def generate(case, case_path, out_dir):
    if "sift_random" in case:
        case = dict(case)
        case["script"] = random_settings(case["sift_random"], case["script"])
        runs.run_core(case, case_path, out_dir)
        return 0
    if "sift_pulses" in case:
        case = dict(case)
        case["extra_hits"] = list(case.get("extra_hits", [])) + pulse_hits(
            case, runs.delays_of(case))
        if not any(step[0] == "wr" and step[1] == "SERVO_CTRL" for step in case["script"]):
            runs.run_core(case, case_path, out_dir)
            return 0
    delays = runs.delays_of(case)
    script = runs.timed_script(case, delays)
    length = frame_length(script)
    quiet = [tuple(window) for window in case.get("quiet", [])]

    for attempt in range(ATTEMPTS):
        attempt_case = dict(case)
        attempt_case["quiet"] = [list(window) for window in quiet]
        capture = frames.Capture()

        def build(build_case, build_delays, hits, build_script):
            capture.planned = []
            restarts = [e for e in build_script.events if e.kind == "write" and
                        e.name == "SERVO_CTRL" and (e.value >> 1) & 1]
            if len(restarts) != 1:
                raise datapath.CaseError("the case writes RESTART exactly once")
            capture.restart = frames.restart_plan(restarts, build_script, build_delays, hits,
                                                  {"length": length})
            linear_pilot(capture.restart, build_script, build_delays, hits)
            # The core does not take RESTART, so it never sees the write
            events = build_script.events
            build_script.events = [e for e in events if e not in restarts]
            try:
                return settle(build_case, build_delays, hits, build_script)
            finally:
                build_script.events = events

        def settle(build_case, build_delays, hits, build_script):
            restart = capture.restart
            for _ in range(SETTLE_ROUNDS):
                expected = datapath.build(build_case, build_delays, hits, build_script)
                times = [item["time"] for item in expected.items
                         if item["kind"] == "det" and item["time"] < restart["time"]]
                if not times:
                    raise datapath.CaseError("no record before the RESTART")
                last = int(capture.epochs.map(np.array([max(times)]))[0][0])
                if restart.get("last_record") == last:
                    report(expected, restart)
                    return expected
                restart["last_record"] = last
            raise datapath.CaseError("the record before the RESTART does not settle")

        capture.install()
        try:
            runs.run_core(attempt_case, case_path, out_dir, build=build)
        except frames.NeedQuiet as need:
            quiet.append(need.window)
            print("adding quiet cycles %d..%d around the RESTART" % need.window)
            continue
        finally:
            capture.remove()
        return 0
    raise datapath.CaseError("quiet windows do not settle")


def linear_pilot(restart, script, delays, hits):
    """The frame-sync cases load the ideal table on the pilot input; these keep the linear
    table, so the new epoch 0 is taken again from the linear table's entry."""
    if any(e.kind == "write" and e.name in ("TBL_DATA", "CAL_CTRL") for e in script.events):
        raise datapath.CaseError("the sifting restart case keeps the linear tables")
    index = int(np.nonzero((hits.input_id == PILOT_INPUT) &
                           (hits.cycle == restart["pilot_cycle"]))[0][0])
    code = int(code_of(delays[PILOT_INPUT], hits.elapsed[index:index + 1],
                       hits.flip_a[index:index + 1], hits.flip_b[index:index + 1])[0])
    entry = linear_table()[max(code, 1) - 1]
    segment = datapath.Segment(script)
    counts = datapath.CountMap(segment)
    skew = datapath.sign_extend(segment.timeline("SKEW%d" % PILOT_INPUT).value(
        restart["pilot_cycle"]), 14)
    restart["pilot_time"] = (int(counts.count([restart["pilot_cycle"]])[0]) * datapath.FINE -
                             entry + skew)


def report(expected, restart):
    """Print what the stretch after the RESTART holds, so a case that lost it shows."""
    uncovered = [item for item in expected.items if item["kind"] == "det" and
                 not item["covered"] and item["cycle"] > restart["lo"]]
    first = restart.get("first")
    offset = None if first is None else first - restart["shift"]
    in_stretch = [item for item in expected.items if item["kind"] == "det" and
                  item["covered"] and item["time"] >= restart["pilot_time"] and
                  offset is not None and item["mapped"] < offset]
    print("  RESTART at cycles %d..%d, new epoch 0 from the pilot at cycle %d" %
          (restart["lo"], restart["hi"], restart["pilot_cycle"]))
    print("  %d uncovered records after it, %d records of the new epochs before the first "
          "frame start there" % (len(uncovered), len(in_stretch)))


if __name__ == "__main__":
    raise SystemExit("run through abq_model.py")
