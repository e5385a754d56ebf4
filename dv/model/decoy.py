"""Decoy-state counters: per-frame tallies from the model's records and closed groups, the
windows they make and the results firmware reads."""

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


def frame_tallies(records, groups, table_of, run_falls=(), restarts=()):
    """Per frame of the release stream, in stream order.

    records: the record stream before sifting (items of kind "det" and "frame").
    groups: closed groups of the sifting model, each with its frame, slot in frame of its first
    record, kind (event, squashed, dropped) and basis.
    table_of(tally): the class list in effect for that frame.
    run_falls: cycle windows (lo, hi) in which RUN fell at the slot map.
    restarts: cycle windows of epoch restarts.
    A frame opens at its own frame start; records before the first frame start of a run
    belong to none and are returned apart, as the tally with frame None."""
    tallies = []
    loose = Tally(frame=None, position=-1, cycle=-1, commit=None)
    current = None
    by_frame = {}
    falls = sorted(run_falls)
    for position, item in enumerate(records):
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
            tallies.append(current)
            by_frame.setdefault(item["frame"], []).append(current)
            continue
        if item["kind"] != "det":
            raise ValueError("unknown item kind %r" % item["kind"])
        tally = current if current is not None and current.frame == item["frame"] else None
        if tally is None:
            # A record of a frame whose start this run did not carry
            if current is not None and current.frame != item["frame"]:
                raise ValueError("record of frame %d inside frame %d" %
                                 (item["frame"], current.frame))
            tally = loose
        word = item["words"][0]
        tally.records += 1
        if word & (1 << 56):
            tally.unlocked_records += 1
        if not item.get("covered", not word & (1 << 56)):
            tally.uncovered += 1
            continue
        slot = (word >> 28) & 0xFFFF
        tally.detect[class_at(table_of(tally), slot)] += 1

    # RUN falls and restarts between a frame's start and its end make it broken. A fall
    # also ends the frame in progress, so a record after it opens nothing.
    for tally in tallies:
        end_cycle = tally.end[3] if tally.end is not None else None
        for lo, hi in falls:
            if hi >= tally.cycle and (end_cycle is None or lo <= end_cycle):
                tally.run_fell = True
        for lo, hi in restarts:
            if hi >= tally.cycle and (end_cycle is None or lo <= end_cycle):
                tally.restart = True
        if tally.run_fell and tally.end is not None:
            # The frame start that follows a fall opens a new frame, it does not close this one
            pass

    # Groups of the sifted stream, by their frame. A frame number can come twice only across
    # a RUN gap with no frame start between, which the stream never has.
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
    entry first, a multiple of 16."""
    result = []
    for step in steps:
        if step[0] != "decoy_table":
            result.append(step)
            continue
        spec, length = step[1], int(step[2])
        first = int(step[3]) if len(step) > 3 else 0
        classes = table_pattern(spec, length)
        result.append(["wr", "DECOY_TBL_ADDR", first])
        for word in pack_table(classes[first:]):
            result.append(["wr", "DECOY_TBL_DATA", "0x%08X" % word])
    return result


REGISTERS = ("DECOY_CTRL", "DECOY_CFG", "DECOY_TBL_ADDR", "DECOY_TBL_DATA", "DECOY_RELEASE")


def wanted(case, script):
    return "decoy" in case or any(e.kind == "write" and e.name in REGISTERS
                                  for e in script.events)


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
    tallies, loose = frame_tallies(records, groups, lambda tally: table, [(25, 26)])
    assert [t.frame for t in tallies] == [5, 6, 7]
    assert loose.records == 1 and loose.groups == 1
    five, six, seven = tallies
    assert five.detect == [0, 1, 2, 0] and five.uncovered == 1, five
    assert five.events == [[0, 0, 1, 0], [0, 1, 0, 0]] and five.multi == [0, 0, 1, 0], five
    assert five.end[:3] == (6, False, False) and not five.run_fell
    assert six.multi == [0, 0, 0, 1] and six.run_fell and six.end[1]
    assert seven.end is None and seven.realign
    print("decoy self-check passed")
    return True


if __name__ == "__main__":
    sys.exit(0 if selftest() else 1)
