"""Record path from hits to ring words."""

import numpy as np

from registers import RESET_VALUES, field
from script import linear_table
from stimulus import (NUM_DATA_INPUTS, NUM_INPUTS, PILOT_INPUT, TAPS, TICKS_PER_CYCLE, TICKS_PER_U,
                       code_of)

FINE = 4096
TIME_MASK = (1 << 60) - 1
DT_LIMIT = 1 << 18
PERIOD_NOMINAL = 0x9D495183
SERVO_OPEN_LOOP = 1

# Cycles from a hit's port cycle to its record at the slot map output, and the slack around
# register changes that reach the front ends
LATENCY_MIN = 0
LATENCY_MAX = 300
FRONT_END_SLACK = 32
# The linear fill after reset takes about 200 cycles; no hit may fall in the uncertain part
FILL_MIN = 150
FILL_MAX = 450
# Time-base count in testbench cycle 0, the first cycle after the first edge with rst_n high
COUNT_AT_CYCLE_ZERO = 1
# Cycles the slot map's place in the stream may trail the count while the merge holds no
# backlog (the watermark lags by 9)
STREAM_LAG_LIGHT = 64


class CaseError(Exception):
    """The case asks for something the model cannot predict exactly."""


class Timeline:
    """Value of one register field over testbench cycles. Each change lands somewhere in its
    window of cycles, so a question about a cycle inside a window has no single answer."""

    def __init__(self, name, initial, changes):
        self.name = name
        lows, highs, values = [], [], [initial]
        current = initial
        for low, high, value in changes:
            if value == current:
                continue
            lows.append(low)
            highs.append(high)
            values.append(value)
            current = value
        self.lo = np.array(lows, dtype=np.int64)
        self.hi = np.array(highs, dtype=np.int64)
        self.values = np.array(values, dtype=np.int64)

    def over(self, first, last):
        """Values over the windows [first, last] and a mask of the uncertain ones."""
        first = np.atleast_1d(np.asarray(first, dtype=np.int64))
        last = np.atleast_1d(np.asarray(last, dtype=np.int64))
        done = np.searchsorted(self.hi, first, side="left")
        started = np.searchsorted(self.lo, last, side="right")
        return self.values[done], started > done

    def at(self, cycles):
        return self.over(cycles, cycles)

    def value(self, first, last=None, what=""):
        values, uncertain = self.over(first, first if last is None else last)
        if uncertain[0]:
            raise CaseError("%s changes within cycles %d..%d%s" %
                            (self.name, first, first if last is None else last, what))
        return int(values[0])

    def changes(self):
        return [(int(self.lo[i]), int(self.hi[i]), int(self.values[i]), int(self.values[i + 1]))
                for i in range(self.lo.size)]


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def code_density_table(histogram, hits_log2):
    """Table of a code-density run from its histogram of H = 2^hits_log2 hits."""
    histogram = np.asarray(histogram, dtype=np.int64)
    prefix = np.cumsum(histogram) - histogram
    return np.minimum(FINE, ((2 * prefix + histogram) * 2048) >> hits_log2)


def ideal_table(delays):
    """Bin centres of one delay line measured back from the capture edge, in fine units."""
    period = TICKS_PER_CYCLE
    first = int(delays[0])
    table = []
    for address in range(TAPS):
        low = int(delays[address])
        high = int(delays[address + 1]) if address + 1 < TAPS else first + period
        high = min(high, first + period)
        if low >= first + period:
            table.append(FINE)
            continue
        centre = ((low + high) // 2 - first) // TICKS_PER_U
        table.append(max(0, min(FINE, centre)))
    return table


class Segment:
    """The part of the run after the last reset, with its register timelines."""

    def __init__(self, script):
        events = script.events
        start_index = 0
        self.start = 0
        self.uncertainty = 0
        self.resets = 0
        for index, event in enumerate(events):
            if event.kind == "reset":
                start_index = index + 1
                self.start = event.lo + event.cycles
                self.uncertainty = event.hi - event.lo
                self.resets += 1
        self.events = events[start_index:]
        self.writes = [e for e in self.events if e.kind == "write" and not e.error]
        self.end = script.end_cycle

    def register(self, name):
        return [(e.lo, e.hi, e.value) for e in self.writes if e.name == name]

    def timeline(self, name, extract=lambda word: word, label=None):
        initial = extract(RESET_VALUES.get(name, 0))
        changes = [(lo, hi, extract(value)) for lo, hi, value in self.register(name)]
        return Timeline(label or name, initial, changes)

    def commands(self, name, bit):
        return [(e.lo, e.hi) for e in self.writes if e.name == name and (e.value >> bit) & 1]

    def value_before(self, event, name):
        """Register value when a write lands: the accesses run one after another, so every
        earlier write in the script has taken effect."""
        value = RESET_VALUES.get(name, 0)
        for other in self.writes:
            if other is event:
                break
            if other.name == name:
                value = other.value
        return value


class CountMap:
    """Time-base count in each testbench cycle: pieces of count0 + (cycle - cycle0)."""

    def __init__(self, segment):
        if segment.resets:
            self.pieces = [(segment.start, 0)]
            self.exact = segment.uncertainty == 0
        else:
            self.pieces = [(0, COUNT_AT_CYCLE_ZERO)]
            self.exact = True
        self.loads = []
        for event in segment.writes:
            if event.name != "TB_CTRL" or not event.value & 1:
                continue
            running = segment.value_before(event, "RUN") & 1
            enabled = segment.value_before(event, "CH_EN") & 0x3FF
            if running or enabled:
                continue
            value = ((segment.value_before(event, "PRELOAD_HI") & 0xFFFF) << 32 |
                     segment.value_before(event, "PRELOAD_LO"))
            self.pieces.append((event.lo + 1, value))
            self.loads.append((event.lo, event.hi))
            self.exact = False

    def count(self, cycles):
        cycles = np.asarray(cycles, dtype=np.int64)
        starts = np.array([p[0] for p in self.pieces], dtype=np.int64)
        bases = np.array([p[1] for p in self.pieces], dtype=np.int64)
        index = np.maximum(np.searchsorted(starts, cycles, side="right") - 1, 0)
        return bases[index] + (cycles - starts[index])

    def cycle_of_count(self, counts):
        """Cycle in which the last piece reaches a count (unwrapped)."""
        cycle0, count0 = self.pieces[-1]
        return cycle0 + (np.asarray(counts, dtype=np.int64) - count0)


class Numbering:
    """Frame numbering over the absolute slot A (256 per epoch from epoch 0, A = -1 before it).
    A regime holds from its start A0 with offset d, frame number frame0 at A0, and the A
    where the mapped slot m = (A - zero) mod LEN is 0."""

    def __init__(self, length, offset):
        self.length = length
        self.regimes = [{"start": -1, "offset": offset, "frame0": 0, "hold": None,
                         "realign": False, "length": length, "zero": 0}]

    def _regime_frame(self, regime, slots):
        length = regime["length"]
        phase = regime["zero"] + regime["offset"]
        floor_start = (regime["start"] - phase) // length
        return regime["frame0"] + (slots - phase) // length - floor_start

    def next_boundary(self, slot, offset):
        return slot + ((offset + self.regimes[-1]["zero"] - slot) % self.length)

    def commit_length(self, slot, length):
        """LEN committed by the frame start at absolute slot A0 = slot, a boundary of the
        numbering in effect. A whole frame of the new LEN starts there: A0 keeps m = d, with
        d = 0 when the offset in effect is not below the new LEN, and m counts on modulo the
        new LEN, so the records from A0 on get s = (A - A0) mod LEN."""
        regime = self.regimes[-1]
        if regime["hold"] is not None or \
                (slot - regime["zero"] - regime["offset"]) % regime["length"]:
            raise CaseError("LEN committed at slot %d, which is not a frame start" % slot)
        offset = regime["offset"] if regime["offset"] < length else 0
        frame = int(self._regime_frame(regime, np.array([slot]))[0])
        self.regimes.append({"start": slot, "offset": offset, "frame0": frame, "hold": None,
                             "realign": False, "opens": True, "length": length,
                             "zero": slot - offset})
        self.length = length

    def take_length_stopped(self, position, length):
        """LEN taken while RUN = 0 with the slot map at absolute slot `position`. The numbering
        in effect runs on to its next boundary B, where a whole frame of the new LEN starts as
        at commit_length. Before B a detection n slots short of it stays in the old frame with
        s = LEN - n, or 0 when n is larger than LEN, and keeps the m of the numbering in
        effect, with the z and the LEN that the last frame start took."""
        regime = self.regimes[-1]
        if regime["hold"] is not None:
            raise CaseError("LEN taken at RUN = 0 while an offset is armed")
        if regime.get("opens") and regime["start"] > position:
            raise CaseError("a second LEN taken at RUN = 0 before the boundary of the first")
        boundary = self.next_boundary(position + 1, regime["offset"])
        frame = int(self._regime_frame(regime, np.array([boundary - 1]))[0])
        offset = regime["offset"] if regime["offset"] < length else 0
        self.regimes.append({"start": position + 1, "offset": offset, "frame0": frame,
                             "hold": None, "realign": False, "length": length,
                             "zero": boundary - offset, "lead": boundary,
                             "map_length": regime["length"], "map_zero": regime["zero"]})
        self.regimes.append({"start": boundary, "offset": offset, "frame0": frame + 1,
                             "hold": None, "realign": False, "opens": True, "length": length,
                             "zero": boundary - offset})
        self.length = length

    def _regime_index(self, slots):
        starts = np.array([r["start"] for r in self.regimes[1:]], dtype=np.int64)
        return np.searchsorted(starts, np.asarray(slots, dtype=np.int64), side="right")

    def mapped(self, slots):
        """Mapped slot m of each absolute slot."""
        index = self._regime_index(slots)
        lengths = np.array([r.get("map_length", r["length"]) for r in self.regimes],
                           dtype=np.int64)[index]
        zeros = np.array([r.get("map_zero", r["zero"]) for r in self.regimes],
                         dtype=np.int64)[index]
        return (np.asarray(slots, dtype=np.int64) - zeros) % lengths

    def arm(self, slot, offset):
        regime = self.regimes[-1]
        old = self.next_boundary(slot, regime["offset"])
        new = self.next_boundary(slot, offset)
        if old < new:
            regime["hold"] = old
            held = self._regime_frame(regime, np.array([old - 1]))[0]
        else:
            held = self._regime_frame(regime, np.array([new - 1]))[0]
        self.regimes.append({"start": new, "offset": offset, "frame0": int(held) + 1,
                             "hold": None, "realign": True, "length": self.length,
                             "zero": regime["zero"]})

    def frame_and_slot(self, slots):
        slots = np.asarray(slots, dtype=np.int64)
        frames = np.zeros(slots.size, dtype=np.int64)
        in_frame = np.zeros(slots.size, dtype=np.int64)
        starts = [r["start"] for r in self.regimes] + [None]
        for index, regime in enumerate(self.regimes):
            upper = starts[index + 1]
            mask = slots >= regime["start"]
            if upper is not None:
                mask &= slots < upper
            part = slots[mask]
            if regime.get("lead") is not None:
                frames[mask] = regime["frame0"]
                in_frame[mask] = np.maximum(regime["length"] - (regime["lead"] - part), 0)
                continue
            frame = self._regime_frame(regime, part)
            position = (part - regime["zero"] - regime["offset"]) % regime["length"]
            if regime["hold"] is not None:
                held = part >= regime["hold"]
                last = self._regime_frame(regime, np.array([regime["hold"] - 1]))[0]
                frame = np.where(held, last, frame)
                position = np.where(held, regime["length"] - 1, position)
            frames[mask] = frame
            in_frame[mask] = position
        return frames, in_frame

    def boundaries(self, last_slot):
        """(A, frame number, realign) of every frame start from A = 0 up to last_slot."""
        result = []
        starts = [r["start"] for r in self.regimes] + [None]
        for index, regime in enumerate(self.regimes):
            if regime.get("lead") is not None:
                continue
            upper = starts[index + 1]
            if regime["hold"] is not None:
                upper = regime["hold"] if upper is None else min(upper, regime["hold"])
            limit = last_slot + 1 if upper is None else min(upper, last_slot + 1)
            length = regime["length"]
            if regime["realign"] or regime.get("opens"):
                first = regime["start"]
            else:
                start = max(regime["start"] + 1, 0)
                first = start + ((regime["zero"] + regime["offset"] - start) % length)
            slot = first
            while slot < limit:
                frame = int(self._regime_frame(regime, np.array([slot]))[0])
                result.append((slot, frame, regime["realign"] and slot == regime["start"]))
                slot += length
        return result


class Epochs:
    """Open-loop epochs from the first pilot event."""

    def __init__(self, first_time, period):
        self.first = int(first_time)
        self.period = int(period)
        self.recip = (1 << 63) // self.period

    def epoch(self, k):
        """Integer part of epoch k, unwrapped."""
        return self.first + ((np.asarray(k, dtype=np.int64) * (256 * self.period)) >> 22)

    def slot_time(self, slots):
        slots = np.asarray(slots, dtype=np.int64)
        return self.first + (((slots >> 8) * 256 + (slots & 255)) * self.period >> 22)

    def map(self, times):
        """Absolute slot A, phase and coverage of each time (unwrapped)."""
        times = np.asarray(times, dtype=np.int64)
        slots = np.full(times.size, -1, dtype=np.int64)
        phases = np.zeros(times.size, dtype=np.int64)
        covered = np.zeros(times.size, dtype=bool)
        after = times >= self.first
        if not np.any(after):
            return slots, phases, covered
        since = times[after] - self.first
        if since.max() >= (1 << 40):
            raise CaseError("run too long for the model's epoch arithmetic")
        k = (since << 22) // (256 * self.period)
        while True:
            late = self.epoch(k + 1) <= times[after]
            early = self.epoch(k) > times[after]
            if not late.any() and not early.any():
                break
            k = k + late.astype(np.int64) - early.astype(np.int64)
        dt = times[after] - self.epoch(k)
        fits = dt < DT_LIMIT
        product = np.where(fits, dt, 0) * self.recip
        slot = product >> 41
        phase = (product >> 29) & 0xFFF
        slots[after] = np.where(fits, 256 * k + slot, 256 * k - 1)
        phases[after] = np.where(fits, phase, 0)
        covered[after] = fits
        return slots, phases, covered

    def dco_word(self, shift):
        return saturate((self.period - PERIOD_NOMINAL) >> shift, 24)


def in_gate(phase, start, end):
    """GATE_CFG's window: all of the slot when start equals end, else
    [start, end), wrapping past the slot's end when end is below start."""
    if start == end:
        return True
    if start < end:
        return start <= phase < end
    return phase >= start or phase < end


def detection_word(input_id, flags, phase, slot, frame):
    return ((int(input_id) << 60) | (int(flags) << 56) | (int(phase) << 44) | (int(slot) << 28) |
            (int(frame) & 0xFFFFFFF))


def frame_words(frame, realign, unlocked, state, dco_word, phase_error):
    first = ((0xF << 60) | (int(realign) << 58) | (int(unlocked) << 56) |
             (int(frame) & ((1 << 48) - 1)))
    second = ((0xF << 60) | (1 << 59) | (int(state) << 56) | ((int(dco_word) & 0xFFFFFF) << 32) |
              (int(phase_error) & 0xFFFFFFFF))
    return first, second


class Expected:
    """Model output: the ring word stream, optional frame starts and bookkeeping."""

    def __init__(self):
        self.items = []
        self.meta = {}

    def words(self):
        result = []
        for item in self.items:
            result.extend(item["words"])
        return result


def build(case, delays, hits, script):
    from closedloop import build_loop, calibration_run

    segment = Segment(script)
    run = segment.timeline("RUN", lambda w: w & 1)
    counts = CountMap(segment)
    expected = Expected()

    # Hits the front ends take
    in_segment = hits.cycle >= segment.start
    cycles = hits.cycle[in_segment]
    inputs = hits.input_id[in_segment]
    uncertain_fill = ((cycles >= segment.start + FILL_MIN) &
                      (cycles < segment.start + segment.uncertainty + FILL_MAX))
    if uncertain_fill.any():
        raise CaseError("hit at cycle %d falls while the tables may still be filling" %
                        cycles[uncertain_fill][0])
    ready = cycles >= segment.start + FILL_MIN

    # Tables: both banks linear after reset, then window writes and swaps
    tables = [[np.array(linear_table(), dtype=np.int64) for _ in range(2)]
              for _ in range(NUM_INPUTS)]
    active = 0
    versions = [[(None, None, tables[i][0].copy())] for i in range(NUM_INPUTS)]
    spreads = [np.zeros(TAPS, dtype=np.int64) for _ in range(NUM_INPUTS)]
    version_spreads = [[spreads[i].copy()] for i in range(NUM_INPUTS)]
    builds = []
    pointer = {"input": 0, "bank": 0, "addr": 0}
    for event in segment.events:
        if event.kind == "table_read":
            if pointer["input"] < NUM_INPUTS and pointer["addr"] <= 191:
                pointer["addr"] = 0 if pointer["addr"] == 191 else pointer["addr"] + 1
            continue
        if event.kind != "write":
            continue
        if event.name == "TBL_ADDR" and not event.error:
            pointer = {"input": field("TBL_ADDR", event.value, "INPUT"),
                       "bank": field("TBL_ADDR", event.value, "BANK"),
                       "addr": field("TBL_ADDR", event.value, "ADDR")}
        elif event.name == "TBL_DATA":
            refused = (pointer["input"] >= NUM_INPUTS or pointer["addr"] > 191 or
                       pointer["bank"] == active)
            if refused != event.error:
                raise CaseError("TBL_DATA write at input %d bank %d address %d is %s" %
                                (pointer["input"], pointer["bank"], pointer["addr"],
                                 "refused" if refused else "accepted"))
            if not refused:
                tables[pointer["input"]][pointer["bank"]][pointer["addr"]] = event.value & 0x1FFF
                pointer["addr"] = 0 if pointer["addr"] == 191 else pointer["addr"] + 1
        elif event.name == "CAL_CTRL" and not event.error and event.value & 1:
            cal_run = calibration_run(hits, delays, event, segment, segment.start + FILL_MIN)
            for index, result in cal_run["inputs"].items():
                if result is None:
                    continue
                tables[index][1 - active] = result["table"]
                spreads[index] = result["spread"]
                builds.append(result["built"])
            expected.meta.update(cal_run["meta"])
        elif event.name == "CAL_CTRL" and not event.error and (event.value >> 1) & 1:
            if builds and max(builds) >= event.lo:
                raise CaseError("SWAP at cycle %d may meet a table build" % event.lo)
            active ^= 1
            for index in range(NUM_INPUTS):
                versions[index].append((event.lo, event.hi, tables[index][active].copy()))
                version_spreads[index].append(spreads[index].copy()
                                              if active else np.zeros(TAPS, dtype=np.int64))

    # Timestamps and the dead-time mask, one input at a time
    dead_time = segment.timeline("DEAD_TIME", lambda w: max(w & 0xFF, 2))
    accepted = []
    dead_time_drops = np.zeros(NUM_INPUTS, dtype=np.int64)
    for index in range(NUM_INPUTS):
        mine = np.nonzero(inputs == index)[0]
        if mine.size == 0:
            continue
        port = cycles[mine]
        enable = Timeline("CH_EN[%d]" % index, (RESET_VALUES["CH_EN"] >> index) & 1,
                          [(lo, hi + FRONT_END_SLACK, (v >> index) & 1)
                           for lo, hi, v in segment.register("CH_EN")])
        enabled, unsure = enable.at(port)
        if unsure.any():
            raise CaseError("input %d hit at cycle %d while CH_EN changes" %
                            (index, port[unsure][0]))
        taken = (enabled == 1) & ready[mine]
        # First accepted hit after each enable starts the dead time afresh
        rises = [lo for lo, hi, old, new in enable.changes() if new == 1]
        enable_epoch = np.searchsorted(np.array(rises, dtype=np.int64), port, side="right")

        selected = np.nonzero(in_segment)[0][mine][taken]
        port = port[taken]
        enable_epoch = enable_epoch[taken]
        if port.size and np.any(np.diff(port) < 2):
            raise CaseError("input %d has two hits within two cycles" % index)
        codes = code_of(delays[index], hits.elapsed[selected], hits.flip_a[selected],
                        hits.flip_b[selected])
        address = np.maximum(codes, 1) - 1

        version_index = np.zeros(port.size, dtype=np.int64)
        for number, (lo, hi, table) in enumerate(versions[index][1:], start=1):
            differs = not np.array_equal(table, versions[index][number - 1][2])
            inside = (port >= lo - FRONT_END_SLACK) & (port <= hi + FRONT_END_SLACK)
            if differs and inside.any():
                raise CaseError("input %d hit at cycle %d during a swap" % (index, port[inside][0]))
            version_index[port > hi] = number
        entries = np.zeros(port.size, dtype=np.int64)
        spread = np.zeros(port.size, dtype=np.int64)
        for number, (_, _, table) in enumerate(versions[index]):
            pick = version_index == number
            entries[pick] = table[address[pick]]
            spread[pick] = version_spreads[index][number][address[pick]]

        skew_line = segment.timeline("SKEW%d" % index, lambda w: sign_extend(w, 14))
        skew_line = Timeline(skew_line.name, int(skew_line.values[0]),
                             [(lo - FRONT_END_SLACK, hi + FRONT_END_SLACK, v)
                              for lo, hi, _, v in skew_line.changes()])
        skews, unsure = skew_line.at(port)
        if unsure.any():
            raise CaseError("input %d hit at cycle %d while its skew changes" %
                            (index, port[unsure][0]))
        coarse = counts.count(port)
        times = coarse * FINE - entries + skews

        limits, unsure = dead_time.over(port - FRONT_END_SLACK, port + FRONT_END_SLACK)
        if unsure.any():
            raise CaseError("input %d hit at cycle %d while DEAD_TIME changes" %
                            (index, port[unsure][0]))
        keep = np.zeros(port.size, dtype=bool)
        gaps = np.zeros(port.size, dtype=np.int64)
        last_time = None
        last_spread = 0
        last_epoch = -1
        for position in range(port.size):
            now = int(times[position])
            if last_time is None or enable_epoch[position] != last_epoch:
                keep[position] = True
                gaps[position] = 65535
            else:
                difference = (now - last_time) & TIME_MASK
                margin = int(spread[position]) + last_spread
                if margin and abs(difference - int(limits[position]) * FINE) <= margin:
                    raise CaseError("input %d hit at cycle %d is too close to the dead time "
                                    "for the model's table" % (index, port[position]))
                if difference >= int(limits[position]) * FINE:
                    keep[position] = True
                    gaps[position] = min(65535, difference >> 12)
            if keep[position]:
                last_time = now
                last_spread = int(spread[position])
                last_epoch = enable_epoch[position]
        dead_time_drops[index] = port.size - keep.sum()
        accepted.append((times[keep], np.full(keep.sum(), index, dtype=np.int64), gaps[keep],
                         port[keep], codes[keep], spread[keep], selected[keep]))

    if accepted:
        times, inputs_out, gaps, ports, codes, spread, source = [
            np.concatenate([a[k] for a in accepted]) for k in range(7)]
    else:
        times = inputs_out = gaps = ports = codes = spread = source = np.zeros(0, dtype=np.int64)

    # Merge order: time, then input, restarted by every load of the time base
    piece = np.searchsorted(np.array([lo for lo, _ in counts.loads], dtype=np.int64), ports,
                            side="right")
    order = np.lexsort((inputs_out, times, piece))
    times, inputs_out, gaps, ports, codes, spread, source = (
        times[order], inputs_out[order], gaps[order], ports[order], codes[order], spread[order],
        source[order])

    if case.get("closed_loop"):
        events = {"time": times, "input": inputs_out, "gap": gaps, "port": ports, "code": codes,
                  "spread": spread, "hit": source}
        return build_loop(case, delays, hits, segment, counts, events, dead_time_drops,
                          expected)

    # Epochs from the first pilot event. A RESTART is modelled only in open loop with RUN = 0
    # and every input disabled, where the events after it form a new epoch series.
    servo = segment.timeline("SERVO_CTRL")
    restart = None
    for event in segment.writes:
        if event.name == "SERVO_CTRL" and event.value & 0x3:
            if event.value & 1 or segment.value_before(event, "RUN") & 1 or \
                    segment.value_before(event, "CH_EN") & 0x3FF or restart is not None:
                raise CaseError("closed loop and RESTART are not modelled")
            restart = event
    series = np.zeros(ports.size, dtype=bool)
    if restart is not None:
        series = ports > restart.hi
        if np.any((ports >= restart.lo) & (ports <= restart.hi)):
            raise CaseError("event at the RESTART, which needs every input disabled")
    pilots = np.nonzero((inputs_out == PILOT_INPUT) & ~series)[0]
    epochs = None
    first_pilot_cycle = None
    if pilots.size:
        first_pilot_cycle = int(ports[pilots[0]])
        guard = first_pilot_cycle
        for name in ("SLOT_PERIOD", "SERVO_CTRL"):
            for low, high, old, new in segment.timeline(name).changes():
                if restart is not None and name == "SERVO_CTRL" and \
                        (low, high) == (restart.lo, restart.hi) and not (old ^ new) & ~0x2:
                    continue
                if high >= guard:
                    raise CaseError("%s changes after the pilot starts (cycle %d)" %
                                    (name, first_pilot_cycle))
        period = segment.timeline("SLOT_PERIOD").value(guard)
        if period == 0:
            raise CaseError("SLOT_PERIOD is 0")
        epochs = Epochs(times[pilots[0]], period)
        shift = field("SERVO_CTRL", servo.value(guard), "DCO_SHIFT")
        expected.meta["slot_period"] = "%08x" % period
        expected.meta["recip"] = "%08x" % epochs.recip
        expected.meta["dco_word"] = str(epochs.dco_word(shift))
        expected.meta["epoch_cycles"] = "%.4f" % (256 * period / float(1 << 22) / FINE)
    length_line = segment.timeline("FRAME_CFG", lambda w: 256 * ((w & 0xFF) + 1))
    length_writes = []
    stopped_writes = []
    for event in segment.writes:
        if event.name != "FRAME_CFG":
            continue
        if (event.value ^ segment.value_before(event, "FRAME_CFG")) & 0xFF:
            change = (event.lo, event.hi, 256 * ((event.value & 0xFF) + 1),
                      256 * ((segment.value_before(event, "FRAME_CFG") & 0xFF) + 1))
            if segment.value_before(event, "RUN") & 1:
                # Taken by the next frame start
                length_writes.append(change)
                continue
            if first_pilot_cycle is not None and event.hi >= first_pilot_cycle:
                # Taken at once, for the next boundary of the numbering in effect
                stopped_writes.append(change)
    if length_writes and stopped_writes:
        raise CaseError("LEN written both at RUN = 1 and at RUN = 0 is not modelled")
    changes = length_writes + stopped_writes
    length = changes[0][3] if changes else int(length_line.values[-1])
    for value in [length] + [write[2] for write in changes]:
        if value & (value - 1):
            raise CaseError("LEN %d is not a power of two; the model's frame arithmetic needs "
                            "one" % value)

    # Offsets: taken at once while RUN = 0 before epoch 0, armed otherwise
    offset = 0
    arms = []
    for event in segment.writes:
        if event.name != "OFFSET_ARM":
            continue
        value = event.value & 0xFFFF
        if value >= length:
            raise CaseError("OFFSET_ARM %d is not below LEN and would get PSLVERR" % value)
        if segment.value_before(event, "RUN") & 1 == 0:
            if first_pilot_cycle is not None and event.hi >= first_pilot_cycle:
                raise CaseError("OFFSET_ARM while RUN = 0 after epoch 0 is not modelled")
            offset = value
        else:
            arms.append((event.lo, event.hi, value))
    numbering = Numbering(length, offset)
    for low, high, value in arms:
        if epochs is None or high < first_pilot_cycle:
            raise CaseError("OFFSET_ARM with RUN = 1 before epoch 0 is not modelled")
        window = [epochs.map(np.array([int(counts.count(c)) * FINE]))[0][0]
                  for c in (low - LATENCY_MAX, high + 4)]
        results = []
        for slot in window:
            old = numbering.next_boundary(slot, numbering.regimes[-1]["offset"])
            new = numbering.next_boundary(slot, value)
            results.append((old, new))
        if results[0] != results[1]:
            raise CaseError("OFFSET_ARM at cycles %d..%d lands next to a frame boundary" %
                            (low, high))
        numbering.arm(int(window[1]), value)
    if (length_writes or stopped_writes) and arms:
        raise CaseError("offsets armed in a case that changes LEN after epoch 0 are not modelled")

    # LEN written at RUN = 0 after epoch 0. The slot map takes it at once at its place in the
    # stream, which trails the count by the watermark's lag, a few cycles at light traffic.
    # A case whose frames are too short for that bound gives a tighter one of its own.
    stream_lag = int(case.get("stream_lag_cycles", STREAM_LAG_LIGHT))
    for low, high, value, _ in stopped_writes:
        if epochs is None:
            raise CaseError("LEN written at RUN = 0 with no epoch yet is not modelled")
        window = [int(epochs.map(np.array([int(counts.count(c)) * FINE]))[0][0])
                  for c in (low - stream_lag, high + 4)]
        regime = numbering.regimes[-1]
        if numbering.next_boundary(window[0] + 1, regime["offset"]) != \
                numbering.next_boundary(window[1] + 1, regime["offset"]):
            raise CaseError("LEN written at RUN = 0 at cycles %d..%d next to a frame boundary" %
                            (low, high))
        numbering.take_length_stopped(window[1], value)

    # LEN written at RUN = 1, each taken by the first frame start whose commit comes surely
    # after the write
    for low, high, value, _ in length_writes:
        if epochs is None or high < first_pilot_cycle:
            raise CaseError("LEN written at RUN = 1 before epoch 0 is not modelled")
        slot = int(epochs.map(np.array([int(counts.count(low - LATENCY_MAX)) * FINE]))[0][0])
        for start, frame, realign in numbering.boundaries(slot + 4 * 65536):
            if start < slot:
                continue
            cycle = int(counts.cycle_of_count(-(-int(epochs.slot_time(np.array([start]))[0]) //
                                               FINE)))
            if cycle + LATENCY_MAX + 1 < low:
                continue
            if cycle + LATENCY_MIN <= high:
                raise CaseError("LEN written at cycles %d..%d next to the frame start at %d" %
                                (low, high, cycle))
            numbering.commit_length(start, value)
            break
        else:
            raise CaseError("no frame start takes the LEN written at cycle %d" % low)

    # Slot map
    detections = inputs_out < PILOT_INPUT
    slots = np.full(times.size, -1, dtype=np.int64)
    phases = np.zeros(times.size, dtype=np.int64)
    covered = np.zeros(times.size, dtype=bool)
    if epochs is not None:
        earlier = ~series
        slots[earlier], phases[earlier], covered[earlier] = epochs.map(times[earlier])
    frames, in_frame = numbering.frame_and_slot(slots)
    mapped = numbering.mapped(slots)
    if restart is not None:
        held, stop_slot, stop_piece, epochs_after, numbering_after = restart_series(
            restart, series, times, ports, inputs_out, detections, counts, epochs, numbering,
            arms, changes)
        later = np.nonzero(series)[0]
        slots[later], phases[later], covered[later] = epochs_after.map(times[later])
        frames_after, in_frame[later] = numbering_after.frame_and_slot(slots[later])
        frames[later] = frames_after + held
        mapped[later] = numbering_after.mapped(slots[later])

    det = np.nonzero(detections)[0]
    det_frames = frames[det]
    det_key = det_frames * 65536 + in_frame[det]
    # A LEN taken at RUN = 0 may put the next run's records below the last run's slots
    leads = [r["start"] for r in numbering.regimes if r.get("lead") is not None]
    piece = np.searchsorted(np.array(leads, dtype=np.int64), slots[det], side="right")
    if np.any((np.diff(det_key) < 0) & (np.diff(piece) == 0)):
        raise CaseError("model fault: (frame, slot) decreases")

    # Frame starts up to a little past the end of the run
    boundaries = []
    boundary_cycles = {}
    if epochs is not None:
        end_count = int(counts.count(segment.end + 2 * LATENCY_MAX))
        if restart is None:
            last_slot = int(epochs.map(np.array([end_count * FINE]))[0][0])
            boundaries = numbering.boundaries(last_slot)
            for slot, frame, realign in boundaries:
                time = int(epochs.slot_time(np.array([slot]))[0])
                boundary_cycles[frame] = int(counts.cycle_of_count(-(-time // FINE)))
        else:
            # The old series up to where its numbering stopped, then the new one
            cycle0, count0 = stop_piece
            boundaries = numbering.boundaries(stop_slot)
            for slot, frame, realign in boundaries:
                time = int(epochs.slot_time(np.array([slot]))[0])
                boundary_cycles[frame] = cycle0 + (-(-time // FINE) - count0)
            last_slot = int(epochs_after.map(np.array([end_count * FINE]))[0][0])
            for slot, frame, realign in numbering_after.boundaries(last_slot):
                time = int(epochs_after.slot_time(np.array([slot]))[0])
                boundaries.append((slot, frame + held, realign))
                boundary_cycles[frame + held] = int(counts.cycle_of_count(-(-time // FINE)))

    # Configuration of each frame: taken at its frame start, or when RUN last rose
    rises = [(lo, hi) for lo, hi, old, new in run.changes() if new == 1]
    marker_line = segment.timeline("FRAME_CFG", lambda w: (w >> 8) & 0x7FF, "MARKER_LEN")
    gate_start_line = segment.timeline("GATE_CFG", lambda w: w & 0xFFF, "GATE_START")
    gate_end_line = segment.timeline("GATE_CFG", lambda w: (w >> 16) & 0xFFF, "GATE_END")
    window_line = segment.timeline("AP_WINDOW", lambda w: w & 0xFFFF, "AP_WINDOW")

    def commit_window(frame, emitted):
        window = None
        if frame in boundary_cycles:
            start = boundary_cycles[frame]
            window = (start + LATENCY_MIN, start + LATENCY_MAX + 1)
        rise = None
        for low, high in rises:
            if low <= emitted:
                rise = (low, high)
        if rise is not None:
            if window is None or rise[0] > window[1]:
                window = rise
            elif rise[1] >= window[0]:
                window = (min(window[0], rise[0]), max(window[1], rise[1]))
        return window

    # RUN at the slot map output
    emit_first = ports[det] + LATENCY_MIN
    emit_last = ports[det] + LATENCY_MAX
    running, unsure = run.over(emit_first, emit_last)
    if unsure.any():
        raise CaseError("detection at cycle %d reaches the slot map while RUN changes" %
                        ports[det][unsure][0])

    configs = {}
    items = []
    for position, event_index in enumerate(det.tolist()):
        if not running[position]:
            continue
        frame = int(frames[event_index])
        window = commit_window(frame, int(emit_last[position]))
        if window is None:
            raise CaseError("record with no commit point")
        if window not in configs:
            what = " for the frame committed at cycles %d..%d" % window
            configs[window] = (marker_line.value(window[0], window[1], what),
                               gate_start_line.value(window[0], window[1], what),
                               gate_end_line.value(window[0], window[1], what),
                               window_line.value(window[0], window[1], what))
        marker_len, gate_start, gate_end, ap_window = configs[window]
        phase = int(phases[event_index])
        slot_in_frame = int(in_frame[event_index])
        flags = ((int(in_gate(phase, gate_start, gate_end)) << 3) | (int(slot_in_frame < marker_len) << 2) |
                 (int(gaps[event_index] < ap_window) << 1) | int(not covered[event_index]))
        word = detection_word(inputs_out[event_index], flags, phase, slot_in_frame, frame)
        items.append({"kind": "det", "words": [word], "frame": frame,
                      "cycle": int(ports[event_index]), "time": int(times[event_index]),
                      "code": int(codes[event_index]), "gap": int(gaps[event_index]),
                      "optional": False,
                      "mapped": int(mapped[event_index]),
                      "covered": bool(covered[event_index]), "commit": window})

    # Frame starts between the last record of a frame and the first of the next
    if epochs is not None:
        dco = int(expected.meta["dco_word"])
        starts = []
        for slot, frame, realign in boundaries:
            cycle = boundary_cycles[frame]
            value, unsure = run.over(cycle + LATENCY_MIN, cycle + LATENCY_MAX + 1)
            if not unsure[0] and not value[0]:
                continue
            words = frame_words(frame, realign, 0, SERVO_OPEN_LOOP, dco, 0)
            # After the end step the testbench stops RUN when it likes
            late = cycle + LATENCY_MAX + 1 >= segment.end
            starts.append({"kind": "frame", "words": list(words), "frame": frame, "cycle": cycle,
                           "slot": slot, "realign": realign,
                           "optional": bool(unsure[0]) or late,
                           "commit": commit_window(frame, cycle)})
        merged = []
        position = 0
        for start in starts:
            while position < len(items) and items[position]["frame"] < start["frame"]:
                merged.append(items[position])
                position += 1
            merged.append(start)
        merged.extend(items[position:])
        items = merged

    expected.items = items
    expected.meta["dead_time_drops"] = " ".join(str(int(v)) for v in dead_time_drops)
    expected.meta["first_pilot_cycle"] = ("-" if first_pilot_cycle is None
                                          else str(first_pilot_cycle))
    expected.meta["frame_length"] = str(max([length] + [w[2] for w in changes]))
    expected.meta["run_gaps"] = str(sum(1 for change in run.changes() if change[3] == 0))
    expected.meta["offset"] = str(offset)
    expected.counts = counts
    expected.segment = segment
    expected.boundary_cycles = boundary_cycles
    return expected


def restart_series(restart, series, times, ports, inputs, detections, counts, epochs, numbering,
                   arms, length_changes):
    """The epoch series that a RESTART at RUN = 0, with every input disabled, starts at the
    first pilot after it. The old numbering stops where the slot map's place in the stream
    does, at a load of the time base before the RESTART (which moves the watermark behind
    every old epoch) or else at the RESTART. It keeps its frame number F, and with offset 0
    frame F + 1 starts at the new epoch 0, so the new series counts frames as a fresh
    numbering does, F higher. Returns F, the last slot of the old numbering, the count piece
    (cycle, count) in use there, and the new epochs and numbering."""
    if epochs is None:
        raise CaseError("a RESTART before the first pilot is not modelled")
    if arms or length_changes or numbering.regimes[-1]["offset"]:
        raise CaseError("a RESTART with offsets or LEN changes is not modelled")
    earlier = np.nonzero(~series)[0]
    last_port = int(ports[earlier].max()) if earlier.size else None
    stop = (restart.lo, restart.hi)
    for lo, hi in counts.loads:
        if lo < restart.lo and (last_port is None or lo > last_port):
            stop = (lo, hi)
    index = int(np.searchsorted([p[0] for p in counts.pieces], stop[0], side="right")) - 1
    cycle0, count0 = counts.pieces[max(index, 0)]
    window = []
    for cycle in (stop[0] - LATENCY_MAX, stop[1] + 4):
        count = count0 + (cycle - cycle0)
        window.append(int(epochs.map(np.array([count * FINE]))[0][0]))
    held = numbering.frame_and_slot(np.array(window))[0]
    if held[0] != held[1]:
        raise CaseError("the old numbering stops at cycles %d..%d next to a frame boundary" %
                        stop)
    pilots = np.nonzero(series & (inputs == PILOT_INPUT))[0]
    if not pilots.size:
        raise CaseError("no pilot after the RESTART")
    epochs_after = Epochs(times[pilots[0]], epochs.period)
    early = series & detections & (times < epochs_after.first)
    if early.any():
        raise CaseError("detection before the first pilot after the RESTART")
    return (int(held[0]), int(window[1]), (cycle0, count0), epochs_after,
            Numbering(numbering.length, 0))


def removal_windows(script):
    """Port cycles, per input, in which a hit would meet a register change or the table fill
    in a way the model cannot place. The stimulus leaves them empty."""
    windows = {index: [] for index in range(NUM_INPUTS)}
    data_inputs = range(NUM_DATA_INPUTS)
    margin = 8

    def add(inputs, first, last):
        for index in inputs:
            windows[index].append((first, last))

    add(range(NUM_INPUTS), FILL_MIN, FILL_MAX)
    values = dict(RESET_VALUES)
    tables_written = False
    calibrated = False
    for event in script.events:
        if event.kind == "reset":
            add(range(NUM_INPUTS), event.lo + event.cycles + FILL_MIN,
                event.hi + event.cycles + FILL_MAX)
            values = dict(RESET_VALUES)
            tables_written = False
            calibrated = False
            continue
        if event.kind != "write" or event.error:
            continue
        if event.name == "TBL_DATA":
            tables_written = True
        if event.name == "CAL_CTRL" and event.value & 1:
            calibrated = True
        old = values.get(event.name, 0)
        new = event.value
        values[event.name] = new
        if event.name == "RUN" and (old ^ new) & 1:
            add(data_inputs, event.lo - LATENCY_MAX - margin, event.hi + margin)
        elif event.name == "CH_EN":
            changed = [i for i in range(NUM_INPUTS) if ((old ^ new) >> i) & 1]
            add(changed, event.lo - margin, event.hi + FRONT_END_SLACK + margin)
        elif event.name.startswith("SKEW") and old != new:
            add([int(event.name[4:])], event.lo - FRONT_END_SLACK - margin,
                event.hi + FRONT_END_SLACK + margin)
        elif event.name == "DEAD_TIME" and old != new:
            add(range(NUM_INPUTS), event.lo - FRONT_END_SLACK - margin,
                event.hi + FRONT_END_SLACK + margin)
        elif event.name == "CAL_CTRL" and (new >> 1) & 1 and (tables_written or calibrated):
            add(range(NUM_INPUTS) if calibrated else data_inputs,
                event.lo - FRONT_END_SLACK - margin, event.hi + FRONT_END_SLACK + margin)
    return windows
