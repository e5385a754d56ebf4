#!/usr/bin/env python3
"""Writes the closed-loop tracking cases photon_rated*.json and relock_step.json."""

import argparse

from pilot2_cases import write

CLOCK_MHZ = 384
START = 56000
# The specification's settling time of the photon-aided correction at the rated
# rate with the reset PHOTON_CFG: 1 ms after PILOT_LOCK
LIGHT_SETTLE_CYCLES = 384000


def light(first, last, rate, phase, jitter_ps, dead_ns=20.0, clean=False):
    source = {"inputs": list(range(8)), "rate_mcps": rate, "dead_ns": dead_ns,
              "afterpulse_fraction": 0.02, "afterpulse_mean_ns": 60.0, "dark_cps": 10000,
              "start_cycle": first, "stop_cycle": last, "slot_phase": phase,
              "jitter_ps": jitter_ps}
    if clean:
        source.update(afterpulse_fraction=0.0, dark_cps=0)
    return source


def preamble(bandwidth, gate=None):
    steps = [["comment", "written by dv/model/loop_cases.py"],
             ["comment", "calibrated tables and skews, loaded through the window"]]
    for index in range(9):
        steps.append(["load_table", index, 1, "ideal"])
    for index in range(9):
        steps.append(["skew_ideal", index])
    steps += [["wr", "CAL_CTRL", {"SWAP": 1}],
              ["wr", "FRAME_CFG", {"LEN_PILOTS_M1": 15, "MARKER_LEN": 0}],
              ["wr", "SERVO_CFG", {"BW_HZ": bandwidth, "HOLDOVER_PILOTS": 4096}]]
    if gate:
        steps.append(["wr", "GATE_CFG", gate])
    steps += [["comment", "the loop starts from the first pilot at SLOT_PERIOD"],
              ["wr", "SERVO_CTRL", {"CLOSED_LOOP": 1}],
              ["wait_cycle", START - 2500],
              ["ring"],
              ["wr", "RUN", 1]]
    return steps


def closing(end):
    return [["wait_cycle", end - 2000],
            ["rd_log", "LOCK_STAT"],
            ["rd_log", "LOCK_LOSS"],
            ["rd_log", "LOCK_FREQ"],
            ["rd_log", "PILOT_MISS"],
            ["rd_log", "PILOT_OUTLIER"],
            ["end", end]]


def base(seed, end, ppm, ring_size=262144):
    return {"seed": seed,
            "taps": {"spread": 0.4, "span_min": 1.1, "span_max": 1.4, "bubble_prob": 0.02},
            "ring": {"base": "0x0080000000", "size": ring_size, "consume_delay": 0},
            "pilot": {"start_cycle": START, "stop_cycle": end - 1000, "offset_ppm": ppm,
                      "jitter_ps": 30.0, "missing_fraction": 0.01},
            "closed_loop": {"locked_runs": True},
            "checks": {"expect_no_drop": True}}


def photon_rated(seed, bandwidth, ppm):
    """The photon-aided correction at the reset PHOTON_CFG and the rated detection rate: light
    40 ps after the slot centre, 128 M in-gate detections/s over the eight inputs."""
    lock_by = 300000
    # A quarter of a millisecond of records held to the light's grid at the latest lock
    end = lock_by + LIGHT_SETTLE_CYCLES + 96000
    case = base(seed, end, ppm, ring_size=1048576)
    # A dead time of 26.1 ns keeps every input at one hit per 10 cycles or slower
    case["sources"] = [light(START - 1000, end - 2000, 16.0, 0.6, 5.0, dead_ns=26.1,
                             clean=True)]
    case["closed_loop"]["light_settle_cycles"] = LIGHT_SETTLE_CYCLES
    if bandwidth > 8000:
        # The model's own tolerance: at 30 ps of pilot jitter the loop's frequency noise
        # moves the DCO word by about 0.9 RMS at BW_HZ 10,000, and by up to 4.5 in 200,000
        # pilots of the loop the specification describes
        case["closed_loop"]["dco_tolerance"] = 6.0
    case["script"] = preamble(bandwidth, gate={"GATE_START": 1024, "GATE_END": 3072}) + [
        ["comment", "PHOTON_CFG stays at its reset value"],
        ["rd_log", "PHOTON_CFG", "photon_cfg"],
        ["poll_until", "LOCK_STAT", "0x1", "0x1", lock_by, "lock"],
    ] + closing(end)
    case["script"].insert(-1, ["rd", "LOCK_LOSS", "0x0"])
    return case


def relock_step(seed):
    """Locked at BW_HZ 8,000, then every pilot edge 5 ns later: LOCK_N bad pilots lose lock
    into PULL_IN, and from PILOT_LOCK on the records follow the moved grid."""
    lock_by = 230000
    step = 250000
    relock_by = step + 250000
    end = relock_by + 10000
    case = base(seed, end, 2.5)
    case["pilot"]["path_steps"] = [[step, 5.0]]
    # A missing pilot among the first LOCK_N after the step would enter HOLDOVER instead
    case["pilot"]["none_missing"] = [[step - 400, step + 4000]]
    case["sources"] = [light(START - 1000, end - 2000, 2.0, 0.0, 20.0)]
    case["closed_loop"].update({"lose_lock": True, "relock_mark": "relock"})
    case["script"] = preamble(8000) + [
        ["poll_until", "LOCK_STAT", "0x1", "0x1", lock_by, "lock"],
        ["rd", "LOCK_LOSS", "0x0"],
        ["comment", "the pilot's path steps by 5 ns; LOCK_N bad pilots lose lock"],
        ["wait_cycle", step + 20000],
        ["rd", "LOCK_STAT", "0x6", "0xF"],
        ["rd", "LOCK_LOSS", "0x1"],
        ["rd", "IRQ_CAUSE", "0x400", "0x400"],
        ["poll_until", "LOCK_STAT", "0x1", "0x1", relock_by, "relock"],
    ] + closing(end)
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    write("photon_rated", photon_rated(2101, 1000, 3.0))
    write("photon_rated_bw10k", photon_rated(2102, 10000, -4.0))
    write("relock_step", relock_step(2103))


if __name__ == "__main__":
    main()
