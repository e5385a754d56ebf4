"""Sifting model: the sifted ring stream and counts from the release stream, a ring decoder.

What it offers:

- SiftConfig, one committed set of sifting settings, with encode_ctrl, encode_map,
  encode_window and the decoders of the SIFT_* register values.
- sift_items(items, settings, ...) turns the record stream that datapath.build makes (items
  of kind "det" and "frame") into the sifted stream: sifted words (kind "sift", code 13), raw
  records and frame starts in the specification's order, with the eleven counts.
- decode_ring(words) turns ring words (frame starts, drop markers, raw records, sifted
  words) back into events (frame, slot, basis, bit, multi) with the frame rule.
- apply(expected, script) is the hook that abq_model runs on a case that writes a SIFT_*
  register; it builds the settings of every frame from the script. count_reads gives the
  expected SIFT_COUNT reads of each snapshot, and check_events the event check and figure.

selftest() checks the encoders, the decoder and a few hand-made streams. Every sifting case
runs it when its stream is built, and running this file runs it alone.
"""

import sys
from dataclasses import dataclass, field as dataclass_field

CODE_SIFT = 0xD
CODE_DROP = 0xE
CODE_FRAME = 0xF
FRAME_MASK = (1 << 48) - 1

KIND_RAW = 0
KIND_DROP = 1
KIND_FIXED = 2
KIND_TIME_BIN = 3
KIND_NAMES = ("raw", "drop", "fixed", "time_bin")

# SIFT_CTRL.DROP bits over the record flags, as bit n of DROP (register bit 8 + n)
DROP_UNLOCKED = 1
DROP_AFTERPULSE = 2
DROP_IN_MARKER = 4
DROP_OUT_OF_GATE = 8

# Counter order of SIFT_COUNT0..10
EVENTS0 = 0
SQUASHED = 4
MULTI_DROP = 5
FLAG_DROP = 6
UNCOVERED = 7
INCONCLUSIVE = 8
MODE_DROP = 9
WORDS = 10
COUNT_NAMES = ("SIFT_EVENTS0", "SIFT_EVENTS1", "SIFT_EVENTS2", "SIFT_EVENTS3",
               "SIFT_SQUASHED", "SIFT_MULTI_DROP", "SIFT_FLAG_DROP", "SIFT_UNCOVERED",
               "SIFT_INCONCLUSIVE", "SIFT_MODE_DROP", "SIFT_WORDS")
NUM_COUNTS = len(COUNT_NAMES)
COUNT_MAX = (1 << 32) - 1

REGISTERS = ("SIFT_CTRL", "SIFT_MAP", "SIFT_EARLY", "SIFT_LATE", "SIFT_ACCEPT", "SIFT_SEED")
RESET_VALUES = {"SIFT_CTRL": 0x7 << 8, "SIFT_MAP": 0, "SIFT_EARLY": 2048 << 16,
                "SIFT_LATE": 2048 | (4096 << 16), "SIFT_ACCEPT": 4096 << 16, "SIFT_SEED": 1}
FIELDS = {
    "SIFT_CTRL": {"ENABLE": (0, 1), "MULTI": (1, 1), "DROP": (8, 4)},
    "SIFT_EARLY": {"START": (0, 12), "END": (16, 13)},
    "SIFT_LATE": {"START": (0, 12), "END": (16, 13)},
    "SIFT_ACCEPT": {"START": (0, 12), "END": (16, 13)},
    "SIFT_SEED": {"SEED": (0, 32)},
}
for _input in range(8):
    FIELDS.setdefault("SIFT_MAP", {}).update({
        "KIND%d" % _input: (4 * _input, 2), "BASIS%d" % _input: (4 * _input + 2, 1),
        "FIXED_BIT%d" % _input: (4 * _input + 3, 1)})


# Register encodings
def encode_ctrl(enable=0, multi=0, drop=0x7):
    return (int(enable) & 1) | (int(multi) & 1) << 1 | (int(drop) & 0xF) << 8


def decode_ctrl(word):
    return {"enable": word & 1, "multi": (word >> 1) & 1, "drop": (word >> 8) & 0xF}


def encode_map(inputs):
    """inputs: up to eight (kind, basis, fixed_bit) tuples, input 0 first."""
    word = 0
    for index, (kind, basis, fixed_bit) in enumerate(inputs):
        word |= ((int(kind) & 3) | (int(basis) & 1) << 2 | (int(fixed_bit) & 1) << 3) << (4 * index)
    return word


def decode_map(word):
    return [((word >> (4 * i)) & 3, (word >> (4 * i + 2)) & 1, (word >> (4 * i + 3)) & 1)
            for i in range(8)]


def encode_window(start, end):
    return (int(start) & 0xFFF) | (int(end) & 0x1FFF) << 16


def decode_window(word):
    return (word & 0xFFF, (word >> 16) & 0x1FFF)


def in_window(window, phase):
    start, end = window
    return start <= phase < end


@dataclass
class SiftConfig:
    """One committed set of settings. seed_writes counts the SIFT_SEED writes committed so far,
    so a change of it at a commit reloads the generator."""
    enable: int = 0
    multi: int = 0
    drop: int = 0x7
    inputs: list = dataclass_field(default_factory=lambda: [(KIND_RAW, 0, 0)] * 8)
    early: tuple = (0, 2048)
    late: tuple = (2048, 4096)
    accept: tuple = (0, 4096)
    seed: int = 1
    seed_writes: int = 0

    @classmethod
    def from_registers(cls, values, seed_writes=0):
        """From a dict of SIFT_* register values; missing ones take their reset values."""
        merged = dict(RESET_VALUES)
        merged.update(values)
        ctrl = decode_ctrl(merged["SIFT_CTRL"])
        return cls(enable=ctrl["enable"], multi=ctrl["multi"], drop=ctrl["drop"],
                   inputs=decode_map(merged["SIFT_MAP"]),
                   early=decode_window(merged["SIFT_EARLY"]),
                   late=decode_window(merged["SIFT_LATE"]),
                   accept=decode_window(merged["SIFT_ACCEPT"]),
                   seed=merged["SIFT_SEED"] & 0xFFFFFFFF, seed_writes=seed_writes)

    def registers(self):
        return {"SIFT_CTRL": encode_ctrl(self.enable, self.multi, self.drop),
                "SIFT_MAP": encode_map(self.inputs),
                "SIFT_EARLY": encode_window(*self.early),
                "SIFT_LATE": encode_window(*self.late),
                "SIFT_ACCEPT": encode_window(*self.accept),
                "SIFT_SEED": self.seed}


def xorshift(x):
    x ^= (x << 13) & 0xFFFFFFFF
    x ^= x >> 17
    x ^= (x << 5) & 0xFFFFFFFF
    return x


def encode_word(frame, events):
    """Sifted word of one to four events, each (slot, multi, basis, bit)."""
    if not 1 <= len(events) <= 4:
        raise ValueError("a sifted word holds one to four events")
    word = CODE_SIFT << 60 | (len(events) - 1) << 58 | (int(frame) & 0x3F) << 52
    word |= (events[0][0] & 0xFFFF) << 36
    for index, (slot, multi, basis, bit) in enumerate(events):
        if index:
            delta = slot - events[index - 1][0]
            if not 0 <= delta <= 255:
                raise ValueError("delta %d out of range" % delta)
            word |= delta << (36 - 8 * index)
        word |= (multi << 2 | basis << 1 | bit) << (9 - 3 * index)
    return word


def decode_word(word):
    """(check bits, [(slot, multi, basis, bit)]) of one sifted word."""
    count = ((word >> 58) & 3) + 1
    check = (word >> 52) & 0x3F
    slot = (word >> 36) & 0xFFFF
    events = []
    for index in range(count):
        if index:
            slot += (word >> (36 - 8 * index)) & 0xFF
        value = (word >> (9 - 3 * index)) & 7
        events.append((slot, value >> 2, (value >> 1) & 1, value & 1))
    return check, events


# The stream
@dataclass
class _Member:
    basis: int
    bit: int
    slot: int
    mapped: int


class SiftResult:
    """Sifted items, the total counts, and every count with the cycle window in which it
    happens (for snapshot intervals)."""

    def __init__(self):
        self.items = []
        self.counts = [0] * NUM_COUNTS
        self.log = []
        # Every closed group in closing order, as the decoy counters see it
        self.groups = []

    def count(self, index, window, amount=1):
        self.counts[index] = min(COUNT_MAX, self.counts[index] + amount)
        self.log.append((window[0], window[1], index, amount))

    def counts_between(self, first, last):
        """Counts of the interval between two snapshot takes; None where an entry's window
        meets either take, since the model cannot place it."""
        totals = [0] * NUM_COUNTS
        for low, high, index, amount in self.log:
            for take in (first, last):
                if take is not None and low <= take[1] and high >= take[0]:
                    return None
            after_first = first is None or low > first[1]
            before_last = high < last[0]
            if after_first and before_last:
                totals[index] = min(COUNT_MAX, totals[index] + amount)
        return totals

    def events(self):
        """Every event the sifted words carry: (frame, slot, basis, bit, multi)."""
        result = []
        for item in self.items:
            if item["kind"] == "sift":
                for slot, multi, basis, bit in item["events"]:
                    result.append((item["frame"], slot, basis, bit, multi))
        return result


class _Sifter:
    def __init__(self, result, seed):
        self.result = result
        self.x = seed or 1
        self.seed_writes = 0
        self.config = None
        self.group = None
        self.word = None

    def window(self, item, latency):
        cycle = int(item.get("cycle", 0))
        return (cycle, cycle + latency)

    def switch(self, config):
        # A seed written since the last commit loads the generator, and one written while
        # RUN = 0 is taken at once
        if config.seed_writes != self.seed_writes:
            self.x = config.seed or 1
            self.seed_writes = config.seed_writes
        self.config = config

    def close_word(self, window, optional=False):
        if not self.word:
            self.word = None
            return
        frame, events = self.word
        self.result.items.append({"kind": "sift", "words": [encode_word(frame, events)],
                                  "frame": frame, "cycle": window[0], "optional": optional,
                                  "events": list(events)})
        self.result.count(WORDS, window)
        self.word = None

    def close_group(self, window, optional=False):
        if self.group is None:
            return
        frame, members, config = self.group
        self.group = None
        first = members[0]
        same_basis = all(m.basis == first.basis for m in members)
        group = {"frame": frame, "slot": first.slot, "mapped": first.mapped,
                 "cycle": window[0], "members": len(members)}
        self.result.groups.append(group)
        if all(m.basis == first.basis and m.bit == first.bit for m in members):
            event = (first.slot, 0, first.basis, first.bit)
            group.update(kind="event", basis=first.basis)
        elif not config.multi:
            self.result.count(MULTI_DROP, window)
            group.update(kind="dropped", basis=None)
            return
        else:
            self.x = xorshift(self.x)
            basis = first.basis if same_basis else (self.x >> 1) & 1
            event = (first.slot, 1, basis, self.x & 1)
            self.result.count(SQUASHED, window)
            group.update(kind="squashed", basis=basis)
        self.result.count(EVENTS0 + 2 * event[2] + event[3], window)
        if self.word is not None and (self.word[0] != frame or
                                      event[0] - self.word[1][-1][0] >= 256):
            self.close_word(window, optional)
        if self.word is None:
            self.word = (frame, [])
        self.word[1].append(event)
        if len(self.word[1]) == 4:
            self.close_word(window, optional)

    def close_all(self, window, optional=False):
        self.close_group(window, optional)
        self.close_word(window, optional)

    def record(self, item, config, latency):
        word = item["words"][0]
        window = self.window(item, latency)
        if config is not self.config:
            self.switch(config)
        if not config.enable:
            self.result.items.append(item)
            return
        input_id = word >> 60
        kind, basis, fixed_bit = config.inputs[input_id]
        if kind == KIND_RAW:
            self.close_word(window)
            self.result.items.append(item)
            return
        if kind == KIND_DROP:
            self.result.count(MODE_DROP, window)
            return
        flags = (word >> 56) & 0xF
        phase = (word >> 44) & 0xFFF
        slot = (word >> 28) & 0xFFFF
        covered = item.get("covered", not flags & 1)
        # Record flags: in gate 8, in marker 4, afterpulse 2, servo unlocked 1
        raised = ((flags & 1) and config.drop & DROP_UNLOCKED or
                  (flags & 2) and config.drop & DROP_AFTERPULSE or
                  (flags & 4) and config.drop & DROP_IN_MARKER or
                  not (flags & 8) and config.drop & DROP_OUT_OF_GATE)
        if not covered:
            self.result.count(UNCOVERED, window)
            return
        if raised:
            self.result.count(FLAG_DROP, window)
            return
        if kind == KIND_FIXED:
            if not in_window(config.accept, phase):
                self.result.count(INCONCLUSIVE, window)
                return
            bit = fixed_bit
        elif in_window(config.early, phase):
            bit = 0
        elif in_window(config.late, phase):
            bit = 1
        else:
            self.result.count(INCONCLUSIVE, window)
            return
        mapped = item.get("mapped")
        if mapped is None:
            raise ValueError("a sift-mode record needs its mapped slot")
        if self.group is not None and self.group[1][0].mapped != mapped:
            self.close_group(window)
        if self.group is None:
            self.group = (item["frame"], [], config)
        self.group[1].append(_Member(basis, bit, slot, mapped))


def sift_items(items, settings, run_ends=(), seed=1, latency=300):
    """Sifted stream of a release stream.

    items: the release stream as datapath.build makes it, in stream order. A "det" item needs
    "mapped" (the mapped slot m) and may carry "covered"; without it the unlocked flag stands
    for it, which holds in open loop.
    settings: a dict from frame number to SiftConfig, or a function of an item that returns
    the SiftConfig committed for it (a frame start gets the settings of its new frame).
    run_ends: stream positions (indices into items) before which a run ended (RUN written 0),
    each with its cycle window as (position, (lo, hi)).
    seed: generator state at the start (1 after reset).
    latency: cycles from an item's cycle to its arrival at the sifting unit, for the count log.
    Returns a SiftResult; a word closed only by an optional frame start is optional.
    """
    lookup = settings if callable(settings) else (lambda item: settings[item["frame"]])
    result = SiftResult()
    sifter = _Sifter(result, seed)
    ends = {}
    for position, window in run_ends:
        ends.setdefault(position, window)
    last_required = max([i for i, item in enumerate(items) if not item["optional"]],
                        default=-1)
    result.run_starts = []
    for position, item in enumerate(items):
        if position in ends:
            sifter.close_all(ends[position])
            result.run_starts.append(sum(len(i["words"]) for i in result.items))
        if item["kind"] == "frame":
            window = sifter.window(item, latency)
            optional = item["optional"] and position > last_required and not any(
                p > position for p in ends)
            sifter.close_all(window, optional)
            sifter.switch(lookup(item))
            result.items.append(item)
            continue
        if item["kind"] != "det":
            raise ValueError("unknown item kind %r" % item["kind"])
        sifter.record(item, lookup(item), latency)
    tail = [window for position, window in ends.items() if position >= len(items)]
    if tail:
        sifter.close_all(tail[0])
    elif sifter.group is not None or sifter.word:
        # Nothing closes it within the model's stream
        sifter.close_all((1 << 62, 1 << 62), optional=True)
    return result


# The ring
class DecodeError(Exception):
    pass


def decode_ring(words, end_frame=None, runs=()):
    """Events and raw records of a ring stream, with the host's frame rule: a word takes the
    frame of the frame start before it in its run; after a drop marker, and at the start of
    every run, words wait for the next frame start and take its number less one; at the end
    of a run the words still held take the frame start before them or, where there is none,
    the run's end frame (FRAME_NUM_LO read after it).
    runs: (first word index, end frame) of every run in ring order; without it the whole
    stream is one run ending at end_frame. A run may start anywhere in a frame.
    Returns (events, records, problems): events as (frame, slot, basis, bit, multi), records
    as the raw detection words, problems as (word index, text), check-bit mismatches
    included."""
    events = []
    records = []
    problems = []
    held = []
    frame = None
    last_start = None
    index = 0
    bounds = sorted((int(first), last) for first, last in runs) or [(0, end_frame)]
    starts = {first: number for number, (first, _) in enumerate(bounds)}
    run_end = bounds[0][1]

    def place(pending, number):
        for position, check, decoded in pending:
            if number is None:
                problems.append((position, "sifted word with no frame"))
                continue
            if check != number & 0x3F:
                problems.append((position, "check bits %d in frame %d" % (check, number)))
            for slot, multi, basis, bit in decoded:
                events.append((number, slot, basis, bit, multi))

    def finish_run():
        place(held, last_start if last_start is not None else run_end)

    while index < len(words):
        if index in starts and index:
            finish_run()
            held = []
            frame = None
            last_start = None
            run_end = bounds[starts[index]][1]
        word = words[index]
        code = word >> 60
        if code == CODE_FRAME:
            if (word >> 59) & 1:
                problems.append((index, "frame-start second word without its first"))
                index += 1
                continue
            number = word & FRAME_MASK
            place(held, number - 1)
            held = []
            frame = number
            last_start = number
            index += 2
            continue
        if code == CODE_DROP:
            frame = None
        elif code == CODE_SIFT:
            check, decoded = decode_word(word)
            if frame is None:
                held.append((index, check, decoded))
            else:
                place([(index, check, decoded)], frame)
        elif code <= 7:
            records.append(word)
        else:
            problems.append((index, "unknown record code %d" % code))
        index += 1
    finish_run()
    return events, records, problems


# The hook from abq_model
def wanted(case, script):
    return "sift" in case or any(e.kind == "write" and e.name in REGISTERS
                                 for e in script.events)


def apply(expected, script):
    """Replace the expected release stream by the sifted one and add the count reads."""
    import datapath

    if not selftest():
        raise datapath.CaseError("the sifting model fails its self-check")
    segment = expected.segment
    if getattr(expected, "loop_rows", None) is not None:
        raise datapath.CaseError("the sifting model covers the open-loop record model")
    lines = {name: segment.timeline(name) for name in REGISTERS}
    seed_writes = [(e.lo, e.hi) for e in segment.writes if e.name == "SIFT_SEED"]
    configs = {}

    def settings(item):
        window = item.get("commit")
        if window is None:
            raise datapath.CaseError("item at cycle %d has no commit point" % item["cycle"])
        window = tuple(window)
        if window not in configs:
            what = " for the settings committed at cycles %d..%d" % window
            values = {name: lines[name].value(window[0], window[1], what) for name in REGISTERS}
            landed = sum(1 for lo, hi in seed_writes if hi < window[0])
            if any(lo <= window[1] and hi >= window[0] for lo, hi in seed_writes):
                raise datapath.CaseError("SIFT_SEED written while it is committed" + what)
            configs[window] = SiftConfig.from_registers(values, landed)
        return configs[window]

    run = segment.timeline("RUN", lambda w: w & 1)
    falls = [(lo, hi) for lo, hi, old, new in run.changes() if new == 0]
    items = expected.items
    run_ends = []
    for lo, hi in falls:
        position = 0
        while position < len(items) and (items[position]["cycle"] < lo or
                                         items[position]["optional"] and
                                         items[position]["cycle"] <= hi + datapath.LATENCY_MAX):
            position += 1
        run_ends.append((position, (lo, hi)))
    detections = sum(1 for item in items if item["kind"] == "det")
    result = sift_items(items, settings, run_ends, latency=datapath.LATENCY_MAX)
    expected.meta["sift_detections"] = str(detections)
    # Runs of the model's stream, each with the frame of its last item as its end frame
    starts = [0] + list(result.run_starts)
    ends = [position for position, _ in run_ends]
    for number, first in enumerate(starts):
        limit = ends[number] if number < len(ends) else len(items)
        last = [item["frame"] for item in items[:limit] if item["kind"] in ("det", "frame")]
        expected.meta.setdefault("sift_run_model", []).append(
            "%d %s" % (first, last[-1] if last else "-"))
    expected.items = result.items
    expected.sift = result
    expected.meta["sift_counts"] = " ".join(str(c) for c in result.counts)
    events = result.events()
    expected.meta["sift_events"] = str(len(events))
    expected.meta["sift_words"] = str(result.counts[WORDS])
    return result


def count_reads(result, script, segment):
    """reg_expect lines for the SIFT_COUNT reads of the script: each logged read of
    SIFT_COUNTn after a STATS_CTRL snapshot expects the count of the interval that ended at
    that snapshot."""
    import datapath

    takes = [(e.lo, e.hi) for e in segment.writes if e.name == "STATS_CTRL" and e.value & 1]
    expectations = []
    write_index = 0
    writes = [e for e in script.events if e.kind == "write"]
    current = None
    previous = None
    for line in script.lines:
        if not isinstance(line, str):
            if line[0] in ("wr", "wr_err"):
                write_index += 1
            continue
        parts = line.split()
        if parts[0] in ("wr", "wr_err"):
            event = writes[write_index]
            write_index += 1
            if event.name == "STATS_CTRL" and event.value & 1 and (event.lo, event.hi) in takes:
                previous, current = current, (event.lo, event.hi)
        elif parts[0] == "reset":
            previous = current = None
        elif parts[0] == "rd_log":
            address = int(parts[1], 16)
            base = script.regmap.address.get("SIFT_COUNT0")
            if base is None or not base <= address < base + 4 * NUM_COUNTS:
                continue
            if current is None:
                raise datapath.CaseError("SIFT_COUNT read with no snapshot before it")
            totals = result.counts_between(previous, current)
            if totals is None:
                raise datapath.CaseError("a sift count falls next to the snapshot at %d..%d" %
                                         current)
            expectations.append("%s %08x ffffffff" % (parts[2], totals[(address - base) // 4]))
    return expectations


# The check of a run
def model_runs(meta):
    runs = []
    for text in meta.get("sift_run_model", []):
        first, frame = text.split()
        runs.append((int(first), None if frame == "-" else int(frame)))
    return runs


def seen_runs(meta, regs, entries):
    """Runs of the seen stream from the host's own reads: RING_WR before each RUN = 1 gives
    the run's first entry, and FRAME_NUM_LO after its RUN = 0 its end frame."""
    runs = []
    failures = []
    previous = 0
    for text in meta.get("sift_run", []):
        start_label, end_label = text.split()
        if start_label not in regs or end_label not in regs:
            failures.append("run reads %s and %s were not both logged" % (start_label,
                                                                         end_label))
            continue
        first = regs[start_label] // 8
        while first < previous:
            first += entries
        previous = first
        number = regs[end_label]
        runs.append((first, number))
    return runs, failures


def check_events(expected_words, seen, meta, markers, regs=None):
    """Decode both streams, compare their events and print the sifting figures; returns
    failure lines."""
    failures = []
    wanted, _, problems = decode_ring(expected_words, runs=model_runs(meta))
    runs = ()
    if meta.get("sift_run"):
        entries = int(meta["ring_entries"][0]) if "ring_entries" in meta else 1 << 40
        runs, run_failures = seen_runs(meta, regs or {}, entries)
        failures += run_failures
        print("sifting runs seen by the host: %s" % " ".join(
            "%d@%d" % (number, first) for first, number in runs))
    got, records, seen_problems = decode_ring(seen, runs=runs)
    for index, problem in seen_problems[:10]:
        failures.append("sifted stream: seen word %d: %s" % (index, problem))
    if problems:
        failures.append("model stream: %s" % (problems[0],))
    if not markers:
        if got != wanted:
            first = next((i for i in range(min(len(got), len(wanted))) if got[i] != wanted[i]),
                         min(len(got), len(wanted)))
            failures.append("decoded events differ from the model's at event %d of %d and %d" %
                            (first, len(wanted), len(got)))
    else:
        # Every decoded event must be one of the model's, in the model's order, once
        position = 0
        for event in got:
            while position < len(wanted) and wanted[position] != event:
                position += 1
            if position == len(wanted):
                failures.append("decoded event %s is not in the model's stream in order" %
                                (event,))
                break
            position += 1
    counts = [int(v) for v in meta["sift_counts"][0].split()]
    sifted_words = sum(1 for w in seen if w >> 60 == CODE_SIFT)
    print("sifting: model %d events in %d words, seen %d events in %d sifted words, "
          "%d raw records, %d ring words in all" % (len(wanted), counts[WORDS], len(got),
                                                    sifted_words, len(records), len(seen)))
    print("sifting counts of the model: %s" % " ".join(
        "%s=%d" % (name, value) for name, value in zip(COUNT_NAMES, counts)))
    # Equal events are normal where the slot in frame is held, so count against the model
    from collections import Counter
    extra = Counter(got) - Counter(wanted)
    duplicates = sum(count for event, count in extra.items() if event in set(wanted))
    if duplicates:
        failures.append("%d decoded events are duplicated" % duplicates)
    if "sift_rate_window" in meta and got:
        first, last = (int(v) for v in meta["sift_rate_window"][0].split())
        seconds = (last - first) / 384e6
        offered = int(meta.get("sift_detections", ["0"])[0])
        print("sifting rate: %.1f M detections/s offered, %.1f M events/s in words, over "
              "cycles %d..%d" % (offered / seconds / 1e6, len(got) / seconds / 1e6, first, last))
    if got:
        ratio = len(seen) / float(len(got))
        print("FIGURE sift_words_per_event=%.4f events=%d ring_words=%d sifted_words=%d "
              "lost=%d duplicated=%d" % (ratio, len(got), len(seen), sifted_words,
                                         max(0, len(wanted) - len(got)), duplicates))
        if "sift_words_per_event_max" in meta:
            limit = float(meta["sift_words_per_event_max"][0])
            if ratio > limit:
                failures.append("%.4f ring words per sifted event, the target is %.2f" %
                                (ratio, limit))
    return failures


# Self-check
def selftest():
    example = encode_word(0x23, [(100, 0, 0, 1), (103, 1, 1, 0), (250, 0, 1, 1)])
    assert example == 0xDA30064039300398, "%016x" % example
    assert decode_word(example) == (0x23, [(100, 0, 0, 1), (103, 1, 1, 0), (250, 0, 1, 1)])
    config = SiftConfig(enable=1, multi=1, drop=0xB, inputs=[(3, 1, 0), (2, 0, 1)] * 4,
                        early=(100, 900), late=(2000, 4096), accept=(5, 5), seed=77)
    assert SiftConfig.from_registers(config.registers()) == config
    x = 1
    for wanted_x in (270369, 67634689, 2647435461):
        x = xorshift(x)
        assert x == wanted_x, x

    # A raw and a drop-mode record inside one group: the word goes ahead of the raw record,
    # the group stays open and closes at the end of the run
    config = SiftConfig(enable=1, multi=0, drop=0,
                        inputs=[(KIND_FIXED, 0, 1), (KIND_RAW, 0, 0), (KIND_DROP, 0, 0),
                                (KIND_FIXED, 0, 1), (KIND_FIXED, 1, 0), (KIND_TIME_BIN, 1, 0),
                                (KIND_RAW, 0, 0), (KIND_RAW, 0, 0)])

    def det(input_id, slot, phase=2048, mapped=None, flags=8):
        return {"kind": "det", "frame": 5, "cycle": 0, "optional": False,
                "mapped": slot if mapped is None else mapped,
                "words": [input_id << 60 | flags << 56 | phase << 44 | slot << 28 | 5]}

    frame = {"kind": "frame", "frame": 5, "cycle": 0, "optional": False,
             "words": list(_frame_words(5))}
    stream = [frame, det(0, 10), det(1, 10), det(2, 10), det(3, 10), det(0, 300), det(3, 300),
              det(4, 300), det(5, 301, 100), det(5, 302, 3000), det(0, 600, 2048, 600, 9)]
    result = sift_items(stream, {5: config}, [(len(stream), (0, 0))])
    kinds = [item["kind"] for item in result.items]
    # Slot 301 lies 291 slots after slot 10, so it starts a new word
    assert kinds == ["frame", "det", "sift", "sift"], kinds
    assert result.items[2]["events"] == [(10, 0, 0, 1)]
    assert result.items[3]["events"] == [(301, 0, 1, 0), (302, 0, 1, 1)]
    assert result.counts == [0, 1, 1, 1, 0, 1, 0, 1, 0, 1, 2], result.counts
    # The same with squashing: the mixed-basis group of slot 300 steps the generator once
    config.multi = 1
    result = sift_items(stream, {5: config}, [(len(stream), (0, 0))])
    x = xorshift(1)
    assert result.items[3]["events"][0] == (300, 1, (x >> 1) & 1, x & 1)

    import random
    rng = random.Random(5)
    for trial in range(200):
        frame = rng.randrange(1 << 30)
        words = []
        expected_events = []
        words += list(_frame_words(frame))
        slot = 0
        for _ in range(rng.randrange(1, 12)):
            events = []
            for _ in range(rng.randrange(1, 5)):
                slot += rng.randrange(0, 256) if events else rng.randrange(0, 300)
                if slot >= 65536:
                    break
                events.append((slot, rng.randrange(2), rng.randrange(2), rng.randrange(2)))
            if not events:
                break
            words.append(encode_word(frame, events))
            expected_events += [(frame, s, b, t, m) for s, m, b, t in events]
        words += list(_frame_words(frame + 1))
        if trial % 2:
            # Words after a drop marker take the next frame start less one
            words = [CODE_DROP << 60 | 1 << 56 | 3] + words[2:]
        seen, records, problems = decode_ring(words)
        assert not problems, problems
        assert seen == expected_events, (trial, seen[:3], expected_events[:3])
    # A second run that starts in mid-frame holds its first words for its first frame
    # start, and a third with no frame start takes its end frame
    first_run = list(_frame_words(40)) + [encode_word(40, [(7, 0, 1, 0)])]
    second_run = [encode_word(45, [(9, 0, 0, 1)])] + list(_frame_words(46)) + \
        [encode_word(46, [(3, 0, 1, 1)])]
    third_run = [encode_word(50, [(11, 1, 1, 1)])]
    words = first_run + second_run + third_run
    runs = [(0, 40), (len(first_run), 46), (len(first_run) + len(second_run), 50)]
    seen, records, problems = decode_ring(words, runs=runs)
    assert not problems, problems
    assert seen == [(40, 7, 1, 0, 0), (45, 9, 0, 1, 0), (46, 3, 1, 1, 0), (50, 11, 1, 1, 1)], seen
    seen, records, problems = decode_ring(words)
    assert problems, "one run over all three should misplace the later runs' words"
    print("sifting self-check passed")
    return True


def _frame_words(frame):
    return (CODE_FRAME << 60 | (frame & FRAME_MASK),
            CODE_FRAME << 60 | 1 << 59 | 1 << 56)


if __name__ == "__main__":
    sys.exit(0 if selftest() else 1)
