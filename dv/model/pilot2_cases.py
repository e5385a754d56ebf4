#!/usr/bin/env python3
"""Writes the second pilot's top-level cases, dv/tests/cases/p2_*.json, from one base."""

import argparse
import copy
import json
import os

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

# Pilot period in cycles, and the quick lock: a short acquisition at 3 ppm span
PERIOD = 39.3216
START = 56000
LOCK_BY = 190000
# PROTECT and AUTO set, SELECT as given
SEL_A = 0x6
SEL_B = 0x7
SWITCH = 0x8
# Pilot B is off after reset; firmware enables it before it calibrates
ENABLE_B = ["wr", "CH_EN", "0x3FF"]


def data_light(first, last, rate=2.0, phase=0.0):
    return {"inputs": list(range(8)), "rate_mcps": rate, "dead_ns": 20.0,
            "afterpulse_fraction": 0.02, "afterpulse_mean_ns": 60.0, "dark_cps": 10000,
            "start_cycle": first, "stop_cycle": last, "slot_phase": phase, "jitter_ps": 20.0}


def preamble(gate=None, photon=None):
    steps = [["comment", "written by dv/model/pilot2_cases.py"],
             ["comment", "calibrated tables and skews on all ten inputs, loaded through the "
                         "window"],
             ENABLE_B]
    for index in range(10):
        steps.append(["load_table", index, 1, "ideal"])
    for index in range(10):
        steps.append(["skew_ideal", index])
    steps += [["wr", "CAL_CTRL", {"SWAP": 1}],
              ["wr", "FRAME_CFG", {"LEN_PILOTS_M1": 15, "MARKER_LEN": 0}],
              ["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 4096}]]
    if gate:
        steps.append(["wr", "GATE_CFG", gate])
    if photon:
        steps.append(["wr", "PHOTON_CFG", photon])
    steps += [["wait_cycle", START - 2500],
              ["ring"],
              ["wr", "RUN", 1]]
    return steps


def acquire(select=None):
    steps = []
    if select is not None:
        steps.append(["wr", "PILOT_SEL", select])
    steps += [["wait_cycle", START + 500],
              ["wr", "PILOT_CFG", {"PERIOD_SLOTS": 256, "SPAN_PPM": 3, "DWELL_US": 25}],
              ["mark", "acq_start"],
              ["wr", "ACQ_CTRL", {"START": 1}],
              ["poll_until", "LOCK_STAT", "0x1", "0x1", LOCK_BY, "lock"],
              ["rd_log", "LOCK_FREQ"],
              ["rd_log", "LOCK_PHASE"]]
    return steps


def closing(end):
    return [["wait_cycle", end - 2000],
            ["rd_log", "PILOT_STAT", "pilot_stat"],
            ["rd_log", "SWITCH_COUNT", "switch_count"],
            ["rd_log", "STANDBY_MISS", "standby_miss"],
            ["rd_log", "PILOT_OFFSET_A", "offset_a"],
            ["rd_log", "PILOT_OFFSET_B", "offset_b"],
            ["rd_log", "LOCK_STAT"],
            ["rd_log", "LOCK_LOSS"],
            ["rd_log", "PILOT_MISS"],
            ["rd_log", "PILOT_OUTLIER"],
            ["rd_log", "ACQ_STAT"],
            ["rd_log", "ACQ_FREQ"],
            ["end", end]]


def base(seed, end, offset_ns, a_stop=None, missing=0.01, b=None, ppm=2.0):
    pilot = {"start_cycle": START, "stop_cycle": a_stop or end, "offset_ppm": ppm,
             "jitter_ps": 30.0, "missing_fraction": missing}
    pilot_b = {"offset_ns": offset_ns, "jitter_ps": 30.0, "missing_fraction": missing,
               "start_cycle": START, "stop_cycle": end}
    pilot_b.update(b or {})
    return {"seed": seed,
            "taps": {"spread": 0.4, "span_min": 1.1, "span_max": 1.4, "bubble_prob": 0.02},
            "ring": {"base": "0x0080000000", "size": 262144, "consume_delay": 50},
            "sources": [data_light(START - 1000, end - 1000)],
            "pilot": pilot, "pilot_b": pilot_b,
            "closed_loop": {"lock_limit_us": 1500},
            "pilot_switch": {"window_us": 1000},
            "checks": {"expect_no_drop": True}}


def automatic(seed, offset_ns):
    """Pilot A dies for good with PROTECT and AUTO set: one hitless automatic switch."""
    death = 280000
    end = death + 190000
    case = base(seed, end, offset_ns, a_stop=death)
    case["pilot_switch"]["offset_reads"] = [["offset_b_before", death - 5000, 12.0]]
    case["pilot_switch"]["standby_reads"] = [["pilot_stat_before", death - 5000]]
    case["script"] = preamble() + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["comment", "the standby qualifies on pilot B"],
        ["wr", "PILOT_SEL", SEL_A],
        ["wait_cycle", death - 5000],
        ["rd_log", "PILOT_STAT", "pilot_stat_before"],
        ["rd_log", "PILOT_OFFSET_B", "offset_b_before"],
        ["rd", "SWITCH_COUNT", "0x0"],
        ["comment", "pilot A fails for good; the loop goes on with pilot B"],
        ["wait_cycle", death + 20000],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "PILOT_SEL", "0x7", "0x7"],
        ["rd", "SWITCH_COUNT", "0x1"],
        ["comment", "PILOT_LOCK only, since a missing pilot B may put the loop in HOLDOVER"],
        ["rd", "LOCK_STAT", "0x1", "0x1"],
        ["rd", "IRQ_CAUSE", "0x80000", "0x80000"],
    ] + closing(end)
    return case


def switch_back(seed):
    """Automatic switch to B, refusals while A is ABSENT and SEEDING, then a manual switch
    back to A once it qualifies."""
    death, back = 260000, 340000
    end = 500000
    case = base(seed, end, 17.3, b={})
    case["pilot"]["dropouts"] = [[death, back]]
    case["pilot_switch"]["standby_reads"] = [["standby_absent", death + 20000],
                                             ["standby_seeding", back + 2000],
                                             ["standby_qualified", back + 40000]]
    case["script"] = preamble() + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A],
        ["comment", "pilot A drops out; a request while the standby is ABSENT is refused"],
        ["wait_cycle", death + 20000],
        ["rd_log", "PILOT_STAT", "standby_absent"],
        ["rd", "PILOT_STAT", "0x1", "0x11"],
        ["wr", "PILOT_SEL", SEL_B | SWITCH],
        ["wait", 400],
        ["rd", "PILOT_STAT", "0x11", "0x11"],
        ["rd", "SWITCH_COUNT", "0x1"],
        ["wr", "PILOT_STAT", {"SWITCH_REFUSED": 1}],
        ["rd", "PILOT_STAT", "0x1", "0x11"],
        ["comment", "pilot A is back; a request while it is SEEDING is refused"],
        ["wait_cycle", back + 2000],
        ["rd_log", "PILOT_STAT", "standby_seeding"],
        ["wr", "PILOT_SEL", SEL_B | SWITCH],
        ["wait", 400],
        ["rd", "PILOT_STAT", "0x11", "0x11"],
        ["rd", "SWITCH_COUNT", "0x1"],
        ["wr", "PILOT_STAT", {"SWITCH_REFUSED": 1}],
        ["comment", "pilot A qualified: the manual switch back is taken"],
        ["wait_cycle", back + 40000],
        ["rd_log", "PILOT_STAT", "standby_qualified"],
        ["wr", "PILOT_SEL", SEL_B | SWITCH],
        ["wait", 400],
        ["rd", "PILOT_STAT", "0x0", "0x11"],
        ["rd", "PILOT_SEL", "0x6", "0xF"],
        ["rd", "SWITCH_COUNT", "0x2"],
    ] + closing(end)
    return case


def restart_on_b(seed):
    """After an automatic switch a read-modify-write of PILOT_SEL does not switch back, and
    with A dead a RESTART in closed loop starts the loop again on B."""
    death = 240000
    restart = 320000
    end = 540000
    case = base(seed, end, -31.7, a_stop=death)
    case["closed_loop"]["lose_lock"] = True
    case["pilot_switch"]["lost"] = [[restart - 200, restart + 80000, 9]]
    case["script"] = preamble() + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A],
        ["wait_cycle", death + 20000],
        ["rd", "PILOT_SEL", "0x7", "0xF"],
        ["comment", "firmware writes back what it read, with AUTO cleared and set again"],
        ["wr", "PILOT_SEL", 0x3],
        ["wr", "PILOT_SEL", SEL_B],
        ["wait", 2000],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "SWITCH_COUNT", "0x1"],
        ["wait_cycle", restart],
        ["wr", "SERVO_CTRL", {"CLOSED_LOOP": 1, "RESTART": 1}],
        ["poll_until", "LOCK_STAT", "0x1", "0x1", restart + 80000, "relock"],
        ["rd", "PILOT_STAT", "0x1", "0x7"],
        ["rd", "PILOT_OFFSET_B", "0x0"],
        ["rd", "PILOT_OFFSET_A", "0x0"],
        ["rd", "SWITCH_COUNT", "0x1"],
    ] + closing(end)
    return case


def photon(seed):
    """The photon-aided correction settled about 60 u off, then a switch."""
    # The grid follows each step of A at the loop's 1 kHz, so A rings for about 200,000
    # cycles after its first update before it settles
    death = 420000
    end = death + 190000
    case = base(seed, end, 8.8, a_stop=death)
    case["sources"] = [data_light(START - 1000, end - 1000, phase=0.1)]
    case["closed_loop"]["photon_settle_cycle"] = death - 20000
    case["closed_loop"]["light_phase_slots"] = 0.1
    # The gate holds all the light, so the residual mean is not cut by its edge, and
    # PHOTON_SHIFT 10 applies the whole mean at each update, since T_s is 10.22
    script = preamble(gate={"GATE_START": 3096, "GATE_END": 1000},
                      photon={"PHOTON_COUNT": 1024, "PHOTON_SHIFT": 10})
    # The first steps of A move the frequency too, so LOCK_FREQ is read at the end
    steps = [step for step in acquire() if step != ["rd_log", "LOCK_FREQ"]]
    case["script"] = script + steps + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A],
        ["wait_cycle", death + 20000],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "SWITCH_COUNT", "0x1"],
    ] + closing(end)
    case["script"].insert(-1, ["rd_log", "LOCK_FREQ"])
    return case


def rebase(seed, offset_ns, how):
    """A switch onto B at offset D, then a rebase: by COAST when B drops out past holdover, or
    by a lock loss when B's path steps by 5 ns. The grid moves to B's."""
    death = 240000
    event = 320000
    end = 580000
    extra = {}
    if how == "coast":
        extra = {"dropouts": [[event, event + 30000]]}
    else:
        extra = {"offset_steps": [[event, 5.0]]}
    case = base(seed, end, offset_ns, a_stop=death, b=extra)
    case["closed_loop"]["lose_lock"] = True
    case["pilot_switch"]["lost"] = [[event - 200, event + 150000, 9]]
    case["sources"] = [data_light(START - 1000, event - 40000),
                       dict(data_light(event - 40000, event + 40000, rate=40.0),
                            afterpulse_fraction=0.0, dark_cps=0),
                       data_light(event + 40000, end - 1000)]
    script = preamble()
    script.insert(script.index(["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 4096}]),
                  ["wr", "DEAD_TIME", 7])
    script[script.index(["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 4096}])] = \
        ["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 256}]
    case["script"] = script + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A],
        ["wait_cycle", death + 20000],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["poll_until", "LOCK_STAT", "0x1", "0x1", event + 150000, "relock"],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "PILOT_OFFSET_B", "0x0"],
        ["comment", "running out of holdover into COAST loses lock as LOCK_N bad pilots do"],
        ["rd", "LOCK_LOSS", "0x1"],
        ["rd", "IRQ_CAUSE", "0x400", "0x400"],
    ] + closing(end)
    return case


def both_lost(seed):
    """Both pilots lost, holdover then COAST, and pilot B alone comes back."""
    lost = 240000
    end = 540000
    case = base(seed, end, 12.5, a_stop=lost, b={"dropouts": [[lost, lost + 60000]]})
    case["closed_loop"]["lose_lock"] = True
    case["pilot_switch"]["lost"] = [[lost - 200, lost + 180000, 9]]
    script = preamble()
    script[script.index(["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 4096}])] = \
        ["wr", "SERVO_CFG", {"BW_HZ": 1000, "HOLDOVER_PILOTS": 256}]
    # PROTECT without AUTO, so no switch is made before both are gone
    case["script"] = script + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", 0x2],
        ["wait_cycle", lost + 30000],
        ["rd", "LOCK_STAT", "0xC", "0xF"],
        ["poll_until", "LOCK_STAT", "0x1", "0x1", lost + 180000, "relock"],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "PILOT_SEL", "0x1", "0x1"],
        ["rd", "SWITCH_COUNT", "0x0"],
    ] + closing(end)
    return case


def cold_b(seed):
    """Acquisition from cold on pilot B with pilot A absent."""
    end = 320000
    case = base(seed, end, -44.0)
    case["pilot"]["enable"] = False
    case["script"] = preamble() + acquire(select=0x1) + [
        ["rd", "PILOT_STAT", "0x1", "0x7"],
        ["rd", "PILOT_OFFSET_A", "0x0"],
        ["rd", "PILOT_OFFSET_B", "0x0"],
    ] + closing(end)
    return case


def drift(seed):
    """Pilot B's offset drifts by 1 ns over the run across +T_p/2; the standby follows it and
    wraps without losing its qualification."""
    end = 1120000
    case = base(seed, end, 50.75, b={"drift_ns": 1.0})
    reads = [[("offset_b_%d" % n), cycle, 15.0] for n, cycle in
             enumerate((320000, 470000, 620000, 820000, 1100000))]
    case["pilot_switch"]["offset_reads"] = reads
    case["pilot_switch"]["standby_reads"] = [["standby_%d" % n, cycle]
                                             for n, (_, cycle, _) in enumerate(reads)]
    steps = []
    for (label, cycle, _), (state, _) in zip(reads, case["pilot_switch"]["standby_reads"]):
        steps += [["wait_cycle", cycle], ["rd_log", "PILOT_OFFSET_B", label],
                  ["rd_log", "PILOT_STAT", state]]
    case["script"] = preamble() + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A]] + steps + closing(end)
    return case


def qualify(seed, missing):
    """Qualification with both pilots missing pulses at random."""
    end = 420000
    case = base(seed, end, -5.2, missing=missing)
    reads = [[("standby_%d" % n), cycle] for n, cycle in enumerate((196000, 220000, 280000,
                                                                      410000))]
    case["pilot_switch"]["standby_reads"] = reads
    case["pilot_switch"]["miss_reads"] = [["standby_miss", end - 2000]]
    steps = []
    for label, cycle in reads:
        steps += [["wait_cycle", cycle], ["rd_log", "PILOT_STAT", label]]
    case["script"] = preamble() + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A]] + steps + closing(end)
    return case


def throughput_switch(seed):
    """An automatic switch with the data inputs at the throughput load."""
    death = 260000
    end = death + 40000
    case = base(seed, end, 29.9, a_stop=death)
    case["pilot_switch"]["window_us"] = 100
    case["sources"] = [data_light(START - 1000, death - 20000),
                       dict(data_light(death - 20000, end - 1000, rate=40.0),
                            afterpulse_fraction=0.0, dark_cps=0)]
    script = preamble()
    script.insert(2, ["wr", "DEAD_TIME", 7])
    case["script"] = script + acquire() + [
        ["wait_cycle", LOCK_BY + 1000],
        ["wr", "PILOT_SEL", SEL_A],
        ["wait_cycle", death + 20000],
        ["rd", "PILOT_STAT", "0x1", "0x1"],
        ["rd", "SWITCH_COUNT", "0x1"],
    ] + closing(end)
    return case


def select_writes(seed):
    """Firmware cannot see the decision cycle. SWITCH requests with the standby ABSENT step
    through a pilot period about a cycle at a time and each is refused once, and PILOT_SEL
    is written back to back across the decisions of two automatic switches, with the two
    write streams a cycle apart, and never disturbs them."""
    sweep = LOCK_BY + 2000
    trials = 44
    qualify = sweep + int(trials * 16 * PERIOD) + 2000
    death_a = qualify + 25000
    back_a = death_a + 20000
    death_b = back_a + 25000
    back_b = death_b + 20000
    end = back_b + 40000
    case = base(seed, end, -21.3, b={"dropouts": [[death_b, back_b]]})
    case["pilot"]["dropouts"] = [[death_a, back_a]]
    case["pilot_switch"]["standby_reads"] = [["standby_absent", sweep - 500],
                                             ["standby_before_a", death_a - 3000],
                                             ["standby_before_b", death_b - 3000]]
    steps = [["wait_cycle", LOCK_BY + 1000],
             ["comment", "PROTECT and AUTO clear, so every request is refused"],
             ["wr", "PILOT_SEL", 0x0],
             ["wait_cycle", sweep - 500],
             ["rd_log", "PILOT_STAT", "standby_absent"]]
    for trial in range(trials):
        steps += [["wait_cycle", int(round(sweep + trial * 16 * PERIOD)) + trial],
                  ["wr", "PILOT_SEL", SWITCH],
                  ["wait", 200],
                  ["rd", "PILOT_STAT", "0x10", "0x11"],
                  ["wr", "PILOT_STAT", {"SWITCH_REFUSED": 1}],
                  ["rd", "PILOT_STAT", "0x0", "0x11"]]
    steps += [["rd", "SWITCH_COUNT", "0x0"],
              ["wait_cycle", qualify],
              ["wr", "PILOT_SEL", SEL_A]]
    for number, (death, before, after) in enumerate(((death_a, SEL_A, "0x1"),
                                                     (death_b, SEL_B, "0x0"))):
        steps += [["wait_cycle", death - 3000],
                  ["rd_log", "PILOT_STAT", "standby_before_%s" % "ab"[number]],
                  ["wr", "IRQ_CAUSE", "0x80000"],
                  ["comment", "the value read before the switch, written back across it"],
                  ["wait_cycle", death + 40 + number]]
        steps += [["mark", "storm_%d" % number]]
        steps += [["wr", "PILOT_SEL", before] for _ in range(300)]
        steps += [["mark", "storm_%d_end" % number],
                  ["wait_cycle", death + 12000],
                  ["rd", "PILOT_STAT", after, "0x11"],
                  ["rd", "PILOT_SEL", "0x6", "0xE"],
                  ["rd", "SWITCH_COUNT", "0x%x" % (number + 1)],
                  ["rd", "LOCK_STAT", "0x1", "0x1"],
                  ["rd", "IRQ_CAUSE", "0x80000", "0x80000"]]
    case["script"] = preamble() + acquire() + steps + closing(end)
    return case


def derived(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        return json.load(handle)


def throughput_two(name, seed):
    """The throughput case with pilot B beside pilot A; pilot B makes no record."""
    case = derived(name)
    case["seed"] = seed
    case["pilot_b"] = {"offset_ns": -18.6, "jitter_ps": 30.0,
                       "start_cycle": case["pilot"]["start_cycle"],
                       "stop_cycle": case["pilot"]["stop_cycle"]}
    # The swaps move pilot B's bank too
    for step in case["script"]:
        if step[:2] == ["rd", "CAL_STAT"]:
            step[2:] = [value.replace("0x01FF0000", "0x03FF0000") for value in step[2:]]
    case["script"][0:0] = [["comment", "written by dv/model/pilot2_cases.py from %s" % name],
                           ENABLE_B]
    return case


def driver_two(seed):
    """The driver sequence from cold, then PROTECT and two switches over 10 ms of tracking."""
    case = derived("driver_sequence_full")
    case["seed"] = seed
    lock = 42378000
    death, back, manual = lock + 400000, lock + 1400000, lock + 2400000
    end = lock + 3900000
    case["pilot"]["stop_cycle"] = end - 1000
    case["pilot"]["dropouts"] = [[death, back]]
    case["pilot_b"] = {"offset_ns": 33.3, "jitter_ps": 30.0, "missing_fraction": 0.01,
                       "start_cycle": case["pilot"]["start_cycle"], "stop_cycle": end - 1000}
    case["pilot_switch"] = {"window_us": 1000}
    for source in case["sources"]:
        source["stop_cycle"] = min(source["stop_cycle"], end - 2000) \
            if source["stop_cycle"] < lock else end - 2000
    script = [step for step in case["script"] if step[0] != "end"]
    script.insert(0, ["comment", "written by dv/model/pilot2_cases.py from driver_sequence_full"])
    start = [n for n, step in enumerate(script) if step[:2] == ["wr", "CAL_CTRL"]][0]
    script.insert(start, ENABLE_B)
    script.insert(script.index(["rd_log", "SPAN_TAPS8"]) + 1, ["rd_log", "SPAN_TAPS9"])
    script += [["wait_cycle", lock + 20000],
               ["wr", "PILOT_SEL", SEL_A],
               ["comment", "pilot A drops out and comes back; the loop switches to B and "
                           "firmware switches back"],
               ["wait_cycle", death + 20000],
               ["rd", "PILOT_STAT", "0x1", "0x1"],
               ["wait_cycle", manual],
               ["wr", "PILOT_SEL", SEL_B | SWITCH],
               ["wait", 400],
               ["rd", "PILOT_STAT", "0x0", "0x11"],
               ["rd", "SWITCH_COUNT", "0x2"]] + closing(end)
    case["script"] = script
    return case


def misses_10ms(seed):
    """10 ms of tracking at SWITCH_MISSES 4 with both pilots at 1% missing."""
    case = derived("tracking_10ms")
    case["seed"] = seed
    case["pilot_b"] = {"offset_ns": -12.1, "jitter_ps": 30.0, "missing_fraction": 0.01,
                       "start_cycle": case["pilot"]["start_cycle"],
                       "stop_cycle": case["pilot"]["stop_cycle"]}
    end = case["script"][-1][1]
    script = [step for step in case["script"] if step[0] not in ("end", "wait_cycle") or
              step[1] < 1000000]
    script.insert(0, ["comment", "written by dv/model/pilot2_cases.py from tracking_10ms"])
    script.insert(1, ENABLE_B)
    script.insert(script.index(["load_table", 8, 1, "ideal"]) + 1, ["load_table", 9, 1, "ideal"])
    script.insert(script.index(["skew_ideal", 8]) + 1, ["skew_ideal", 9])
    script += [["wait_cycle", 650000],
               ["wr", "PILOT_SEL", SEL_A],
               ["wr", "PILOT_SWITCH_CFG", {"SWITCH_MISSES": 4}]] + closing(end)
    case["script"] = script
    return case


def reset_values(note):
    return [["comment", note],
            ["rd", "CH_EN", "0x1FF"],
            ["rd", "PILOT_SEL", "0x4"],
            ["rd", "PILOT_SWITCH_CFG", "0x08010004"],
            ["rd", "PILOT_STAT", "0x0"],
            ["rd", "SWITCH_COUNT", "0x0"],
            ["rd", "STANDBY_MISS", "0x0"],
            ["rd", "PILOT_OFFSET_A", "0x0"],
            ["rd", "PILOT_OFFSET_B", "0x0"]]


def reset_mid(seed):
    """Reset in the middle of an automatic switch, the first access right after it."""
    death = 280000
    case = automatic(seed, 23.4)
    del case["closed_loop"]
    del case["pilot_switch"]
    switch = death + int(4 * PERIOD)
    script = [step for step in case["script"] if step[0] != "end"]
    script = script[:script.index(["wait_cycle", death + 20000])]
    script += [["wait_cycle", switch - 40],
               ["reset", 20]] + reset_values("the first access in the cycle after the reset") + [
        ["comment", "records again in open loop, with pilot A back and pilot B enabled"],
        ENABLE_B,
        ["wr", "IRQ_MASK", {"MASK": 1}],
        ["wr", "FRAME_CFG", {"LEN_PILOTS_M1": 15, "MARKER_LEN": 0}],
        ["ring"],
        ["wait_cycle", switch + 2000],
        ["wr", "RUN", 1],
        ["wait", 2000],
        ["rd", "PILOT_STAT", "0x0"],
        ["rd", "SWITCH_COUNT", "0x0"],
        ["end", switch + 32000]]
    case["script"] = script
    case["pilot"]["dropouts"] = [[death, switch + 1000]]
    case["pilot"]["stop_cycle"] = switch + 31000
    case["pilot_b"]["stop_cycle"] = switch + 31000
    for source in case["sources"]:
        source["stop_cycle"] = switch + 30000
    return case


def random_init(seed):
    """The pilot registers at reset from a random initial state, beside the records."""
    case = derived("random_init")
    case["seed"] = seed
    case["pilot_b"] = {"offset_ns": 7.7, "jitter_ps": 30.0,
                       "start_cycle": case["pilot"]["start_cycle"],
                       "stop_cycle": case["pilot"]["stop_cycle"]}
    script = case["script"]
    script[0:0] = reset_values("written by dv/model/pilot2_cases.py from random_init") + [
        ENABLE_B]
    return case


def write(name, case):
    path = os.path.join(CASES, name + ".json")
    with open(path, "w") as handle:
        json.dump(case, handle, indent=1)
        handle.write("\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    cases = {
        "p2_switch_auto_0": automatic(2001, 0.0),
        "p2_switch_auto_random": automatic(2002, 23.417),
        "p2_switch_auto_wrap_plus": automatic(2003, 50.8),
        "p2_switch_auto_wrap_minus": automatic(2004, -50.9),
        "p2_switch_back": switch_back(2005),
        "p2_restart_on_b": restart_on_b(2006),
        "p2_photon_switch": photon(2007),
        "p2_rebase_coast": rebase(2008, 40.0, "coast"),
        "p2_rebase_lock_loss": rebase(2009, -40.0, "lock_loss"),
        "p2_both_lost": both_lost(2010),
        "p2_cold_b": cold_b(2011),
        "p2_drift": drift(2012),
        "p2_qualify_1pct": qualify(2013, 0.01),
        "p2_qualify_5pct": qualify(2014, 0.05),
        "p2_switch_throughput": throughput_switch(2015),
        "p2_select_writes": select_writes(2022),
    }
    cases.update({
        "p2_reset_mid": reset_mid(2020),
        "p2_random_init": random_init(2021),
        "p2_throughput_short": throughput_two("throughput_short", 2016),
        "p2_throughput": throughput_two("throughput", 2017),
        "p2_driver_sequence_full": driver_two(2018),
        "p2_switch_misses_10ms": misses_10ms(2019),
    })
    for name, case in cases.items():
        write(name, copy.deepcopy(case))


if __name__ == "__main__":
    main()
