"""Decoy-state counters: per-frame tallies from the model's records and closed groups, the
windows they make and the results firmware reads."""

import bisect
import sys
from dataclasses import dataclass, field as dataclass_field

import numpy as np

CLASSES = 4
CLASS_MASK = CLASSES - 1
TABLE_DEPTH = 65536
ENTRIES_PER_WORD = 16
COUNTER_MAX = (1 << 32) - 1
FRAME_MASK = (1 << 48) - 1

# Counter order of DECOY_COUNT0..16
DETECT0 = 0
EVENT_BASIS0_0 = 4
EVENT_BASIS1_0 = 8
MULTI0 = 12
UNCOVERED = 16
NUM_COUNTS = 17
COUNT_NAMES = (["DETECT%d" % c for c in range(CLASSES)] +
               ["EVENT_B0_%d" % c for c in range(CLASSES)] +
               ["EVENT_B1_%d" % c for c in range(CLASSES)] +
               ["MULTI%d" % c for c in range(CLASSES)] + ["UNCOVERED"])

CODE_FRAME = 0xF
FLAG_UNLOCKED = 1


# Class table
def pack_table(classes):
    """DECOY_TBL_DATA words of a class list, entry 16w + k in bits 2k+1:2k of word w."""
    words = []
    for start in range(0, len(classes), ENTRIES_PER_WORD):
        word = 0
        for index, value in enumerate(classes[start:start + ENTRIES_PER_WORD]):
            word |= (int(value) & CLASS_MASK) << (2 * index)
        words.append(word)
    return words


def unpack_word(word):
    return [(word >> (2 * index)) & CLASS_MASK for index in range(ENTRIES_PER_WORD)]


def table_pattern(spec, length):
    """Class of every slot below length from a case's table spec: "random" with a seed and
    optional weights, "constant" with a class, or "list" with the classes of slots 0, 1, ..."""
    kind = spec.get("kind", "random")
    if kind == "random":
        rng = np.random.default_rng(int(spec["seed"]))
        weights = np.array(spec.get("weights", [1, 1, 1, 1]), dtype=float)
        return [int(v) for v in rng.choice(CLASSES, size=length, p=weights / weights.sum())]
    if kind == "constant":
        return [int(spec["class"]) & CLASS_MASK] * length
    if kind == "list":
        values = [int(v) & CLASS_MASK for v in spec["classes"]]
        return [values[slot % len(values)] for slot in range(length)]
    raise ValueError("unknown decoy table kind %r" % kind)


@dataclass
class Tally:
    """What one frame holds, as the counters would add it if it is accepted."""
    frame: int
    position: int
    cycle: int
    commit: tuple
    realign: bool = False
    unlocked_start: bool = False
    detect: list = dataclass_field(default_factory=lambda: [0] * CLASSES)
    events: list = dataclass_field(default_factory=lambda: [[0] * CLASSES, [0] * CLASSES])
    multi: list = dataclass_field(default_factory=lambda: [0] * CLASSES)
    uncovered: int = 0
    unlocked_records: int = 0
    records: int = 0
    groups: int = 0
    # The frame start that ends it, as (frame, realign, unlocked, cycle, position); None
    # while the stream ends first
    end: tuple = None
    run_fell: bool = False
    restart: bool = False
    optional: bool = False

    def counts(self):
        return (list(self.detect) + list(self.events[0]) + list(self.events[1]) +
                list(self.multi) + [self.uncovered])


def frame_tallies(records, groups, table_of, run_of, restarts=()):
    """Per frame of the release stream, in stream order.

    records: the record stream before sifting (items of kind "det" and "frame").
    groups: closed groups of the sifting model, each with its frame, slot in frame of its first
    record, kind (event, squashed, dropped) and basis.
    table_of(tally): the class list in effect for that frame.
    run_of(item): number of the run that carried the item; a frame open when its run ends is
    closed by the end of the run (end stays None, run_fell set).
    restarts: cycle windows of epoch restarts; a frame that holds one is marked.
    Records before the first frame start of a run belong to no frame and go to the loose
    tally."""
    tallies = []
    loose = Tally(frame=None, position=-1, cycle=-1, commit=None)
    current = None
    current_run = None
    by_frame = {}
    for position, item in enumerate(records):
        run = run_of(item)
        if current is not None and run != current_run:
            current.run_fell = True
            current = None
        if item["kind"] == "frame":
            first = item["words"][0]
            realign = bool((first >> 58) & 1)
            unlocked = bool((first >> 56) & 1)
            if current is not None:
                current.end = (item["frame"], realign, unlocked, item["cycle"], position)
                current.optional = current.optional or item["optional"]
            current = Tally(frame=item["frame"], position=position, cycle=item["cycle"],
                            commit=tuple(item["commit"]) if item.get("commit") else None,
                            realign=realign, unlocked_start=unlocked,
                            optional=item["optional"])
            current_run = run
            tallies.append(current)
            by_frame.setdefault(item["frame"], []).append(current)
            continue
        if item["kind"] != "det":
            raise ValueError("unknown item kind %r" % item["kind"])
        tally = current
        if tally is None:
            tally = loose
        elif tally.frame != item["frame"]:
            raise ValueError("record of frame %d inside frame %d" % (item["frame"], tally.frame))
        word = item["words"][0]
        tally.records += 1
        if word & (1 << 56):
            tally.unlocked_records += 1
        if not item.get("covered", not word & (1 << 56)):
            tally.uncovered += 1
            continue
        if tally is not loose:
            slot = (word >> 28) & 0xFFFF
            tally.detect[class_at(table_of(tally), slot)] += 1
    if current is not None:
        current.run_fell = True

    for tally in tallies:
        end_cycle = tally.end[3] if tally.end is not None else None
        for lo, hi in restarts:
            if hi >= tally.cycle and (end_cycle is None or lo <= end_cycle):
                tally.restart = True

    # Groups of the sifted stream, by their frame
    for group in groups:
        owners = by_frame.get(group["frame"])
        if not owners:
            loose.groups += 1
            continue
        tally = owners[-1]
        tally.groups += 1
        klass = class_at(table_of(tally), group["slot"])
        if group["kind"] == "dropped":
            tally.multi[klass] += 1
            continue
        if group["kind"] == "squashed":
            tally.multi[klass] += 1
        tally.events[group["basis"]][klass] += 1
    return tallies, loose


def class_at(table, slot):
    if table is None:
        return 0
    if slot >= len(table):
        raise ValueError("slot %d past the table of %d entries" % (slot, len(table)))
    return table[slot]


# Script steps
def expand_script(steps):
    """Replace every ["decoy_table", spec, length] step by the table writes: DECOY_TBL_ADDR 0,
    then one DECOY_TBL_DATA word per 16 entries. ["decoy_table", spec, length, first] starts at
    entry first, a multiple of 16. ["decoy_rd_table", spec, length, first, count] reads count
    words back from entry first and expects the pattern's entries."""
    result = []
    for step in steps:
        if step[0] not in ("decoy_table", "decoy_rd_table"):
            result.append(step)
            continue
        spec, length = step[1], int(step[2])
        first = int(step[3]) if len(step) > 3 else 0
        if first % ENTRIES_PER_WORD:
            raise ValueError("a table step starts at entry %d, not a word boundary" % first)
        words = pack_table(table_pattern(spec, length))
        result.append(["wr", "DECOY_TBL_ADDR", first // ENTRIES_PER_WORD])
        if step[0] == "decoy_table":
            for word in words[first // ENTRIES_PER_WORD:]:
                result.append(["wr", "DECOY_TBL_DATA", "0x%08X" % word])
        else:
            start = first // ENTRIES_PER_WORD
            for word in words[start:start + int(step[4])]:
                result.append(["rd", "DECOY_TBL_DATA", "0x%08X" % word])
    return result


REGISTERS = ("DECOY_CTRL", "DECOY_CFG", "DECOY_TBL_ADDR", "DECOY_TBL_DATA", "DECOY_RELEASE")
# Shadowed registers whose commit marks a frame start as a configuration change
CHANGE_REGISTERS = ("FRAME_CFG", "GATE_CFG", "AP_WINDOW", "SIFT_CTRL", "SIFT_MAP", "SIFT_EARLY",
                    "SIFT_LATE", "SIFT_ACCEPT", "SIFT_SEED", "DECOY_CTRL", "DECOY_CFG")
COUNT_LIMIT = 65535
STRETCH_LIMIT = 255
# Cycles from the frame start (or the run state's fall) at the slot map to the closing cycle
CLOSE_DELAY = 10
# Cycles from a RUN = 0 write landing to the run state's fall at the slot map's output
RUN_FALL_SLACK = 32
# Cycles the testbench's reader may take from a closing cycle to the release of its result,
# beyond its poll interval: 22 transfers, with the host's accesses between them
READER_SLACK = 150
# Cycles by which two frame starts' trips through the slot map can differ
EMIT_JITTER = 40


def wanted(case, script):
    return "decoy" in case or any(e.kind == "write" and e.name in REGISTERS
                                  for e in script.events)


@dataclass
class Settings:
    enable: int
    qualify: int
    frames: int


def settings_of(ctrl, cfg):
    return Settings(enable=ctrl & 1, qualify=(ctrl >> 1) & 1, frames=max(1, cfg & 0xFFFF))


class Windows:
    """Decoy windows from the frames in stream order. Every close is (reason, cycle window,
    first frame, frames, counts); a close with no frame gives no result."""

    def __init__(self):
        self.closes = []
        self.first = None
        self.frames = 0
        self.counts = [0] * NUM_COUNTS
        self.stretch = []

    def add(self, tally):
        if self.first is None:
            self.first = tally.frame
        elif tally.frame != self.first + self.frames:
            raise ValueError("model fault: frame %d does not follow the window's %d frames "
                             "from %d" % (tally.frame, self.frames, self.first))
        self.frames += 1
        self.counts = [min(COUNTER_MAX, a + b) for a, b in zip(self.counts, tally.counts())]

    def close(self, reason, window):
        self.closes.append({"reason": reason, "cycle": window[:2], "base": window[2],
                            "first": self.first, "frames": self.frames,
                            "counts": list(self.counts)})
        self.first = None
        self.frames = 0
        self.counts = [0] * NUM_COUNTS

    def discard_stretch(self, reason, window):
        self.stretch = []
        self.close(reason, window)


def whole(tally, settings):
    """Why the frame is not whole, or None when it is."""
    if not settings.enable:
        return "disabled"
    if tally.run_fell or tally.end is None:
        return "run end"
    frame, realign, unlocked, _, _ = tally.end
    if realign:
        return "realign"
    if tally.restart:
        return "restart"
    if unlocked or tally.unlocked_start or tally.unlocked_records:
        return "unlocked"
    if max(tally.counts()) >= COUNT_LIMIT:
        return "count limit"
    return None


def judge(tallies, settings_for, change_at, verdicts, close_window, run_end_window):
    """Every window close, in order.

    settings_for(tally): Settings committed at the frame's opening frame start.
    change_at(tally): whether its closing frame start carries a configuration change.
    verdicts: {closing frame number: (first frame, good)} of frame sync's tracking windows.
    close_window(tally): cycles of the closing cycle after the tally's closing frame start.
    run_end_window(tally): cycles of the closing cycle after the run end that closes it."""
    windows = Windows()
    reasons = []
    for index, tally in enumerate(tallies):
        config = settings_for(tally)
        why = whole(tally, config)
        reasons.append(why)
        at_end = tally.end is None or tally.run_fell
        window = run_end_window(tally) if at_end else close_window(tally)
        if why is None:
            if config.qualify:
                # A 256th frame waiting for a verdict goes with the stretch it would join
                if len(windows.stretch) == STRETCH_LIMIT:
                    windows.discard_stretch("no verdict", window)
                    reasons[-1] = "no verdict"
                else:
                    windows.stretch.append(tally)
            else:
                # Frames waiting for a verdict that none will give
                if windows.stretch:
                    windows.discard_stretch("no verdict", window)
                windows.add(tally)
                if windows.frames >= config.frames:
                    windows.close("full", window)
        elif why != "disabled" or windows.frames or windows.stretch:
            windows.discard_stretch(why, window)
        closing = None if at_end else tally.end[0]
        if closing is not None and closing in verdicts and config.qualify:
            first, good = verdicts[closing]
            named = [t for t in windows.stretch if t.frame >= first]
            unnamed = [t for t in windows.stretch if t.frame < first]
            if unnamed:
                windows.stretch = named
                windows.close("unnamed", window)
            numbers = [t.frame for t in named]
            if good and numbers == list(range(first, closing)):
                for frame_tally in named:
                    windows.add(frame_tally)
                windows.stretch = []
                if windows.frames >= config.frames:
                    windows.close("full", window)
            else:
                windows.discard_stretch("bad verdict" if not good else "verdict on broken frames",
                                        window)
        if at_end:
            windows.discard_stretch("run end", window)
            continue
        if change_at(tally):
            if windows.stretch:
                windows.discard_stretch("change", window)
            else:
                windows.close("change", window)
    return windows.closes, reasons


def results(closes, actions, reader_on, reader_bound, reader_starts=()):
    """What firmware sees of the closes: each close with frames is loaded, or lost while a
    result is held.

    actions: script actions as (kind, lo, hi, release) with kind "release" (a DECOY_RELEASE
    write) or "read" (the testbench reads every result register, and releases a held result
    when release is set).
    reader_on(cycle): whether the testbench's reader takes each result within reader_bound
    cycles of its closing cycle.
    Returns (outcomes, reads): every close with frames, with "loaded", "overrun" (DECOY_OVERRUN
    after it) and "read_by"; and per script read the result registers it must return, as a
    close entry (or None before the first result) with "held" and "overrun"."""
    timeline = []
    for close in closes:
        if close["frames"]:
            timeline.append(["close", close["cycle"][0], close["cycle"][1], close])
    for kind, lo, hi, release in actions:
        timeline.append([kind, lo, hi, release])
    # The reader takes a result left held when it is turned on
    for lo, hi in reader_starts:
        timeline.append(["reader", lo, hi + reader_bound, None])
    timeline.sort(key=lambda entry: (entry[1], entry[0] == "close"))
    for number, entry in enumerate(timeline):
        for other in timeline[number + 1:]:
            if other[1] > entry[2]:
                break
            if "close" in (entry[0], other[0]) and entry[0] != other[0]:
                raise ValueError("a script access at %d..%d may meet a window closing at "
                                 "%d..%d" % tuple((other if entry[0] == "close" else entry)[1:3] +
                                                  (entry if entry[0] == "close" else other)[1:3]))
    held = None
    latest = None
    overrun = 0
    outcomes = []
    reads = []
    for kind, lo, hi, payload in timeline:
        if kind == "release":
            held = None
            continue
        if kind == "reader":
            if held is not None:
                held["read_by"] = "reader"
                held["released"] = (lo, hi)
                held["overrun"] = overrun
                held = None
            continue
        if kind == "read":
            reads.append({"lo": lo, "hi": hi, "result": latest, "held": held is not None,
                          "overrun": overrun})
            if payload:
                held = None
            continue
        entry = dict(payload)
        if held is not None:
            overrun = min(COUNTER_MAX, overrun + 1)
            entry.update(loaded=False, overrun=overrun, read_by=None)
            outcomes.append(entry)
            continue
        entry.update(loaded=True, overrun=overrun, read_by=None)
        outcomes.append(entry)
        latest = entry
        if reader_on(lo) and reader_on(hi + reader_bound):
            entry["read_by"] = "reader"
            entry["released"] = (lo, hi + reader_bound)
        elif reader_on(lo) or reader_on(hi + reader_bound):
            raise ValueError("the testbench's reader turns on or off near the window closing at "
                             "%d..%d" % (lo, hi))
        else:
            held = entry
    # The reader must have released a result before the next window closes. Frame starts
    # leave the slot map at nearly the same point of their frames, so two closes are placed
    # against each other more closely than each against the script.
    for number, entry in enumerate(outcomes):
        if entry.get("read_by") != "reader":
            continue
        for later in outcomes[number + 1:]:
            spacing = later["cycle"][0] - entry["cycle"][1]
            if "base" in later and "base" in entry:
                spacing = max(spacing, later["base"] - entry["base"] - EMIT_JITTER)
            if spacing <= reader_bound:
                raise ValueError("the window closing at %d..%d comes before the reader has "
                                 "released the one closing at %d..%d" %
                                 tuple(list(later["cycle"]) + list(entry["cycle"])))
            break
    return outcomes, reads


# The hook from abq_model
def segment_events(script):
    """Script events after the last reset, RESTART writes included."""
    events = script.events
    start = 0
    for index, event in enumerate(events):
        if event.kind == "reset":
            start = index + 1
    return events[start:]


def reset_address(script):
    """DECOY_TBL_ADDR at the start of the last segment: 1 when the testbench's first access
    after that reset was a DECOY_TBL_DATA read, which is served because ENABLE is 0."""
    access = False
    address = 0
    for event in script.events:
        if event.kind == "decoy" and event.key == "reset_access":
            access = bool(event.value)
        elif event.kind == "reset":
            address = 1 if access else 0
    return address


def table_history(events, committed_enable, written_enable, address=0):
    """Snapshots of the class table after every served DECOY_TBL_DATA write, as (lo, hi,
    table), and a check that every access is served or refused as the case expects.
    committed_enable(lo, hi): ENABLE committed for the records entering the unit then, None
    when it changes inside. written_enable(event): DECOY_CTRL.ENABLE as written then."""
    table = [0] * TABLE_DEPTH
    history = [(None, None, list(table))]
    touched = [False] * (TABLE_DEPTH // ENTRIES_PER_WORD)
    for event in events:
        if event.kind == "write" and event.name == "DECOY_TBL_ADDR" and not event.error:
            address = event.value & 0xFFF
            continue
        if not (event.kind == "write" and event.name == "DECOY_TBL_DATA" or
                event.kind == "decoy_read"):
            continue
        written, running = written_enable(event)
        counting = committed_enable(event.lo, event.hi, written) if running else written
        if counting is None and not written:
            raise ValueError("DECOY_TBL_DATA access at cycles %d..%d meets a commit of ENABLE" %
                             (event.lo, event.hi))
        refused = bool(written or counting)
        if refused != bool(event.error):
            raise ValueError("DECOY_TBL_DATA %s at cycles %d..%d is %s" % (
                "read" if event.kind == "decoy_read" else "write", event.lo, event.hi,
                "refused" if refused else "served"))
        if refused:
            continue
        if event.kind == "write":
            entries = unpack_word(event.value)
            table[ENTRIES_PER_WORD * address:ENTRIES_PER_WORD * (address + 1)] = entries
            touched[address] = True
            history.append((event.lo, event.hi, list(table)))
        address = (address + 1) & 0xFFF
    return history, touched


def apply(case, expected, records, groups, script):
    """Predict every decoy result of the case and keep it for the check."""
    import datapath

    try:
        _apply(case, expected, records, groups, script)
    except ValueError as error:
        raise datapath.CaseError("decoy model: %s" % error)


def _apply(case, expected, records, groups, script):
    import datapath

    if not selftest():
        raise ValueError("the decoy model fails its self-check")
    if getattr(expected, "loop_rows", None) is not None:
        return _apply_loop(case, expected, script)
    segment = expected.segment
    events = segment_events(script)
    writes = [e for e in events if e.kind == "write" and not e.error]
    run = segment.timeline("RUN", lambda w: w & 1)
    rises = [(lo, hi) for lo, hi, old, new in run.changes() if new == 1]
    falls = [(lo, hi) for lo, hi, old, new in run.changes() if new == 0]
    ctrl = segment.timeline("DECOY_CTRL")
    cfg = segment.timeline("DECOY_CFG")
    restarts = [(e.lo, e.hi) for e in writes if e.name == "SERVO_CTRL" and (e.value >> 1) & 1]
    frame_items = [item for item in records if item["kind"] == "frame"]
    for item in frame_items:
        if item["optional"]:
            raise ValueError("frame start of frame %d at cycle %d may or may not be sent" %
                             (item["frame"], item["cycle"]))

    def run_of(item):
        return sum(1 for lo, hi in rises if lo <= item["cycle"])

    def commit_of(item):
        window = item.get("commit")
        if window is None:
            raise ValueError("frame start at cycle %d has no commit point" % item["cycle"])
        return tuple(window)

    # ENABLE committed for the records entering the unit, over a window of cycles
    def committed_enable(lo, hi, written):
        earlier = [item for item in frame_items if commit_of(item)[1] < lo]
        meeting = [item for item in frame_items
                   if commit_of(item)[0] <= hi and commit_of(item)[1] >= lo]
        rise = max([r for r in rises if r[1] < lo], default=None)
        if earlier and (rise is None or commit_of(earlier[-1])[0] > rise[1]):
            value = ctrl.value(*commit_of(earlier[-1])) & 1
        elif rise is not None:
            value = ctrl.value(*rise) & 1
        else:
            value = 0
        for item in meeting:
            if ctrl.value(*commit_of(item)) & 1 != value:
                return None
        return value

    # ENABLE and RUN as written before each access; the accesses come one after another, and
    # while RUN = 0 the setting is taken at once
    current = {"DECOY_CTRL": RESET_CTRL, "RUN": 0}
    written_at = {}
    for event in events:
        if event.kind == "write" and event.name in current and not event.error:
            current[event.name] = event.value
        if event.kind == "decoy_read" or event.kind == "write" and event.name == "DECOY_TBL_DATA":
            written_at[id(event)] = (current["DECOY_CTRL"] & 1, current["RUN"] & 1)
    history, touched = table_history(events, committed_enable,
                                     lambda event: written_at[id(event)], reset_address(script))

    def table_at(window):
        table = history[0][2]
        for lo, hi, snapshot in history[1:]:
            if hi < window[0]:
                table = snapshot
            elif lo <= window[1]:
                raise ValueError("a table write at %d..%d meets the commit at %d..%d" %
                                 ((lo, hi) + window))
        return table

    settings_cache = {}

    def settings_for(tally):
        window = tally.commit
        if window not in settings_cache:
            what = " for the frame committed at cycles %d..%d" % window
            settings_cache[window] = settings_of(ctrl.value(window[0], window[1], what),
                                                 cfg.value(window[0], window[1], what))
        return settings_cache[window]

    length = int(expected.meta["frame_length"])
    tables = {}

    def table_of(tally):
        if tally.commit not in tables:
            config = settings_for(tally)
            if not config.enable:
                tables[tally.commit] = None
            else:
                table = table_at(tally.commit)
                words = -(-length // ENTRIES_PER_WORD)
                if not all(touched[:words]):
                    raise ValueError("a frame is counted before every table entry below LEN "
                                     "is written")
                tables[tally.commit] = table
        return tables[tally.commit]

    tallies, loose = frame_tallies(records, groups, table_of, run_of, restarts)
    by_position = {tally.position: tally for tally in tallies}
    changes = [e for e in writes if e.name in CHANGE_REGISTERS]

    def change_at(tally):
        opening = tally.commit
        closing = commit_of(records[tally.end[4]])
        found = False
        for event in changes:
            if event.hi < opening[0] or event.lo > closing[1]:
                continue
            if event.lo > opening[1] and event.hi < closing[0]:
                found = True
                continue
            raise ValueError("%s written at cycles %d..%d next to a commit at %d..%d or %d..%d" %
                             ((event.name, event.lo, event.hi) + opening + closing))
        return found

    def close_window(tally):
        cycle = tally.end[3]
        return (cycle + datapath.LATENCY_MIN + CLOSE_DELAY,
                cycle + datapath.LATENCY_MAX + 1 + CLOSE_DELAY, cycle)

    def run_end_window(tally):
        fall = min([f for f in falls if f[1] >= tally.cycle], default=None)
        if fall is None:
            raise ValueError("the run of frame %d never ends in the script" % tally.frame)
        return (fall[0] + CLOSE_DELAY, fall[1] + RUN_FALL_SLACK + CLOSE_DELAY, fall[0])

    verdicts = {}
    walk = getattr(expected, "fsync_walk", None)
    if walk is not None:
        for window in walk.windows:
            verdicts[window["frame"]] = (window["first"],
                                         not window["step"] and not window["bad"])
    closes, reasons = judge(tallies, settings_for, change_at, verdicts, close_window,
                            run_end_window)

    # What the testbench does with the results
    actions = []
    reader = []
    sweeps = []
    # The testbench's own settings outlast a reset of the block
    for event in script.events:
        if event.kind == "decoy" and event.key == "enable":
            reader.append((event.lo, event.hi, bool(event.value)))
    for event in events:
        if event.kind == "write" and event.name == "DECOY_RELEASE" and not event.error and \
                event.value & 1:
            actions.append(("release", event.lo, event.hi, True))
        elif event.kind == "decoy" and event.key == "read":
            actions.append(("read", event.lo, event.hi, bool(event.value)))
        elif event.kind == "decoy" and event.key == "sweep":
            sweeps.append((event.lo, event.hi))
    poll = max([e.value for e in script.events if e.kind == "decoy" and e.key == "poll_interval"],
               default=16)
    bound = poll + READER_SLACK

    def reader_on(cycle):
        state = False
        for lo, hi, value in reader:
            if hi < cycle:
                state = value
            elif lo <= cycle:
                raise ValueError("the reader turns %s at %d..%d, next to cycle %d" %
                                 ("on" if value else "off", lo, hi, cycle))
        return state

    checked = [c for c in closes if not any(lo <= c["cycle"][1] and hi >= c["cycle"][0]
                                            for lo, hi in sweeps)]
    after_sweep = [c for c in closes if sweeps and c["cycle"][0] > sweeps[0][0]]
    starts = [(lo, hi) for lo, hi, value in reader if value]
    outcomes, reads = results([c for c in checked if c not in after_sweep], actions, reader_on,
                              bound, starts)

    irq_log = any(e.kind == "decoy" and e.key == "irq_log" and e.value for e in script.events)
    if irq_log and any(o.get("read_by") != "reader" for o in outcomes):
        raise ValueError("the interrupt check needs the reader to take every result")
    expected.decoy = decoy_summary(tallies, reasons, loose, closes, outcomes, reads, irq_log,
                                   bool(sweeps), verdicts)
    expected.meta["decoy"] = "%d results, %d lost" % (
        sum(1 for o in outcomes if o["loaded"]), sum(1 for o in outcomes if not o["loaded"]))
    expected.meta["decoy_expected"] = "decoy_expected.json"
    _ = by_position
    print("decoy model: %d frames, %d whole, %d closes, %d results" % (
        len(tallies), sum(1 for r in reasons if r is None), len(closes),
        sum(1 for o in outcomes if o["loaded"])))


RESET_CTRL = 0x2


def apply_outside_frames(expected, items, script):
    """Runs that hold no frame start, as the RUN = 0 sweep places them: every record
    belongs to no frame, so the counters must give no result however the records fall."""
    starts = [item for item in items if item["kind"] == "frame"]
    if starts:
        raise ValueError("the sweep's runs hold %d frame starts" % len(starts))
    events = segment_events(script)
    for event in events:
        if event.kind == "decoy_read" or event.kind == "write" and event.name == "DECOY_TBL_DATA":
            if event.error:
                raise ValueError("the sweep expects every table access to be served")
    summary = {"frames": [], "loose": {"records": sum(1 for i in items if i["kind"] == "det"),
                                       "groups": 0},
               "closes": [], "outcomes": [], "reads": [], "sweep": False, "verdicts": {}}
    expected.decoy = summary
    expected.meta["decoy"] = "0 results, 0 lost"
    expected.meta["decoy_expected"] = "decoy_expected.json"
    print("decoy model: no frame start inside a run, so no result")


def decoy_summary(tallies, reasons, loose, closes, outcomes, reads, irq_log, sweep, verdicts):
    """The expected decoy results and the frames behind them, as the checker reads them."""
    return {
        "irq_log": irq_log,
        "frames": [{"frame": t.frame, "cycle": t.cycle, "reason": r, "counts": t.counts(),
                    "records": t.records, "groups": t.groups,
                    "end": None if t.end is None else t.end[0]}
                   for t, r in zip(tallies, reasons)],
        "loose": {"records": loose.records, "groups": loose.groups},
        "closes": closes,
        "outcomes": outcomes,
        "reads": reads,
        "sweep": sweep,
        "verdicts": {str(k): v for k, v in verdicts.items()},
    }


def table_outside_runs(events, script, expected):
    """The table as written while RUN = 0, which a run with a fixed table needs, and LEN."""
    current = {"DECOY_CTRL": RESET_CTRL, "RUN": 0}
    written_at = {}
    for event in events:
        if event.kind == "write" and event.name in current and not event.error:
            current[event.name] = event.value
        if event.kind == "decoy_read" or event.kind == "write" and event.name == "DECOY_TBL_DATA":
            if current["RUN"] & 1:
                raise ValueError("table access during a run")
            written_at[id(event)] = (current["DECOY_CTRL"] & 1, 0)
    history, touched = table_history(events, lambda lo, hi, written: written,
                                     lambda event: written_at[id(event)], reset_address(script))
    length = int(expected.meta["frame_length"])
    if not all(touched[:-(-length // ENTRIES_PER_WORD)]):
        raise ValueError("the table is not written below LEN")
    return history, length


def apply_runs(expected, variants, script):
    """Runs of the RUN = 0 sweep that hold whole frames. The sweep's model gives the records,
    frame starts and groups of each run under every distance K of RUN's fall from a port
    cycle. The frames are placed so that the results are the same under every K; the
    settings and the table stay fixed over the sweep."""
    import datapath

    events = segment_events(script)
    writes = [e for e in events if e.kind == "write" and not e.error]
    runs_at = sorted((e.lo - 1, e.value & 1) for e in writes if e.name == "RUN")
    rises = [cycle for cycle, value in runs_at if value]
    falls = [cycle for cycle, value in runs_at if not value]
    if not rises:
        raise ValueError("the sweep holds no run")
    late = [e for e in writes if e.name in CHANGE_REGISTERS and e.name != "SIFT_CTRL" and
            e.hi >= rises[0]]
    if late:
        raise ValueError("%s written during the sweep" % late[0].name)
    for rise, fall in zip(rises, falls):
        inside = [e for e in writes if e.name in CHANGE_REGISTERS and rise <= e.lo - 1 <= fall]
        if inside:
            raise ValueError("%s written inside the run at %d" % (inside[0].name, rise))
    values = {"DECOY_CTRL": RESET_CTRL, "DECOY_CFG": 1}
    for event in writes:
        if event.name in values:
            values[event.name] = event.value
    config = settings_of(values["DECOY_CTRL"], values["DECOY_CFG"])
    if not config.enable or config.qualify:
        raise ValueError("the sweep's runs count with ENABLE set and QUALIFY clear")
    history, length = table_outside_runs(events, script, expected)
    table = history[-1][2]

    def run_of(item):
        return bisect.bisect_right(rises, item["cycle"])

    def close_window(tally):
        cycle = tally.end[3]
        return (cycle + datapath.LATENCY_MIN + CLOSE_DELAY,
                cycle + datapath.LATENCY_MAX + 1 + CLOSE_DELAY, cycle)

    def run_end_window(tally):
        fall = min([f for f in falls if f >= tally.cycle], default=None)
        if fall is None:
            raise ValueError("the run of frame %d never ends" % tally.frame)
        return (fall + CLOSE_DELAY, fall + RUN_FALL_SLACK + CLOSE_DELAY, fall)

    chosen = None
    for variant in variants:
        result = variant["result"]
        tallies, loose = frame_tallies(result.members, result.groups, lambda tally: table,
                                       run_of)
        closes, reasons = judge(tallies, lambda tally: config, lambda tally: False, {},
                                close_window, run_end_window)
        key = [(c["first"], c["frames"], c["counts"]) for c in closes if c["frames"]]
        if chosen is None:
            chosen = (key, tallies, loose, closes, reasons)
        elif key != chosen[0]:
            raise ValueError("the results depend on the cycle of RUN's fall (K %s against %s)" %
                             (variant["k"], variants[0]["k"]))
    _, tallies, loose, closes, reasons = chosen
    actions = [("read", e.lo, e.hi, bool(e.value)) for e in events
               if e.kind == "decoy" and e.key == "read"]
    if any(e.kind == "decoy" and e.key == "enable" and e.value for e in script.events):
        raise ValueError("the sweep reads each result in the script, with the reader off")
    outcomes, reads = results(closes, actions, lambda cycle: False, 0)
    expected.decoy = decoy_summary(tallies, reasons, loose, closes, outcomes, reads, False, False,
                                   {})
    expected.meta["decoy"] = "%d results, %d lost" % (
        sum(1 for o in outcomes if o["loaded"]), sum(1 for o in outcomes if not o["loaded"]))
    expected.meta["decoy_expected"] = "decoy_expected.json"
    print("decoy model: %d runs, %d frames, %d whole, %d results, the same under every K" % (
        len(rises), len(tallies), sum(1 for r in reasons if r is None),
        sum(1 for o in outcomes if o["loaded"])))


def _apply_loop(case, expected, script):
    """Closed loop: the record model places records on the slot grid only within the tracking
    bound, so the slot of a record is not known exactly. The counters are then checked
    against the records the host read, by the same rules: settings fixed for the run, one
    run, no sifting, QUALIFY clear and the reader on."""
    events = segment_events(script)
    writes = [e for e in events if e.kind == "write" and not e.error]
    if any(e.name.startswith("SIFT_") for e in writes):
        raise ValueError("the closed-loop decoy check reads records, so sifting stays off")
    runs_started = [e for e in writes if e.name == "RUN" and e.value & 1]
    if len(runs_started) != 1 or any(e.name == "RUN" and not e.value & 1 for e in writes):
        raise ValueError("the closed-loop decoy check takes one run that the testbench ends")
    start = runs_started[0]
    late = [e for e in writes if e.name in CHANGE_REGISTERS and e.hi >= start.lo]
    if late:
        raise ValueError("%s written during the run" % late[0].name)
    values = {"DECOY_CTRL": RESET_CTRL, "DECOY_CFG": 1}
    for event in writes:
        if event.name in values:
            values[event.name] = event.value
    config = settings_of(values["DECOY_CTRL"], values["DECOY_CFG"])
    if not config.enable:
        raise ValueError("the closed-loop decoy check runs with ENABLE set")
    # With QUALIFY set frames are taken only by frame sync's verdicts. Tracking judges its
    # windows from the records it takes, which are the records the host reads, so the check
    # follows tracking over them from each realignment frame start.
    tracking = None
    enables = [e for e in writes if e.name == "FS_CTRL" and e.value & 1]
    if enables:
        tracking = tracking_settings(writes, enables)
    history, length = table_outside_runs(events, script, expected)
    if not any(e.kind == "decoy" and e.key == "enable" and e.value for e in script.events):
        raise ValueError("the closed-loop decoy check needs the reader on")
    expected.decoy = {"derive": True, "frames_cfg": config.frames, "qualify": config.qualify,
                      "table": pack_table(history[-1][2][:length]), "length": length,
                      "tracking": tracking,
                      "expect_verdicts": list(case.get("decoy_expect", {}).get("verdicts", []))}
    expected.meta["decoy"] = "checked against the records read"
    print("decoy model: closed loop, results checked against the records the host reads")


def tracking_settings(writes, enables):
    """Frame sync's settings for tracking, fixed from its ENABLE write on."""
    from registers import RESET_VALUES, field

    if len(enables) != 1:
        raise ValueError("the closed-loop decoy check sets FS_CTRL.ENABLE once")
    names = ["FS_CTRL", "FS_TEST", "FS_TRACK", "FRAME_CFG"] + ["MARKER%d" % n for n in range(32)]
    late = [e for e in writes if e.name in names and e.lo > enables[0].lo]
    if late:
        raise ValueError("%s written after frame sync is enabled" % late[0].name)
    values = {name: RESET_VALUES.get(name, 0) for name in names}
    for event in writes:
        if event.name in values:
            values[event.name] = event.value
    if field("FS_CTRL", values["FS_CTRL"], "ALL_OFFSETS"):
        raise ValueError("the closed-loop decoy check follows pilot-aligned frame sync")
    marker_len = field("FRAME_CFG", values["FRAME_CFG"], "MARKER_LEN")
    bits = [(values["MARKER%d" % (j // 32)] >> (j % 32)) & 1 for j in range(marker_len)]
    return {"marker": bits, "marker_len": marker_len,
            "accumulate": max(1, field("FS_CTRL", values["FS_CTRL"], "ACCUMULATE")),
            "min_peak": field("FS_TEST", values["FS_TEST"], "MIN_PEAK"),
            "window": max(1, field("FS_TRACK", values["FS_TRACK"], "WINDOW")),
            "bad": max(1, field("FS_TRACK", values["FS_TRACK"], "BAD"))}


def track_records(records, settings):
    """Frame sync's tracking over the records it takes, from each realignment frame start:
    the verdict of every window as {closing frame: (first frame, good)}, each window as
    (first, closing, verdict name) in order, and what disagrees with the realignments the
    records show. Tracking stops at a slip or at the BAD-th bad window in a row, and starts
    again at the next realignment frame start."""
    import frames

    weights = [1 if bit else -1 for bit in settings["marker"]]
    marker_len = settings["marker_len"]
    cfg = {"min_peak": settings["min_peak"], "window": settings["window"],
           "accumulate": settings["accumulate"]}
    shifts = (-2, -1, 0, 1, 2)
    verdicts = {}
    windows = []
    tracking = False
    first = None
    sums = dict.fromkeys(shifts, 0)
    count = 0
    frames_seen = 0
    bad_run = 0
    problems = []
    waiting = None
    for item in records:
        if item["kind"] == "frame":
            word = item["words"][0]
            if (word >> 58) & 1:
                if tracking:
                    problems.append("frame %d is a realignment, but no window slipped or lost "
                                    "lock before it" % item["frame"])
                waiting = None
                tracking = True
                first = item["frame"]
                sums = dict.fromkeys(shifts, 0)
                count = frames_seen = bad_run = 0
                continue
            if not tracking:
                continue
            frames_seen += 1
            if frames_seen < settings["window"]:
                continue
            step, bad = frames.window_decision(sums, count, cfg)
            name = "slip%+d" % step if step else "bad" if bad else "good"
            verdicts[item["frame"]] = (first, not step and not bad)
            windows.append((first, item["frame"], name))
            first = item["frame"]
            sums = dict.fromkeys(shifts, 0)
            count = frames_seen = 0
            if step:
                tracking = False
                waiting = item["frame"]
            elif bad:
                bad_run += 1
                if bad_run == settings["bad"]:
                    tracking = False
            else:
                bad_run = 0
            continue
        word = item["words"][0]
        if not tracking or not (word >> 59) & 1 or (word >> 56) & 1:
            continue
        slot = (word >> 28) & 0xFFFF
        for shift in shifts:
            position = slot - shift
            sums[shift] += weights[position] if 0 <= position < marker_len else 0
        if slot < marker_len:
            count += 1
    if waiting is not None and records and records[-1]["kind"] == "frame" and \
            records[-1]["frame"] > waiting + 2:
        problems.append("the slip at frame %d is never realigned" % waiting)
    return verdicts, windows, problems


def derive(summary, words):
    """Results of one run from the records the host read, for the closed-loop check."""
    table = []
    for word in summary["table"]:
        table += unpack_word(word)
    records = []
    frame = None
    index = 0
    while index < len(words):
        word = words[index]
        code = word >> 60
        if code == CODE_FRAME:
            frame = word & FRAME_MASK
            records.append({"kind": "frame", "frame": frame, "cycle": index, "optional": False,
                            "commit": (index, index), "words": [word, words[index + 1]]})
            index += 2
            continue
        if code <= 7:
            low = word & 0xFFFFFFF
            number = frame if frame is not None and frame & 0xFFFFFFF == low else None
            if number is None:
                # A record of a frame whose start the run did not carry
                number = -1 - index
            records.append({"kind": "det", "frame": number, "cycle": index, "optional": False,
                            "words": [word]})
        else:
            raise ValueError("ring word %d is neither a record nor a frame start" % index)
        index += 1
    opened = False
    for item in records:
        if item["kind"] == "frame":
            opened = True
        elif not opened or item["frame"] < 0:
            item["loose"] = True
    records = [r for r in records if not r.get("loose")]
    config = Settings(enable=1, qualify=summary.get("qualify", 0), frames=summary["frames_cfg"])
    tallies, _ = frame_tallies(records, [], lambda tally: table, lambda item: 0)
    verdicts, windows, problems = {}, [], []
    if summary.get("tracking"):
        verdicts, windows, problems = track_records(records, summary["tracking"])
    closes, reasons = judge(tallies, lambda tally: config, lambda tally: False, verdicts,
                            lambda tally: (0, 0, 0), lambda tally: (0, 0, 0))
    return [c for c in closes if c["frames"]], tallies, reasons, windows, problems


def write(out_dir, summary):
    import json
    import os

    with open(os.path.join(out_dir, "decoy_expected.json"), "w") as handle:
        json.dump(summary, handle, indent=1, sort_keys=True)


# The check of a run
IRQ_DECOY_DONE = 17
IRQ_DECOY_OVERRUN = 18
# irq rises this many cycles after the closing cycle, and a release acts this many after
# its setup cycle
IRQ_AFTER_CLOSE = 3
RELEASE_AFTER_SETUP = 2


def parse_result(text):
    parts = text.split()
    values = [int(v, 16) for v in parts[4:]]
    return {"label": parts[1], "start": int(parts[2]), "release": int(parts[3]),
            "stat": values[0], "frames": values[1], "first": values[2] | (values[3] & 0xFFFF) << 32,
            "overrun": values[4], "counts": values[5:5 + NUM_COUNTS]}


def describe(result):
    return "first %d, %d frames, overrun %d, counts %s" % (
        result["first"], result["frames"], result["overrun"],
        " ".join(str(c) for c in result["counts"]))


def compare(seen, wanted, what, failures, check_overrun=True):
    problems = []
    if seen["first"] != wanted["first"]:
        problems.append("first frame %d, the model's %d" % (seen["first"], wanted["first"]))
    if seen["frames"] != wanted["frames"]:
        problems.append("%d frames, the model's %d" % (seen["frames"], wanted["frames"]))
    if seen["counts"] != wanted["counts"]:
        names = [COUNT_NAMES[n] for n in range(NUM_COUNTS)
                 if seen["counts"][n] != wanted["counts"][n]]
        problems.append("counts differ in %s" % " ".join(names))
    if check_overrun and seen["overrun"] != wanted["overrun"]:
        problems.append("DECOY_OVERRUN %d, the model's %d" % (seen["overrun"], wanted["overrun"]))
    status = "ok" if not problems else "MISMATCH"
    print("  %s: seen %s  %s" % (what, describe(seen), status))
    if problems:
        print("  %s: model %s" % (what, describe(wanted)))
        failures.append("%s: %s" % (what, ", ".join(problems)))


def check(out_dir):
    import json
    import os

    from checker import read_seen

    failures = []
    with open(os.path.join(out_dir, "decoy_expected.json")) as handle:
        summary = json.load(handle)
    entries = read_seen(out_dir)
    start = 0
    for index, entry in enumerate(entries):
        if entry[0] == "event" and entry[1].split()[0] == "reset":
            start = index + 1
    events = [entry[1] for entry in entries[start:] if entry[0] == "event"]
    seen = [parse_result(text) for text in events if text.split()[0] == "decoy_result"]
    if summary.get("derive"):
        return check_derived(summary, entries[start:], seen)
    print("decoy frames of the model:")
    reasons = {}
    for frame in summary["frames"]:
        reasons[frame["reason"] or "whole"] = reasons.get(frame["reason"] or "whole", 0) + 1
    print("  %s" % ", ".join("%s %d" % item for item in sorted(reasons.items())))
    print("decoy windows of the model: %d closes" % len(summary["closes"]))
    for close in summary["closes"]:
        if close["frames"]:
            print("  %-24s at %d..%d: first %d, %d frames" % (
                close["reason"], close["cycle"][0], close["cycle"][1], close["first"],
                close["frames"]))

    print("results taken by the reader:")
    polled = [r for r in seen if r["label"] == "poll"]
    wanted = [o for o in summary["outcomes"] if o.get("read_by") == "reader"]
    for number in range(max(len(polled), len(wanted))):
        if number >= len(polled):
            failures.append("result %d (first %d) was not read" % (number, wanted[number]["first"]))
            continue
        if number >= len(wanted):
            failures.append("result %d read beyond the model's %d: %s" %
                            (number, len(wanted), describe(polled[number])))
            continue
        if not polled[number]["stat"] & 1:
            failures.append("result %d read with HELD clear" % number)
        compare(polled[number], wanted[number], "result %d" % number, failures)
    lost = [o for o in summary["outcomes"] if not o["loaded"]]
    if lost:
        print("windows the model loses to an overrun: %s" %
              " ".join("%d+%d" % (o["first"], o["frames"]) for o in lost))

    print("results read by the script:")
    scripted = [r for r in seen if r["label"] == "script"]
    if len(scripted) != len(summary["reads"]):
        failures.append("%d script reads of the result, the model has %d" %
                        (len(scripted), len(summary["reads"])))
    for number, (got, read) in enumerate(zip(scripted, summary["reads"])):
        held = bool(got["stat"] & 1)
        if held != read["held"]:
            failures.append("script read %d sees HELD %d, the model %d" %
                            (number, held, read["held"]))
        result = read["result"]
        if result is None:
            result = {"first": 0, "frames": 0, "counts": [0] * NUM_COUNTS}
        wanted_read = dict(result, overrun=read["overrun"])
        compare(got, wanted_read, "script read %d" % number, failures)

    if summary["sweep"]:
        failures += check_sweep(events, summary)
    if summary.get("irq_log"):
        failures += check_irq(events, summary)
    for failure in failures:
        print("FAIL: " + failure)
    ok = not failures
    print("DECOY CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok


def check_derived(summary, entries, seen):
    failures = []
    words = [entry[1] for entry in entries if entry[0] == "word"]
    if any(word >> 60 == 0xE for word in words):
        failures.append("the ring holds drop markers, so its records are not every record")
    wanted, tallies, reasons, windows, problems = derive(summary, words)
    failures += problems
    counted = {}
    for reason in reasons:
        counted[reason or "whole"] = counted.get(reason or "whole", 0) + 1
    print("decoy frames in the records read: %s" % ", ".join("%s %d" % item
                                                           for item in sorted(counted.items())))
    if summary.get("qualify") and not counted.get("whole"):
        failures.append("no whole frame in the records read, so QUALIFY has nothing to refuse")
    if summary.get("tracking"):
        names = {}
        for first, closing, name in windows:
            names[name] = names.get(name, 0) + 1
        print("tracking windows of frame sync over the records read: %s" %
              (", ".join("%s %d" % item for item in sorted(names.items())) or "none"))
        for first, closing, name in windows:
            print("  frames %d to %d: %s" % (first, closing - 1, name))
        for name in summary.get("expect_verdicts", []):
            if not any(window[2].startswith(name) for window in windows):
                failures.append("no %s tracking window in the records read" % name)
        print("results the records give:")
        for result in wanted:
            print("  %-20s first %d, %d frames" % (result["reason"], result["first"],
                                                   result["frames"]))
        if not wanted:
            failures.append("no window of frames accepted by frame sync")
    polled = [r for r in seen if r["label"] == "poll"]
    for number in range(max(len(polled), len(wanted))):
        if number >= len(polled):
            failures.append("result %d (first %d) was not read" % (number, wanted[number]["first"]))
        elif number >= len(wanted):
            failures.append("result %d read beyond the %d the records give" % (number, len(wanted)))
        else:
            compare(polled[number], dict(wanted[number], overrun=0), "result %d" % number,
                    failures)
    for failure in failures:
        print("FAIL: " + failure)
    ok = not failures
    print("DECOY CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok


def check_irq(events, summary):
    """Each rise of irq against the closing cycle of its result. Only DECOY_DONE is enabled
    and the reader clears it with each release, so every loaded window gives one rise."""
    failures = []
    rises = [int(text.split()[1]) for text in events if text.split()[0] == "decoy_irq"]
    loaded = [o for o in summary["outcomes"] if o["loaded"]]
    print("irq rises against the closing cycles of the model:")
    if len(rises) != len(loaded):
        failures.append("%d rises of irq for %d results" % (len(rises), len(loaded)))
    for number, (rise, outcome) in enumerate(zip(rises, loaded)):
        lo, hi = (cycle + IRQ_AFTER_CLOSE for cycle in outcome["cycle"])
        ok = lo <= rise <= hi
        print("  result %d (%s, first %d): irq at %d, the model's %d..%d  %s" % (
            number, outcome["reason"], outcome["first"], rise, lo, hi, "ok" if ok else "LATE"
            if rise > hi else "EARLY"))
        if not ok:
            failures.append("result %d: irq rises at %d, outside %d..%d" % (number, rise, lo, hi))
    return failures


def check_sweep(events, summary):
    """Each round of the close-cycle sweep against the rule: a release that acts in or before
    the closing cycle frees the held result first, a later one loses the window."""
    failures = []
    by_first = {c["first"]: c for c in summary["closes"] if c["frames"]}
    relations = {"before": 0, "in": 0, "after": 0}
    rounds = [text.split() for text in events if text.split()[0] == "decoy_sweep"]
    results = [parse_result(text) for text in events
               if text.split()[0] == "decoy_result" and text.split()[1].startswith("sweep")]
    if len(results) != 2 * len(rounds):
        return ["%d sweep results for %d rounds" % (len(results), len(rounds))]
    print("close-cycle sweep:")
    for number, parts in enumerate(rounds):
        rise_c, release, cause = int(parts[4]), int(parts[5]), int(parts[6], 16)
        closing = rise_c - IRQ_AFTER_CLOSE
        acts = release + RELEASE_AFTER_SETUP
        relation = "before" if acts < closing else "in" if acts == closing else "after"
        relations[relation] += 1
        first_a, after_c = results[2 * number], results[2 * number + 1]
        loaded = acts <= closing
        wanted_first = first_a["first"] + 2 if loaded else first_a["first"]
        done = bool((cause >> IRQ_DECOY_DONE) & 1)
        lost = bool((cause >> IRQ_DECOY_OVERRUN) & 1)
        text = "  round %d: release acts at %d, closing cycle %d (%s): %s, result first %d" % (
            number, acts, closing, relation, "loaded" if done else "lost" if lost else "no cause",
            after_c["first"])
        print(text)
        if done != loaded or lost == loaded:
            failures.append("sweep round %d: release %s the closing cycle, causes %08x" %
                            (number, relation, cause))
        if after_c["first"] != wanted_first:
            failures.append("sweep round %d: result first %d after the release %s the closing "
                            "cycle, the rule gives %d" % (number, after_c["first"], relation,
                                                          wanted_first))
        for result in (first_a, after_c):
            model = by_first.get(result["first"])
            if model is None:
                failures.append("sweep round %d: no model window starts at frame %d" %
                                (number, result["first"]))
            else:
                compare(result, model, "sweep round %d" % number, failures, check_overrun=False)
    print("  releases before, in and after the closing cycle: %d, %d, %d" %
          (relations["before"], relations["in"], relations["after"]))
    if not relations["in"]:
        failures.append("no sweep round released in the closing cycle")
    return failures


def selftest():
    words = pack_table([1, 2, 3, 0] * 4 + [3] * 16)
    assert words == [0x39393939, 0xFFFFFFFF], ["%08x" % w for w in words]
    assert unpack_word(words[0])[:4] == [1, 2, 3, 0]
    table = [0, 1, 2, 3] * 4

    def det(frame, slot, covered=True):
        flags = 8 | (0 if covered else 1)
        return {"kind": "det", "frame": frame, "cycle": 0, "optional": False, "covered": covered,
                "words": [flags << 56 | slot << 28 | frame]}

    def start(frame, realign=False, cycle=0):
        return {"kind": "frame", "frame": frame, "cycle": cycle, "optional": False,
                "commit": (cycle, cycle + 1),
                "words": [CODE_FRAME << 60 | int(realign) << 58 | frame, CODE_FRAME << 60 | 1 << 59]}

    records = [det(4, 9), start(5, cycle=10), det(5, 1), det(5, 2), det(5, 2), det(5, 3, False),
               start(6, cycle=20), det(6, 0), start(7, True, cycle=30)]
    groups = [{"frame": 5, "slot": 1, "kind": "event", "basis": 1},
              {"frame": 5, "slot": 2, "kind": "squashed", "basis": 0},
              {"frame": 6, "slot": 3, "kind": "dropped", "basis": None},
              {"frame": 4, "slot": 9, "kind": "event", "basis": 0}]
    tallies, loose = frame_tallies(records, groups, lambda tally: table,
                                   lambda item: 0 if item["cycle"] < 25 else 1)
    assert [t.frame for t in tallies] == [5, 6, 7]
    assert loose.records == 1 and loose.groups == 1
    five, six, seven = tallies
    assert five.detect == [0, 1, 2, 0] and five.uncovered == 1, five
    assert five.events == [[0, 0, 1, 0], [0, 1, 0, 0]] and five.multi == [0, 0, 1, 0], five
    assert five.end[:3] == (6, False, False) and not five.run_fell
    assert six.multi == [0, 0, 0, 1] and six.run_fell and six.end is None
    assert seven.end is None and seven.realign and seven.run_fell

    # The specification's first worked example: a slip armed in frame 101, QUALIFY clear and
    # FRAMES = 3; the realignment frame start of 102 discards 101
    def tally(frame, realign_end=False, run_fell=False, end=True):
        item = Tally(frame=frame, position=frame, cycle=10 * frame, commit=(0, 0))
        item.detect = [frame, 0, 0, 0]
        if end:
            item.end = (frame + 1, realign_end, False, 10 * frame + 10, frame + 1)
        item.run_fell = run_fell
        return item

    three = Settings(enable=1, qualify=0, frames=3)
    qualified_two = Settings(enable=1, qualify=1, frames=2)
    frames = [tally(100), tally(101, realign_end=True), tally(102), tally(103), tally(104),
              tally(105, run_fell=True, end=False)]
    closes, reasons = judge(frames, lambda t: three, lambda t: False, {},
                            lambda t: (t.end[3], t.end[3], t.end[3]),
                            lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"], c["cycle"][0]) for c in closes if c["frames"]]
    assert loaded == [(100, 1, 1020), (102, 3, 1050)], loaded
    assert reasons[1] == "realign", reasons
    # The second: a RUN = 0 pulse in frame 202 with FRAMES = 8 closes the window at 2 frames
    eight = Settings(enable=1, qualify=0, frames=8)
    frames = [tally(200), tally(201), tally(202, run_fell=True), tally(203)]
    closes, reasons = judge(frames, lambda t: eight, lambda t: False, {},
                            lambda t: (t.end[3], t.end[3], t.end[3]),
                            lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"]) for c in closes if c["frames"]]
    assert loaded[0] == (200, 2), loaded
    assert reasons[2] == "run end" and closes[0]["reason"] == "run end", (reasons, closes)
    # The new run's window begins with frame 203
    frames[3].end = None
    frames[3].run_fell = True
    more = [tally(203), tally(204), tally(205, run_fell=True, end=False)]
    closes, _ = judge(frames[:3] + more, lambda t: eight, lambda t: False, {},
                      lambda t: (t.end[3], t.end[3], t.end[3]), lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"]) for c in closes if c["frames"]]
    assert loaded == [(200, 2), (203, 2)], loaded
    # The first example with QUALIFY set: the slipping tracking window goes with its frames
    # and the window closes with the tracking windows accepted before it
    slipping = Settings(enable=1, qualify=1, frames=6)
    frames = [tally(n) for n in range(100, 110)]
    verdicts = {102: (100, True), 104: (102, True), 106: (104, False), 108: (106, True),
                110: (108, True)}
    closes, _ = judge(frames, lambda t: slipping, lambda t: False, verdicts,
                      lambda t: (t.end[3], t.end[3], t.end[3]), lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"], c["reason"]) for c in closes if c["frames"]]
    assert loaded == [(100, 4, "bad verdict")], loaded
    # A stretch with no verdict: the 256th whole frame is discarded with the 255 before it,
    # and the next whole frame starts a new stretch that a verdict can take
    frames = [tally(n) for n in range(1000, 1260)]
    verdicts = {1258: (1256, True)}
    closes, reasons = judge(frames, lambda t: qualified_two, lambda t: False, verdicts,
                            lambda t: (t.end[3], t.end[3], t.end[3]),
                            lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"]) for c in closes if c["frames"]]
    assert loaded == [(1256, 2)], loaded
    assert reasons[255] == "no verdict" and reasons[256] is None, reasons[250:258]
    frames = [tally(n) for n in range(1000, 1260)]
    verdicts = {1257: (1255, True)}
    closes, _ = judge(frames, lambda t: qualified_two, lambda t: False, verdicts,
                      lambda t: (t.end[3], t.end[3], t.end[3]), lambda t: (999, 999, 999))
    assert not [c for c in closes if c["frames"]], closes
    # With QUALIFY set a good verdict takes its whole window, a bad one discards it
    qualified = Settings(enable=1, qualify=1, frames=2)
    frames = [tally(n) for n in range(10, 18)]
    verdicts = {12: (10, True), 14: (12, False), 16: (14, True), 18: (16, True)}
    closes, _ = judge(frames, lambda t: qualified, lambda t: False, verdicts,
                      lambda t: (t.end[3], t.end[3], t.end[3]), lambda t: (999, 999, 999))
    loaded = [(c["first"], c["frames"], c["reason"]) for c in closes if c["frames"]]
    assert loaded == [(10, 2, "full"), (14, 2, "full"), (16, 2, "full")], loaded
    print("decoy self-check passed")
    return True


if __name__ == "__main__":
    sys.exit(0 if selftest() else 1)
