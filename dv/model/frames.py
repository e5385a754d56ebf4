"""Frame sync at the top level: marker photons, the acquisition and tracking model, and the check.

The core model maps every record; this module adds the transmitter's marker to the stimulus,
follows frame sync over the expected stream and hands each offset it arms back to the core's
frame numbering, so the slot in frame of every record after a lock or slip is exact.
"""

import numpy as np

import datapath
import runs
from checker import check as check_stream, read_meta
from registers import RESET_VALUES, field
from stimulus import (PILOT_INPUT, SLOT_PS, TICKS_PER_CYCLE, TICKS_PER_PS, TICKS_PER_U,
                      code_of)

CLEAR_CYCLES = 258
# Rounds of added quiet windows before the case is given up
QUIET_ATTEMPTS = 12
# Cycles from a frame start leaving the slot map to a decision taken on it
DECISION_SLACK = 8
# Cycles a scan may take beyond the sum over its groups
SCAN_FINISH = 30
IRQ_FRAME_LOCK = 11
IRQ_FRAME_MISS = 12
IRQ_SLIP = 13
# Whole windows after the marker moves within which a step of one or two slots is corrected,
# stated for the reset FS_TRACK
STEP_BOUNDS = {1: 6, 2: 8}


class Rebuild(Exception):
    """The walk armed an offset that the stream was not built with."""


class NeedQuiet(Exception):
    """Records may fall into a histogram clear; the data inputs must be quiet there."""

    def __init__(self, first, last):
        super().__init__("quiet %d..%d" % (first, last))
        self.window = (int(first), int(last))


class Capture:
    """Wraps the core's Epochs and Numbering: keeps the epochs and applies planned offsets."""

    def __init__(self):
        self.epochs = None
        self.planned = []
        self.numbering = None
        # A RESTART in open loop: the epochs of the pilot after it count on from shift, a
        # multiple of LEN past every slot of the old epochs
        self.restart = None

    def install(self):
        capture = self
        base_epochs = datapath.Epochs
        base_numbering = datapath.Numbering

        class Epochs(base_epochs):
            def __init__(self, *args):
                super().__init__(*args)
                capture.epochs = self
                restart = capture.restart
                if restart is not None:
                    self.after = base_epochs(restart["pilot_time"], self.period)
                    last = int(base_epochs.map(self, np.array([restart["time"]]))[0][0])
                    length = restart["length"]
                    restart["hold"] = last + 1
                    restart["shift"] = length * (-(-(last + 2 * length) // length))

            def map(self, times):
                slots, phases, covered = super().map(times)
                restart = capture.restart
                if restart is None:
                    return slots, phases, covered
                times = np.asarray(times, dtype=np.int64)
                later = times >= restart["pilot_time"]
                if later.any():
                    new_slots, new_phases, new_covered = self.after.map(times[later])
                    slots[later] = new_slots + restart["shift"]
                    phases[later] = new_phases
                    covered[later] = new_covered
                gap = (times >= restart["time"]) & ~later
                slots[gap] = restart["hold"]
                phases[gap] = 0
                covered[gap] = False
                return slots, phases, covered

            def slot_time(self, slots):
                restart = capture.restart
                slots = np.asarray(slots, dtype=np.int64)
                if restart is None:
                    return super().slot_time(slots)
                later = slots >= restart["shift"]
                result = super().slot_time(np.where(later, 0, slots))
                if later.any():
                    result[later] = self.after.slot_time(slots[later] - restart["shift"])
                return result

        class Numbering(base_numbering):
            def __init__(self, length, offset):
                super().__init__(length, offset)
                restart = capture.restart
                for arm in capture.planned:
                    if restart is not None and arm["slot"] >= restart["shift"] and \
                            not restart.get("applied"):
                        self.resume(restart)
                    self.arm(arm["slot"], arm["offset"])
                if restart is not None and not restart.get("applied"):
                    self.resume(restart)
                if restart is not None:
                    restart.pop("applied")
                capture.numbering = self

            def frame_and_slot(self, slots):
                frames, in_frame = super().frame_and_slot(slots)
                restart = capture.restart
                if restart is None:
                    return frames, in_frame
                slots = np.asarray(slots, dtype=np.int64)
                # Uncovered events keep the frame and slot in frame of the last record. Those
                # of the new epochs before the first m = d stay in that frame, and their slot
                # in frame is held until (m - d) mod LEN catches up, so it never decreases.
                gap = (slots >= restart["hold"]) & (slots < restart["first"])
                last = restart.get("last_record")
                if gap.any() and last is not None:
                    last_frame, last_slot = super().frame_and_slot(np.array([last]))
                    frames[gap] = last_frame[0]
                    offset = restart["first"] - restart["shift"]
                    counted = (slots - restart["shift"] - offset) % self.length
                    counted = np.where(slots >= restart["shift"], counted, 0)
                    in_frame[gap] = np.maximum(last_slot[0], counted[gap])
                return frames, in_frame

            def resume(self, restart):
                """Old numbering held from the RESTART; the frame number goes on by one at the
                first m = d after the new epoch 0."""
                regime = self.regimes[-1]
                regime["hold"] = restart["hold"]
                held = self._regime_frame(regime, np.array([restart["hold"] - 1]))[0]
                first = restart["shift"] + regime["offset"]
                restart["first"] = first
                self.regimes.append({"start": first - 1, "offset": regime["offset"],
                                     "frame0": int(held), "hold": None, "realign": False,
                                     "length": self.length, "zero": restart["shift"]})
                restart["applied"] = True

        self.saved = (base_epochs, base_numbering)
        datapath.Epochs = Epochs
        datapath.Numbering = Numbering

    def remove(self):
        datapath.Epochs, datapath.Numbering = self.saved


def restart_plan(restarts, script, delays, hits, cfg):
    """Where the open-loop RESTART splits the epochs: the data inputs are quiet around the
    write, and the first pilot after it gives the new epoch 0."""
    if len(restarts) != 1:
        raise datapath.CaseError("the frame-sync model takes one RESTART")
    event = restarts[0]
    segment = datapath.Segment(script)
    counts = datapath.CountMap(segment)
    first_quiet, last_quiet = event.lo - runs.LATENCY - 10, event.hi + 30
    data = (hits.input_id < PILOT_INPUT) & (hits.cycle >= first_quiet) & \
        (hits.cycle <= last_quiet)
    if data.any():
        raise NeedQuiet(first_quiet, last_quiet)
    pilots = np.nonzero((hits.input_id == PILOT_INPUT) & (hits.cycle > event.hi))[0]
    earlier = (hits.input_id == PILOT_INPUT) & (hits.cycle >= event.lo - 64) & \
        (hits.cycle <= event.hi)
    if not pilots.size or earlier.any():
        raise datapath.CaseError("the RESTART needs a pilot gap around it and a pilot after it")
    index = int(pilots[0])
    code = int(code_of(delays[PILOT_INPUT], hits.elapsed[index:index + 1],
                       hits.flip_a[index:index + 1], hits.flip_b[index:index + 1])[0])
    entry = datapath.ideal_table(delays[PILOT_INPUT])[max(code, 1) - 1]
    skew = -int(round(delays[PILOT_INPUT][0] / TICKS_PER_U))
    pilot_time = int(counts.count([int(hits.cycle[index])])[0]) * datapath.FINE - entry + skew
    split_time = int(counts.count([event.lo - runs.LATENCY])[0]) * datapath.FINE
    return {"time": split_time, "pilot_time": pilot_time, "pilot_cycle": int(hits.cycle[index]),
            "lo": event.lo, "hi": event.hi, "length": cfg["length"]}


def marker_bits(seed, length):
    rng = np.random.default_rng(int(seed))
    return [int(b) for b in rng.integers(0, 2, length)]


def settings(segment, marker):
    """Frame-sync settings from the script's last writes before ENABLE."""
    def last(name):
        return segment.timeline(name).values[-1]
    frame_cfg = int(last("FRAME_CFG"))
    fs_ctrl = int(last("FS_CTRL"))
    fs_test = int(last("FS_TEST"))
    fs_track = int(last("FS_TRACK"))
    length = 256 * (field("FRAME_CFG", frame_cfg, "LEN_PILOTS_M1") + 1)
    marker_len = field("FRAME_CFG", frame_cfg, "MARKER_LEN")
    enables = [(e.lo, e.hi) for e in segment.writes
               if e.name == "FS_CTRL" and field("FS_CTRL", e.value, "ENABLE")]
    if len(enables) != 1:
        raise datapath.CaseError("the frame-sync case sets ENABLE exactly once")
    if field("FS_CTRL", fs_ctrl, "ALL_OFFSETS"):
        raise datapath.CaseError("the top-level frame-sync model covers pilot-aligned mode")
    return {"length": length, "marker_len": marker_len,
            "frames": field("FRAME_CFG", frame_cfg, "FRAMES"),
            "accumulate": max(1, field("FS_CTRL", fs_ctrl, "ACCUMULATE")),
            "min_peak": field("FS_TEST", fs_test, "MIN_PEAK"),
            "ratio": field("FS_TEST", fs_test, "RATIO"),
            "window": max(1, field("FS_TRACK", fs_track, "WINDOW")),
            "bad": max(1, field("FS_TRACK", fs_track, "BAD")),
            "enable": enables[0],
            "weights": np.array([1 if marker[j] else -1 for j in range(marker_len)],
                                dtype=np.int64)}


def scan(hist, cfg):
    """Pilot-aligned scan: every offset that is a multiple of 256."""
    length = cfg["length"]
    positions = np.arange(cfg["marker_len"])
    scores = []
    for offset in range(0, length, 256):
        scores.append(int(np.sum(hist[(offset + positions) % length] * cfg["weights"])))
    best = int(np.argmax(scores))
    peak = scores[best]
    others = [s for i, s in enumerate(scores) if i != best]
    second = max(0, max(others)) if others else 0
    passed = peak >= cfg["min_peak"] and 16 * peak >= cfg["ratio"] * second
    # Time: one group of 16 offsets per 256, each reading the counted words it needs
    counted = hist.reshape(-1, 16).sum(axis=1) > 0
    words = -(-cfg["marker_len"] // 16)
    cycles = 0
    for group in range(length // 256):
        needed = (16 * group + np.arange(words)) % counted.size
        cycles += max(2, int(counted[needed].sum()))
    return {"offset": 256 * best, "peak": peak, "second": second, "passed": bool(passed),
            "cycles": cycles}


def window_decision(sums, count, cfg):
    """Slip step (0 for none) and whether the window is bad, from the sums S-2..S+2 keyed by
    shift and the count H of records in the marker."""
    def clear(lead):
        return lead >= 4 and lead * lead >= 4 * count

    threshold = cfg["min_peak"] * cfg["window"]
    scale = cfg["accumulate"]
    best_plus = max(sums[1], sums[2])
    best_minus = max(sums[-1], sums[-2])
    if clear(best_plus - max(sums[0], best_minus)) and \
            (best_plus - sums[0]) * scale >= threshold:
        return (2 if clear(sums[2] - sums[1]) else 1), False
    if clear(best_minus - max(sums[0], best_plus)) and \
            (best_minus - sums[0]) * scale >= threshold:
        return (-2 if clear(sums[-2] - sums[-1]) else -1), False
    return 0, sums[0] * scale < threshold


class Walk:
    """Frame sync over one expected stream. Stops at the first offset it arms that the stream
    was not built with, so the caller rebuilds with it."""

    def __init__(self, items, epochs, counts, cfg, planned):
        self.items = items
        self.epochs = epochs
        self.counts = counts
        self.cfg = cfg
        self.planned = planned
        self.arms = []
        self.scans = []
        self.changes = []
        self.slips = 0
        self.losses = 0
        self.windows = []
        self.complete = False
        self.offset = 0

    def slot_at(self, cycle):
        time = int(self.counts.count([cycle])[0]) * datapath.FINE
        return int(self.epochs.map(np.array([time]))[0][0])

    def eligible(self, item):
        word = item["words"][0]
        return item["kind"] == "det" and (word >> 59) & 1 and not (word >> 56) & 1

    def mapped(self, item):
        return int(self.epochs.map(np.array([item["time"]]))[0][0]) % self.cfg["length"]

    def change(self, lo, hi, register, value):
        self.changes.append({"lo": int(lo), "hi": int(hi), "register": register,
                             "value": int(value)})

    def arm(self, kind, slot, offset, lo, hi):
        arm = {"kind": kind, "slot": int(slot), "offset": int(offset), "lo": int(lo),
               "hi": int(hi)}
        index = len(self.arms)
        self.arms.append(arm)
        if index >= len(self.planned) or self.planned[index]["slot"] != arm["slot"] or \
                self.planned[index]["offset"] != arm["offset"]:
            raise Rebuild()
        return arm

    def realign_after(self, position, offset):
        for index in range(position + 1, len(self.items)):
            item = self.items[index]
            if item["kind"] == "frame" and not item["optional"]:
                if (item["words"][0] >> 58) & 1:
                    return index
        return None

    def run(self):
        try:
            self.walk()
            self.complete = True
        except Rebuild:
            pass

    def walk(self):
        cfg = self.cfg
        lo, hi = cfg["enable"]
        clear_hi = hi + CLEAR_CYCLES + DECISION_SLACK
        for item in self.items:
            if item["kind"] == "frame" and item["cycle"] <= clear_hi and \
                    item["cycle"] + runs.LATENCY >= lo:
                raise datapath.CaseError("frame start at cycle %d may meet the clear after "
                                         "ENABLE at %d..%d" % (item["cycle"], lo, hi))
        start = 0
        while start < len(self.items) and self.items[start]["cycle"] < lo - runs.LATENCY:
            start += 1
        self.acquire(start, lo, hi, "lock")

    def acquire(self, position, lo, hi, kind):
        """Clear from a trigger at cycles lo..hi, then accumulate and scan until a pass."""
        cfg = self.cfg
        clear_hi = hi + CLEAR_CYCLES + DECISION_SLACK
        self.change(lo, hi, "busy", 1)
        self.change(lo + CLEAR_CYCLES, clear_hi, "busy", 0)
        index = position
        while index < len(self.items) and self.items[index]["cycle"] <= clear_hi:
            if self.eligible(self.items[index]):
                raise NeedQuiet(lo - runs.LATENCY, clear_hi + 16)
            if self.items[index]["kind"] == "frame" and not self.items[index]["optional"]:
                raise datapath.CaseError("frame start at cycle %d inside the clear" %
                                         self.items[index]["cycle"])
            index += 1
        hist = np.zeros(cfg["length"], dtype=np.int64)
        frames = 0
        since_clear = 0
        counting = True
        while index < len(self.items):
            item = self.items[index]
            if item["kind"] == "frame":
                if item["optional"]:
                    return
                frames += 1
                since_clear += 1
                if frames >= cfg["accumulate"]:
                    result = scan(np.minimum(hist, 0xFFFF), cfg)
                    cycle = item["cycle"]
                    done_lo = cycle + result["cycles"]
                    done_hi = cycle + runs.LATENCY + result["cycles"] + SCAN_FINISH + \
                        DECISION_SLACK
                    result.update({"frame": int(item["words"][0] & ((1 << 48) - 1)),
                                   "cycle": cycle, "records": int(hist.sum()), "kind": kind})
                    self.scans.append(result)
                    self.change(cycle, cycle + runs.LATENCY + DECISION_SLACK, "busy", 1)
                    self.change(done_lo, done_hi, "busy", 0)
                    self.change(done_lo, done_hi, "peak",
                                ((result["peak"] & 0xFFFF) << 16) | result["offset"])
                    if result["passed"]:
                        self.change(done_lo, done_hi, "locked", 1)
                        self.lock(index, result["offset"], done_lo, done_hi, kind)
                        return
                    if since_clear >= cfg["frames"]:
                        raise datapath.CaseError("frame sync misses; the model stops there")
                    for later in self.items[index + 1:]:
                        if later["cycle"] > done_hi:
                            break
                        if self.eligible(later):
                            raise datapath.CaseError("record at cycle %d may meet a scan" %
                                                     later["cycle"])
                    frames = 0
            elif counting and self.eligible(item):
                hist[self.mapped(item)] += 1
            index += 1

    def lock(self, position, offset, lo, hi, kind):
        # The slot map may still be up to a record latency behind the arm, but it has passed
        # the frame start that began the scan
        first = max(self.slot_at(lo - runs.LATENCY), self.items[position]["slot"] + 1)
        last = self.slot_at(hi + 4)
        length = self.cfg["length"]

        def boundaries(slot):
            return (slot + (self.offset - slot) % length, slot + (offset - slot) % length)

        if boundaries(first) != boundaries(last):
            raise datapath.CaseError("frame sync arms %d next to a frame boundary" % offset)
        self.arm(kind, last, offset, lo, hi)
        self.follow(position, offset)

    def follow(self, position, offset):
        realign = self.realign_after(position, offset)
        if realign is None:
            return
        item = self.items[realign]
        self.arms[-1]["realign_slot"] = int(item["slot"])
        self.offset = offset
        self.change(item["cycle"], item["cycle"] + runs.LATENCY + DECISION_SLACK, "offset",
                    offset)
        self.track(realign)

    def passed_before_arm(self, index, frame_item, step):
        """A forward slip's point lies one or two slots past the boundary. The stream has
        passed it when the frame start was placed by the watermark or by a record at or past
        it, so the first record of the new frame must not fall before it."""
        for item in self.items[index + 1:]:
            if item["kind"] != "det":
                continue
            slot = int(self.epochs.map(np.array([item["time"]]))[0][0])
            if slot - frame_item["slot"] < step:
                raise NeedQuiet(item["cycle"] - 1, item["cycle"] + 1)
            return

    def track(self, position):
        cfg = self.cfg
        weights = cfg["weights"]
        shifts = (-2, -1, 0, 1, 2)

        def weight(slot):
            return int(weights[slot]) if 0 <= slot < cfg["marker_len"] else 0

        sums = dict.fromkeys(shifts, 0)
        count = 0
        frames = 0
        bad_run = 0
        # Each window starts at the realignment frame start or at the one that closed the last
        first_frame = int(self.items[position]["words"][0] & ((1 << 48) - 1))
        for index in range(position + 1, len(self.items)):
            item = self.items[index]
            if item["kind"] == "det":
                if self.eligible(item):
                    slot = (item["words"][0] >> 28) & 0xFFFF
                    for shift in shifts:
                        sums[shift] += weight(slot - shift)
                    if slot < cfg["marker_len"]:
                        count += 1
                continue
            if item["optional"]:
                return
            frames += 1
            if frames < cfg["window"]:
                continue
            step, bad = window_decision(sums, count, cfg)
            cycle = item["cycle"]
            lo, hi = cycle, cycle + runs.LATENCY + DECISION_SLACK
            frame = int(item["words"][0] & ((1 << 48) - 1))
            window = {"frame": frame, "cycle": cycle, "count": count,
                      "sums": [sums[shift] for shift in shifts]}
            self.windows.append(dict(window, slot=int(item["slot"]), step=step, bad=bad,
                                     offset=self.offset, first=first_frame))
            first_frame = frame
            if step:
                self.slips += 1
                self.change(lo, hi, "slips", self.slips)
                self.scans.append(dict(window, kind="slip%+d" % step))
                # The arm counts from the stream's position, which is past a forward slip's
                # point, so the frame in progress runs on to the same point one frame later.
                # A backward slip's point lies just before the next boundary.
                offset = (self.offset + step) % cfg["length"]
                if step > 0:
                    self.passed_before_arm(index, item, step)
                self.arm("slip%+d" % step, item["slot"] + max(step, 0) + 1, offset, lo, hi)
                self.follow(index, offset)
                return
            if bad:
                bad_run += 1
                if bad_run == cfg["bad"]:
                    self.losses += 1
                    self.change(lo, hi, "locked", 0)
                    self.scans.append(dict(window, kind="lost"))
                    self.acquire(index + 1, lo, hi, "relock")
                    return
            else:
                bad_run = 0
            sums = dict.fromkeys(shifts, 0)
            count = 0
            frames = 0


def transmitter_offsets(schedule, length, slots):
    """Offset of the transmitter's frame that holds each absolute slot."""
    slots = np.asarray(slots, dtype=np.int64)
    offsets = np.full(slots.size, schedule[0][1], dtype=np.int64)
    for frame, offset in schedule[1:]:
        offsets[slots >= frame * length + offset] = offset
    return offsets


def step_report(schedule, last_frame, walk, cfg):
    """Every move of the marker by one or two slots within the run, with the window ends from
    the move to the slip that arms the transmitter's offset. Window 0 is the one in which the
    marker moves."""
    length = cfg["length"]
    bounded = (cfg["window"] == field("FS_TRACK", RESET_VALUES["FS_TRACK"], "WINDOW") and
               cfg["bad"] == field("FS_TRACK", RESET_VALUES["FS_TRACK"], "BAD"))
    reports = []
    for number in range(1, len(schedule)):
        frame, offset = schedule[number]
        error = (offset - schedule[number - 1][1] + length // 2) % length - length // 2
        if abs(error) not in STEP_BOUNDS or frame > last_frame:
            continue
        moved = frame * length + offset
        following = None
        if number + 1 < len(schedule):
            following = schedule[number + 1][0] * length + schedule[number + 1][1]
        ends = [w for w in walk.windows
                if w["slot"] > moved and (following is None or w["slot"] <= following)]
        report = {"error": error, "frame": frame, "slot": moved, "offset": offset % length,
                  "bound": STEP_BOUNDS[abs(error)] if bounded else None, "windows": None,
                  "slips": []}
        for position, window in enumerate(ends):
            if window["step"]:
                report["slips"].append(window["step"])
                if (window["offset"] + window["step"] - offset) % length == 0:
                    report["windows"] = position
                    report["frame_end"] = window["frame"]
                    break
        reports.append(report)
    return reports


def alignment(schedule, walk, items, cfg):
    """Records from each realignment onto the transmitter's offset up to the next move of the
    marker, and how many of them carry the transmitter's slot in frame."""
    length = cfg["length"]
    moves = [frame * length + offset for frame, offset in schedule[1:]]
    spans = []
    for arm in walk.arms:
        start = arm.get("realign_slot")
        if start is None:
            continue
        if (transmitter_offsets(schedule, length, [start])[0] - arm["offset"]) % length:
            continue
        stop = min([m for m in moves if m > start], default=None)
        spans.append({"kind": arm["kind"], "offset": arm["offset"], "first": start,
                      "last": stop, "records": 0, "aligned": 0})
    records = [item for item in items if item["kind"] == "det"]
    if not records or not spans:
        return spans
    slots = walk.epochs.map(np.array([item["time"] for item in records]))[0]
    truth = (slots - transmitter_offsets(schedule, length, slots)) % length
    seen = np.array([(item["words"][0] >> 28) & 0xFFFF for item in records], dtype=np.int64)
    for span in spans:
        inside = slots >= span["first"]
        if span["last"] is not None:
            inside &= slots < span["last"]
        span["records"] = int(inside.sum())
        span["aligned"] = int((inside & (seen == truth)).sum())
    return spans


def value_at(changes, register, initial, lo, hi):
    value = initial
    for change in changes:
        if change["register"] != register:
            continue
        if change["hi"] < lo:
            value = change["value"]
        elif change["lo"] <= hi:
            raise datapath.CaseError("%s changes at cycles %d..%d, during a read at %d..%d" %
                                     (register, change["lo"], change["hi"], lo, hi))
    return value


def marker_photons(case, delays, cfg_length, marker, quiet):
    """Photons of the transmitter at the centres of its marker slots."""
    spec = case["frame_sync"]
    pilot = case["pilot"]
    if pilot.get("jitter_ps", 0.0) or pilot.get("offset_ppm", 0.0):
        raise datapath.CaseError("marker photons are placed on an ideal pilot grid")
    rng = np.random.default_rng(int(case["seed"]) + 7)
    first_pilot = pilot["start_cycle"] * TICKS_PER_CYCLE + pilot.get("phase_ps", 0.0) * \
        TICKS_PER_PS
    slot_ticks = SLOT_PS * TICKS_PER_PS
    ones = [j for j, bit in enumerate(marker) if bit]
    schedule = sorted(spec["offsets"])
    hits = []
    for frame in range(spec["first_frame"], spec["last_frame"] + 1):
        offset = [o for f, o in schedule if f <= frame][-1]
        for j in ones:
            if rng.random() >= spec["probability"]:
                continue
            slot = frame * cfg_length + offset + j
            ticks = int(round(first_pilot + (slot + 0.5) * slot_ticks))
            input_id = int(rng.choice(spec["inputs"]))
            entry = runs.placed_hit(delays, input_id, ticks)
            if any(first - 16 <= entry[0] <= last + 16 for first, last in quiet):
                continue
            hits.append(entry)
    return hits


def expand_script(case, marker):
    steps = []
    for step in case["script"]:
        if step[0] == "marker":
            for word in range(32):
                value = sum(marker[32 * word + b] << b for b in range(32)
                            if 32 * word + b < len(marker))
                steps.append(["wr", "MARKER%d" % word, value])
        else:
            steps.append(step)
    return steps


def generate(case, case_path, out_dir):
    spec = case["frame_sync"]
    marker = marker_bits(spec["marker_seed"], spec["marker_len"])
    for position in range(spec.get("marker_clear_below", 0)):
        marker[position] = 0
    case = dict(case)
    case["script"] = expand_script(case, marker)
    delays = runs.delays_of(case)
    script = runs.timed_script(case, delays)
    quiet = [tuple(window) for window in case.get("quiet", [])]
    base_extra = list(case.get("extra_hits", []))

    for attempt in range(QUIET_ATTEMPTS):
        case["quiet"] = [list(window) for window in quiet]
        segment = datapath.Segment(script)
        cfg = settings(segment, marker + [0] * 1024)
        case["extra_hits"] = base_extra + marker_photons(case, delays, cfg["length"], marker,
                                                         quiet)
        capture = Capture()
        outcome = {}

        def build(build_case, build_delays, hits, build_script):
            capture.planned = []
            restarts = [e for e in build_script.events if e.kind == "write" and
                        e.name == "SERVO_CTRL" and (e.value >> 1) & 1]
            if restarts:
                capture.restart = restart_plan(restarts, build_script, build_delays, hits, cfg)
            # The core does not take RESTART, so it never sees the write
            events = build_script.events
            build_script.events = [e for e in events if e not in restarts]
            try:
                return settle(build_case, build_delays, hits, build_script)
            finally:
                build_script.events = events

        def settle(build_case, build_delays, hits, build_script):
            for _ in range(12):
                expected = datapath.build(build_case, build_delays, hits, build_script)
                restart = capture.restart
                if restart is not None:
                    times = [item["time"] for item in expected.items
                             if item["kind"] == "det" and item["time"] < restart["time"]]
                    last = int(capture.epochs.map(np.array([max(times)]))[0][0])
                    if restart.get("last_record") != last:
                        restart["last_record"] = last
                        continue
                walk = Walk(expected.items, capture.epochs, expected.counts, cfg,
                            capture.planned)
                walk.run()
                if walk.complete and len(walk.arms) == len(capture.planned):
                    outcome["walk"] = walk
                    outcome["expected"] = expected
                    # The decoy counters take frame sync's verdicts
                    expected.fsync_walk = walk
                    expected.fsync_cfg = cfg
                    return expected
                capture.planned = walk.arms
            raise datapath.CaseError("frame-sync offsets do not settle")

        capture.install()
        try:
            runs.run_core(case, case_path, out_dir, build=build)
        except NeedQuiet as need:
            quiet.append(need.window)
            print("adding quiet cycles %d..%d for a histogram clear" % need.window)
            continue
        finally:
            capture.remove()
        break
    else:
        raise datapath.CaseError("quiet windows do not settle")

    walk = outcome["walk"]
    reads = []
    for read in script.reads:
        label = read["label"]
        lo, hi = read["lo"], read["hi"]
        if label.startswith("fs_stat"):
            locked = value_at(walk.changes, "locked", 0, lo, hi)
            busy = value_at(walk.changes, "busy", 0, lo, hi)
            reads.append((label, locked | busy << 1, 0x3))
        elif label.startswith("fs_peak"):
            reads.append((label, value_at(walk.changes, "peak", 0, lo, hi), 0xFFFFFFFF))
        elif label.startswith("frame_offset"):
            reads.append((label, value_at(walk.changes, "offset", 0, lo, hi), 0xFFFF))
        elif label.startswith("stats_slips"):
            reads.append((label, walk.slips, 0xFFFFFFFF))
        elif label.startswith("fs_hist_drop"):
            # Light traffic, so frame sync applies every update
            reads.append((label, 0, 0xFFFFFFFF))
        elif label.startswith("stats_lock_loss"):
            reads.append((label, 0, 0xFFFFFFFF))
        elif label.startswith("irq_cause"):
            bits = 1 << IRQ_FRAME_LOCK | (1 << IRQ_SLIP if walk.slips else 0)
            reads.append((label, bits, 1 << IRQ_FRAME_LOCK | 1 << IRQ_FRAME_MISS | 1 << IRQ_SLIP))
        else:
            raise datapath.CaseError("no model value for the read %s" % label)

    schedule = sorted([int(f), int(o)] for f, o in spec["offsets"])
    steps = step_report(schedule, int(spec["last_frame"]), walk, cfg)
    spans = [] if capture.restart is not None else \
        alignment(schedule, walk, outcome["expected"].items, cfg)
    summary = {"scans": walk.scans, "arms": walk.arms, "reads": reads, "slips": walk.slips,
               "losses": walk.losses, "quiet": quiet, "steps": steps, "spans": spans,
               "windows": walk.windows, "restart": capture.restart is not None}
    runs.write_json(out_dir, "frames_expected.json", summary)
    runs.append_meta(out_dir, [("extension", "frames")])
    for entry in walk.scans:
        print("  model: %s" % entry)
    for arm in walk.arms:
        print("  model arm: %s" % arm)
    for label, value, mask in reads:
        print("  model read %s = %08x" % (label, value))
    for step in steps:
        print("  model step: %s" % step)
    for span in spans:
        print("  model aligned span: %s" % span)
    return 0


def check(out_dir):
    print("stream against the model:")
    passed = check_stream(out_dir)
    summary = runs.read_json(out_dir, "frames_expected.json")
    print("frame sync as the model follows it:")
    for entry in summary["scans"]:
        if entry["kind"] in ("lock", "relock"):
            print("  %s scan at frame %d: %d records, peak %d at offset %d, second %d, %s, "
                  "%d to %d cycles" % (entry["kind"], entry["frame"], entry["records"],
                                       entry["peak"], entry["offset"], entry["second"],
                                       "pass" if entry["passed"] else "fail", entry["cycles"],
                                       entry["cycles"] + SCAN_FINISH))
        else:
            event = "lock lost" if entry["kind"] == "lost" else entry["kind"]
            print("  %s at frame %d (sums -2..+2 %s, H %d)" % (
                event, entry["frame"], " ".join(str(s) for s in entry["sums"]),
                entry["count"]))
    words = runs.seen_words(out_dir)
    realigns = [(w & ((1 << 48) - 1)) for i, w in enumerate(words)
                if w >> 60 == 0xF and not (w >> 59) & 1 and (w >> 58) & 1]
    print("realign frame starts seen at frames %s" % " ".join(str(f) for f in realigns))
    marked = sum(1 for w in words if w >> 60 <= 7 and (w >> 58) & 1)
    print("records with the in-marker flag seen: %d" % marked)
    print("register reads:")
    failures = runs.check_reads([tuple(r) for r in summary["reads"]],
                                runs.logged_registers(out_dir))
    for failure in failures:
        print("FAIL: " + failure)
    if len(realigns) != len(summary["arms"]):
        print("FAIL: %d realign frame starts, the model arms %d offsets" %
              (len(realigns), len(summary["arms"])))
        failures.append("realigns")
    print("tracking: %d windows judged" % len(summary["windows"]))
    for window in summary["windows"]:
        print("  window to frame %d under offset %d: sums -2..+2 %s, H %d, %s" % (
            window["frame"], window["offset"], " ".join(str(s) for s in window["sums"]),
            window["count"], "slip %+d" % window["step"] if window["step"] else
            "bad" if window["bad"] else "good"))
    for step in summary["steps"]:
        text = "  marker %+d slots at transmitter frame %d (slot %d)" % (
            step["error"], step["frame"], step["slot"])
        if step["windows"] is None:
            text += ": not corrected, slips %s" % (step["slips"] or "none")
        else:
            text += ": corrected by slips %s at frame %d, %d whole windows after the move" % (
                " ".join("%+d" % s for s in step["slips"]), step["frame_end"], step["windows"])
        if step["bound"] is not None:
            text += " (bound %d)" % step["bound"]
        print(text)
        if step["bound"] is not None and (step["windows"] is None or
                                          step["windows"] > step["bound"]):
            print("FAIL: the marker step at transmitter frame %d is not corrected within %d "
                  "windows" % (step["frame"], step["bound"]))
            failures.append("step")
    if summary["restart"]:
        print("slots against the transmitter's frames: not checked, the epochs restart")
    for span in summary["spans"]:
        print("  after the %s realignment to %d: %d of %d records on the transmitter's slot "
              "in frame" % (span["kind"], span["offset"], span["aligned"], span["records"]))
        if not span["records"] or span["aligned"] != span["records"]:
            print("FAIL: records after the %s realignment to %d are off the transmitter's "
                  "frames" % (span["kind"], span["offset"]))
            failures.append("alignment")
    ok = passed and not failures
    print("FRAME SYNC CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok


if __name__ == "__main__":
    raise SystemExit("run through abq_model.py")
