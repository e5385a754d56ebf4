"""Calibration run and the closed-loop record stream, checked against the transmitter's grid."""

import numpy as np

from datapath import (FINE, LATENCY_MAX, LATENCY_MIN, CaseError, Expected, code_density_table,
                      in_gate, sign_extend)
from pilots import Pilots, offset_truth_u
from registers import field
from stimulus import (NUM_INPUTS, PILOT_INPUT, TAPS, TICKS_PER_CYCLE, TICKS_PER_PS, TICKS_PER_U,
                      code_of, pilot_grid, pilot_path_ticks)

# A hit reaches the calibration four cycles after its port cycle, and counting starts 193
# cycles after the START reaches the unit
CAL_REACH = 4
CAL_SWEEP = 193
BUILD_LAST = 197
DONE_AFTER = 199

U_PS = 1e12 / 384e6 / FINE
NOMINAL_PERIOD = 0x9D495183

# Tracking figure of the requirements, after lock
TRACK_PEAK_PS = 25.0
TRACK_RMS_PS = 5.0


def calibration_run(hits, delays, event, segment, ready_cycle):
    """Tables, SPAN_TAPS and DONE of one code-density run. The START lands somewhere in the
    write's window, so every first counted hit it allows is tried; an entry that differs
    between them is given with its spread."""
    # CH_EN may be written before the START, which then sees it, and not after it
    later = segment.writes[segment.writes.index(event) + 1:]
    if any(other.name == "CH_EN" for other in later):
        raise CaseError("CH_EN changes after a calibration run's START")
    enabled = segment.value_before(event, "CH_EN")
    mask = field("CAL_CTRL", event.value, "CH_MASK")
    hits_log2 = min(24, max(8, field("CAL_CTRL", event.value, "HITS_LOG2")))
    total = 1 << hits_log2
    inputs = {}
    meta = {}
    built = []
    for index in range(NUM_INPUTS):
        # The mask's top bit selects both pilots, but pilot B only while it is enabled
        if not (mask >> min(index, PILOT_INPUT)) & 1:
            continue
        if index > PILOT_INPUT and not (enabled >> index) & 1:
            continue
        if not (enabled >> index) & 1:
            inputs[index] = None
            meta["cal_incomplete_%d" % index] = 1
            continue
        mine = (hits.input_id == index) & (hits.cycle >= max(segment.start, ready_cycle))
        port = hits.cycle[mine]
        codes = code_of(delays[index], hits.elapsed[mine], hits.flip_a[mine], hits.flip_b[mine])
        address = np.maximum(codes, 1) - 1
        first_lo = int(np.searchsorted(port + CAL_REACH, event.lo + CAL_SWEEP, side="left"))
        first_hi = int(np.searchsorted(port + CAL_REACH, event.hi + CAL_SWEEP, side="left"))
        complete = [first + total <= port.size for first in range(first_lo, first_hi + 1)]
        if not any(complete):
            inputs[index] = None
            meta["cal_incomplete_%d" % index] = 1
            continue
        if not all(complete):
            raise CaseError("input %d may or may not finish its calibration run" % index)
        candidates = []
        spans = set()
        counted = []
        for first in range(first_lo, first_hi + 1):
            histogram = np.bincount(address[first:first + total], minlength=TAPS)
            candidates.append(code_density_table(histogram, hits_log2))
            spans.add(int(np.nonzero(histogram)[0].max()) + 1)
            counted.append(int(port[first + total - 1]) + CAL_REACH)
        stack = np.array(candidates)
        middle = stack[len(candidates) // 2]
        spread = np.abs(stack - middle).max(axis=0)
        inputs[index] = {"table": middle.astype(np.int64), "spread": spread.astype(np.int64),
                         "built": max(counted) + BUILD_LAST}
        built.append((min(counted), max(counted)))
        if len(spans) == 1:
            meta["span_taps_%d" % index] = spans.pop()
        meta["cal_spread_%d" % index] = int(spread.max())
    if built and not any(result is None for result in inputs.values()):
        meta["cal_done"] = "%d %d" % (max(b[0] for b in built) + DONE_AFTER,
                                      max(b[1] for b in built) + DONE_AFTER)
    return {"inputs": inputs, "meta": meta}


def missing_pilots(hits, origin, period):
    """Pilot periods of the run with no pilot edge at the ports, as (first, last) runs."""
    mine = hits.input_id == PILOT_INPUT
    true_times = hits.cycle[mine] * TICKS_PER_CYCLE - hits.elapsed[mine]
    present = np.unique(np.round((true_times - origin) / period).astype(np.int64))
    if present.size == 0:
        return []
    runs = []
    missing = np.setdiff1d(np.arange(present[0], present[-1] + 1), present)
    for index in missing.tolist():
        if runs and runs[-1][1] == index - 1:
            runs[-1][1] = index
        else:
            runs.append([index, index])
    return runs


def build_loop(case, delays, hits, segment, counts, events, dead_time_drops, expected):
    """Records of a closed-loop run. Input, order and count are exact. Each record carries the
    position of its own timestamp on the transmitter's slot grid, and the checker holds the
    slot and phase the block wrote to that position within the tracking bound."""
    pilot = case.get("pilot")
    if not pilot:
        raise CaseError("a closed-loop case needs a pilot")
    loop = case["closed_loop"]
    run = segment.timeline("RUN", lambda w: w & 1)
    origin, period = pilot_grid(pilot)

    # Timestamp of the undisturbed pilot edge of period 0: the pilot's own D_0 and skew
    skew_line = segment.timeline("SKEW8", lambda w: sign_extend(w, 14))
    skew_pilot = int(skew_line.values[-1])
    count_offset = int(counts.count([segment.start])[0]) - segment.start
    grid_u = (origin + int(delays[PILOT_INPUT][0])) / TICKS_PER_U + count_offset * FINE + skew_pilot
    slot_u = period / TICKS_PER_U / 256.0

    times = events["time"]
    inputs = events["input"]
    ports = events["port"]
    detections = np.nonzero(inputs < PILOT_INPUT)[0]
    running, unsure = run.over(ports[detections] + LATENCY_MIN, ports[detections] + LATENCY_MAX)
    if unsure.any():
        raise CaseError("detection at cycle %d reaches the slot map while RUN changes" %
                        ports[detections][unsure][0])
    chosen = detections[running.astype(bool)]

    length_line = segment.timeline("FRAME_CFG", lambda w: 256 * ((w & 0xFF) + 1))
    marker_line = segment.timeline("FRAME_CFG", lambda w: (w >> 8) & 0x7FF)
    gate_line = segment.timeline("GATE_CFG")
    window_line = segment.timeline("AP_WINDOW", lambda w: w & 0xFFFF)
    for line in (length_line, marker_line, gate_line, window_line):
        if chosen.size and line.lo.size and line.hi[-1] >= int(ports[chosen[0]]) - LATENCY_MAX:
            raise CaseError("%s changes while records flow" % line.name)
    if segment.register("OFFSET_ARM"):
        raise CaseError("offsets armed by firmware are not modelled in closed loop")
    # Frame sync arms its own offsets. The records carry their grid positions whatever the
    # offset, so the check realigns at each realignment frame start
    frame_sync = any(e.name == "FS_CTRL" and field("FS_CTRL", e.value, "ENABLE")
                     for e in segment.writes)
    if segment.register("FS_CTRL") and not frame_sync:
        raise CaseError("FS_CTRL written with frame sync left off")
    ap_window = int(window_line.values[-1])

    rows = []
    hit_index = events["hit"][chosen]
    true_ticks = hits.cycle[hit_index] * TICKS_PER_CYCLE - hits.elapsed[hit_index]
    ideal = (times[chosen] - grid_u) / slot_u
    # A step of the pilot's path moves the undisturbed pilot edges, and the grid with them
    ideal -= pilot_path_ticks(pilot, (times[chosen] - grid_u) * TICKS_PER_U + origin) / \
        TICKS_PER_U / slot_u
    true_position = (true_ticks - origin) / period * 256.0
    second = "pilot_b" in case
    if second:
        # Pilot B's timestamp grid, which the epochs follow after a rebase onto it
        offsets = offset_truth_u(case, delays, segment, times[chosen], grid_u)
        ideal_b = ideal - offsets / slot_u
    for position, event_index in enumerate(chosen.tolist()):
        rows.append("det %d %d %d %.4f %.4f %d %d %d%s\n" % (
            inputs[event_index], times[event_index], events["spread"][event_index],
            ideal[position], true_position[position],
            int(events["gap"][event_index] < ap_window), ports[event_index],
            events["code"][event_index],
            " %.4f" % ideal_b[position] if second else ""))

    meta = expected.meta
    meta["closed_loop"] = 1
    if frame_sync:
        meta["frame_sync"] = 1
    meta["slot_ps"] = "%.6f" % (slot_u * U_PS)
    meta["frame_length"] = int(length_line.values[-1])
    meta["marker_len"] = int(marker_line.values[-1])
    gate = int(gate_line.values[-1])
    meta["gate"] = "%d %d" % (gate & 0xFFF, (gate >> 16) & 0xFFF)
    if "photon_settle_cycle" in loop:
        meta["photon_settle"] = "%d %.6f" % (loop["photon_settle_cycle"],
                                             loop["light_phase_slots"])
    if "light_settle_cycles" in loop:
        # The light's grid, on which the in-gate detections' mean phase is the gate centre,
        # taken from the timestamps themselves
        start, end = gate & 0xFFF, (gate >> 16) & 0xFFF
        centre = (start + ((end - start) % 4096) / 2.0) / 4096.0
        phases = ideal - np.floor(ideal)
        inside = np.array([in_gate(int(p * 4096), start, end) for p in phases.tolist()],
                          dtype=bool)
        if not inside.any():
            raise CaseError("no in-gate detection to place the light's grid")
        offsets = (phases[inside] - centre + 0.5) % 1.0 - 0.5
        meta["light_settle"] = "%d %.6f" % (loop["light_settle_cycles"], offsets.mean())
        meta["light_phase_spread_ps"] = "%.2f" % (offsets.std() * slot_u * U_PS)
    for cycle, step_ns in pilot.get("path_steps", []):
        meta.setdefault("pilot_steps", []).append("%d %.3f" % (cycle, step_ns))
    if loop.get("relock_mark"):
        meta["relock_mark"] = loop["relock_mark"]
    if loop.get("locked_runs"):
        meta["locked_runs"] = 1
    meta["track_peak_ps"] = loop.get("peak_ps", TRACK_PEAK_PS)
    meta["track_rms_ps"] = loop.get("rms_ps", TRACK_RMS_PS)
    lock_window = field("LOCK_CFG", segment.timeline("LOCK_CFG").values[-1], "LOCK_WIN")
    meta["lock_window"] = lock_window
    if "pilot_b" in case or segment.register("PILOT_SEL"):
        pilots = Pilots(case, hits, segment)
        gaps = pilots.gaps()
        meta["grid_pilot"] = pilots.initial
        for low, high, active in pilots.intervals:
            meta.setdefault("pilot_active", []).append("%d %d %d" % (low, high, active))
        for switch in pilots.switches:
            meta.setdefault("pilot_switch", []).append("%d %d %d %s" % (
                switch["lo"], switch["hi"], switch["to"], switch["kind"]))
        for low, high in pilots.refusals:
            meta.setdefault("pilot_refusal", []).append("%d %d" % (low, high))
        meta["switch_count_expect"] = len(pilots.switches)
        for label, cycle, tolerance_ps in case.get("pilot_switch", {}).get("offset_reads", []):
            wanted = offset_truth_u(case, delays, segment,
                                    [grid_u + (cycle - origin / TICKS_PER_CYCLE) * FINE],
                                    grid_u)[0]
            meta.setdefault("reg_near", []).append("%s %.1f %.1f" % (
                label, wanted * 256, tolerance_ps / U_PS * 256))
        for label, cycle in case.get("pilot_switch", {}).get("standby_reads", []):
            state = pilots.standby_at(cycle)
            if state is None:
                raise CaseError("the standby changes state near the read at cycle %d" % cycle)
            meta.setdefault("reg_expect", []).append("%s %08x 00000006" % (label, state << 1))
        for label, cycle in case.get("pilot_switch", {}).get("miss_reads", []):
            meta.setdefault("reg_near", []).append("%s %d 2" % (label,
                                                               pilots.misses_before(cycle)))
        window = case.get("pilot_switch", {}).get("window_us")
        if window:
            meta["switch_window_us"] = window
    else:
        gaps = missing_pilots(hits, origin, period)
    for first, last in gaps:
        meta.setdefault("pilot_gaps", []).append("%d %d" % (first, last))

    # Steering word and frequency that the pilot offset implies
    offset_ppm = pilot.get("offset_ppm", 0.0)
    shift = field("SERVO_CTRL", segment.timeline("SERVO_CTRL").values[-1], "DCO_SHIFT")
    seed = int(segment.timeline("SLOT_PERIOD").values[-1])
    true_period = period / TICKS_PER_U / 256.0 * (1 << 22)
    meta["dco_expect"] = "%.3f %.3f" % ((true_period - NOMINAL_PERIOD) / (1 << shift),
                                        loop.get("dco_tolerance", 3.0))
    meta["freq_ppb_expect"] = "%.1f %.1f" % ((seed / true_period - 1.0) * 1e9,
                                             loop.get("freq_tolerance_ppb", 250.0))
    first_pilots = np.nonzero(inputs == int(meta.get("grid_pilot", PILOT_INPUT)))[0]
    if first_pilots.size:
        meta["first_uncovered_before"] = int(times[first_pilots[0]])
    # ACQ_FREQ is the winning hypothesis f_h, so positive for a pilot period above SLOT_PERIOD
    meta["acq_freq_expect"] = "%.1f %.1f" % ((true_period / seed - 1.0) * 1e9,
                                             loop.get("freq_tolerance_ppb", 250.0))
    meta["pilot_origin_cycle"] = "%.3f" % (origin / TICKS_PER_CYCLE)
    meta["pilot_period_cycles"] = "%.6f" % (period / TICKS_PER_CYCLE)
    for key in ("lock_limit_us",):
        if key in loop:
            meta[key] = loop[key]
    if loop.get("lose_lock"):
        meta["lose_lock"] = 1
        for low, high in segment.commands("SERVO_CTRL", 1):
            meta.setdefault("restart_window", []).append("%d %d" % (low, high))

    expected.items = []
    expected.loop_rows = rows
    expected.meta["dead_time_drops"] = " ".join(str(int(v)) for v in dead_time_drops)
    expected.meta["run_gaps"] = str(sum(1 for change in run.changes() if change[3] == 0))
    expected.counts = counts
    expected.segment = segment
    expected.boundary_cycles = {}
    return expected
