"""Sifting in closed loop: sifted events placed on the transmitter's grid through holdovers and
lock losses."""

import math
import os

import abq_model
import checker
import datapath
import loopcheck
import runs
import sifting
from sift_cases import pulse_hits

STATE_OPEN_LOOP = 1
STATE_LOCKED = 4
FLAGGED_STATES = {3, 5, 6}
# A pulse whose phase on the record's own grid lies this close to a slot or window edge
# could land on either side of it, since tracking may move the grid by 25 ps (0.0625 slot)
EDGE_MARGIN = 0.08


def pattern_pulses(spec):
    """sift_pulses entries: the case's pattern repeated from first_slot, one step every
    spacing slots, up to last_slot."""
    pattern = spec["pattern"]
    spacing = int(spec["spacing_slots"])
    pulses = []
    slot = int(spec["first_slot"])
    step = 0
    while slot <= int(spec["last_slot"]):
        inputs, phase = pattern[step % len(pattern)]
        pulses.append([slot, inputs, phase])
        slot += spacing
        step += 1
    return pulses


def generate(case, case_path, out_dir):
    spec = case["sift_loop"]
    delays = runs.delays_of(case)
    case = dict(case)
    case["sift_pulses"] = pattern_pulses(spec)
    case["extra_hits"] = list(case.get("extra_hits", [])) + pulse_hits(case, delays)
    del case["sift_pulses"]
    found = {}

    def apply(expected, script):
        segment = expected.segment
        writes = [(e.lo, e.hi, e.value) for e in segment.writes if e.name == "SIFT_CTRL"]
        run = segment.timeline("RUN", lambda w: w & 1)
        rise = [lo for lo, hi, old, new in run.changes() if new == 1][0]
        values = {name: segment.timeline(name).value(rise) for name in sifting.REGISTERS}
        found["registers"] = values
        found["ctrl_writes"] = [w for w in writes if w[0] > rise]
        return None

    def count_reads(result, script, segment):
        return []

    saved = sifting.apply, sifting.count_reads, sifting.wanted
    sifting.apply, sifting.count_reads = apply, count_reads
    sifting.wanted = lambda case, script: True
    try:
        runs.run_core(case, case_path, out_dir)
    finally:
        sifting.apply, sifting.count_reads, sifting.wanted = saved

    rows = loopcheck.read_rows(out_dir)
    config = sifting.SiftConfig.from_registers(found["registers"])
    near = []
    for row in rows:
        kind = config.inputs[row["input"]][0]
        phase = row["ideal"] - math.floor(row["ideal"])
        edges = [0.0, 1.0]
        if kind == sifting.KIND_TIME_BIN:
            edges += [config.early[0] / 4096, config.early[1] / 4096, config.late[0] / 4096,
                      config.late[1] / 4096]
        elif kind == sifting.KIND_FIXED:
            edges += [config.accept[0] / 4096, config.accept[1] / 4096]
        if min(abs(phase - edge) for edge in edges) < EDGE_MARGIN:
            near.append(row)
    if near:
        raise datapath.CaseError("%d records lie near a slot or window edge, first at cycle %d" %
                                 (len(near), near[0]["port"]))
    runs.write_json(out_dir, "sift_loop.json", {
        "registers": found["registers"], "ctrl_writes": found["ctrl_writes"],
        "frame_cycles": int(spec["frame_cycles"])})
    runs.append_meta(out_dir, [("extension", "sift_loop")])
    print("  %d records, none within %.2f slot of an edge" % (len(rows), EDGE_MARGIN))
    return 0


# The check
def stream_walk(seen):
    """Frame starts as (index, number, state), sifted events as (index, frame, slot, basis,
    bit, multi) with the host's frame rule for one run, and raw records as (index, word)."""
    starts = []
    events = []
    raw = []
    held = []
    frame = None
    index = 0
    while index < len(seen):
        word = seen[index]
        code = word >> 60
        if code == sifting.CODE_FRAME and not (word >> 59) & 1 and index + 1 < len(seen):
            number = word & sifting.FRAME_MASK
            starts.append((index, number, (seen[index + 1] >> 56) & 7))
            for position, decoded in held:
                events += [(position, number - 1) + e for e in decoded]
            held = []
            frame = number
            index += 2
            continue
        if code == sifting.CODE_SIFT:
            _, decoded = sifting.decode_word(word)
            decoded = [(slot, basis, bit, multi) for slot, multi, basis, bit in decoded]
            if frame is None:
                held.append((index, decoded))
            else:
                events += [(index, frame) + e for e in decoded]
        elif code <= 7:
            raw.append((index, word))
        index += 1
    return starts, events, raw


def state_between(starts, first, last):
    """Locked, flagged or None for a stretch of the stream: the states of every frame start
    in it and of the one on each side."""
    states = []
    before = [s for s in starts if s[0] < first]
    if before:
        states.append(before[-1][2])
    states += [s[2] for s in starts if first <= s[0] <= last]
    after = [s for s in starts if s[0] > last]
    if after:
        states.append(after[0][2])
    if states and all(s == STATE_LOCKED for s in states):
        return "locked"
    if states and all(s in FLAGGED_STATES for s in states):
        return "flagged"
    return None


def check(out_dir):
    meta = checker.read_meta(os.path.join(out_dir, "expected_meta.txt"))
    info = runs.read_json(out_dir, "sift_loop.json")
    rows = loopcheck.read_rows(out_dir)
    seen = runs.seen_words(out_dir)
    regs = dict(runs.logged_registers(out_dir))
    events_log = runs.logged_events(out_dir)
    failures = []
    length = int(meta["frame_length"][0])
    config = sifting.SiftConfig.from_registers(info["registers"])
    for index, problem in checker.invariants(seen)[:10]:
        failures.append("invariant: seen word %d: %s" % (index, problem))
    if any(w >> 60 == sifting.CODE_DROP for w in seen):
        failures.append("a drop marker where none may occur")

    starts, seen_events, seen_raw = stream_walk(seen)
    for index, number, state in starts:
        unlocked = (seen[index] >> 56) & 1
        if unlocked != int(state not in (STATE_OPEN_LOOP, STATE_LOCKED)):
            failures.append("seen word %d: frame start flag %d with servo state %d" %
                            (index, unlocked, state))

    # DROP in force for a record: the setting before a SIFT_CTRL write, the new one a frame
    # after it, either in between
    ctrl = [(lo, hi, value) for lo, hi, value in info["ctrl_writes"]]
    frame_cycles = info["frame_cycles"]

    def drops_unlocked(port):
        value = info["registers"]["SIFT_CTRL"]
        for lo, hi, new in ctrl:
            if port >= hi + frame_cycles + datapath.LATENCY_MAX:
                value = new
            elif port > lo - datapath.LATENCY_MAX:
                old = (value >> 8) & sifting.DROP_UNLOCKED
                return old if old == (new >> 8) & sifting.DROP_UNLOCKED else None
        return (value >> 8) & sifting.DROP_UNLOCKED

    # Raw records: every one arrives, in order, and sets the grid alignment
    raw_rows = [r for r in rows if config.inputs[r["input"]][0] == sifting.KIND_RAW]
    sift_rows = [r for r in rows if config.inputs[r["input"]][0] in (sifting.KIND_FIXED,
                                                                       sifting.KIND_TIME_BIN)]
    mode_rows = [r for r in rows if config.inputs[r["input"]][0] == sifting.KIND_DROP]
    if len(raw_rows) != len(seen_raw):
        failures.append("%d raw records seen, the model has %d" % (len(seen_raw),
                                                                   len(raw_rows)))
    alignment = None
    raw_at = []
    flag_failures = []
    for row, (index, word) in zip(raw_rows, seen_raw):
        fields = loopcheck.fields(word)
        if fields["input"] != row["input"]:
            flag_failures.append("seen word %d: raw record of input %d, the model has input %d" %
                                 (index, fields["input"], row["input"]))
            break
        position = fields["frame"] * length + fields["slot"]
        if alignment is None:
            alignment = 256 * round((position - math.floor(row["ideal"])) / 256.0)
        if position != math.floor(row["ideal"]) + alignment:
            flag_failures.append("seen word %d: raw record in slot %d of frame %d, the grid "
                                 "puts it %d slots away" % (
                                     index, fields["slot"], fields["frame"],
                                     math.floor(row["ideal"]) + alignment - position))
        state = state_between(starts, index, index)
        if state == "locked" and fields["unlocked"]:
            flag_failures.append("seen word %d: raw record flagged unlocked while locked" %
                                 index)
        if state == "flagged" and not fields["unlocked"]:
            flag_failures.append("seen word %d: raw record not flagged in servo state %s" %
                                 (index, [s[2] for s in starts if s[0] < index][-1:]))
        raw_at.append((row["port"], index))
    failures += flag_failures[:10]
    if alignment is None:
        failures.append("no raw record to place the grid")
        alignment = 0

    # Groups of sift-mode records by slot on the grid, in stream order
    groups = []
    for row in sift_rows:
        slot = math.floor(row["ideal"]) + alignment
        if groups and groups[-1]["position"] == slot:
            groups[-1]["rows"].append(row)
        else:
            groups.append({"position": slot, "rows": [row]})
    expected = []
    counts = {"required": 0, "dropped": 0, "optional": 0}
    for group in groups:
        marks = []
        for row in group["rows"]:
            kind, basis, fixed_bit = config.inputs[row["input"]]
            phase = int((row["ideal"] - math.floor(row["ideal"])) * 4096)
            if kind == sifting.KIND_FIXED:
                bit = fixed_bit
            else:
                bit = 0 if sifting.in_window(config.early, phase) else 1
            marks.append((basis, bit))
        if len(set(marks)) != 1:
            failures.append("the case has a multi-click at grid slot %d" % group["position"])
            continue
        port = group["rows"][0]["port"]
        # The event lands before the raw record after the one that follows it
        before = [index for cycle, index in raw_at if cycle < port]
        after = [index for cycle, index in raw_at if cycle > port]
        first = before[-1] if before else 0
        last = after[1] if len(after) > 1 else len(seen)
        state = state_between(starts, first, last)
        drop = drops_unlocked(port)
        if state == "locked" or (state == "flagged" and drop == 0):
            status = "required"
        elif state == "flagged" and drop == 1:
            status = "dropped"
        else:
            status = "optional"
        counts[status] += 1
        position = group["position"]
        expected.append({"event": (position // length, position % length) + marks[0] + (0,),
                         "status": status, "size": len(group["rows"]), "port": port,
                         "flagged": state == "flagged"})

    # Walk the two event streams together
    got = [e[1:] for e in seen_events]
    cursor = 0
    kept = []
    event_failures = []
    for entry in expected:
        if cursor < len(got) and got[cursor] == entry["event"] and entry["status"] != "dropped":
            kept.append(entry)
            cursor += 1
        elif entry["status"] == "required":
            event_failures.append("required event %s (port cycle %d) is missing; seen next %s" %
                                  (entry["event"], entry["port"],
                                   got[cursor] if cursor < len(got) else "nothing"))
            if len(event_failures) > 5:
                break
    if cursor < len(got):
        event_failures.append("%d seen events are not in the model's stream, first %s" %
                              (len(got) - cursor, got[cursor]))
    failures += event_failures

    # Counts of the snapshot after the run
    flag_drops = sum(e["size"] for e in expected if e not in kept)
    wanted = [0] * sifting.NUM_COUNTS
    for entry in kept:
        frame, slot, basis, bit, multi = entry["event"]
        wanted[sifting.EVENTS0 + 2 * basis + bit] += 1
    wanted[sifting.FLAG_DROP] = flag_drops
    wanted[sifting.MODE_DROP] = len(mode_rows)
    wanted[sifting.WORDS] = sum(1 for w in seen if w >> 60 == sifting.CODE_SIFT)
    for number in range(sifting.NUM_COUNTS):
        label = "sift_count%d" % number
        if label not in regs:
            failures.append("%s was not logged" % label)
        elif regs[label] != wanted[number]:
            failures.append("%s reads %d, the stream gives %d" % (
                sifting.COUNT_NAMES[number], regs[label], wanted[number]))

    marks = {}
    for text in events_log:
        parts = text.split()
        if parts[0] in ("mark", "polled") and len(parts) == 3:
            marks.setdefault(parts[1], int(parts[2]))
    if "cal_done" in meta:
        low, high = (int(v) for v in meta["cal_done"][0].split())
        if "cal_done" not in marks:
            failures.append("the bench never saw CAL_STAT DONE")
        # The poll reads every few cycles, so it sees DONE a little late
        elif not low <= marks["cal_done"] <= high + 64:
            failures.append("CAL_STAT DONE seen at cycle %d, the model has %d..%d" %
                            (marks["cal_done"], low, high))
        else:
            print("calibration DONE seen at cycle %d, the model has %d" % (marks["cal_done"],
                                                                          low))
    if "lock" in marks and "acq_start" in marks:
        print("pilot lock %.1f us after ACQ_CTRL START" % ((marks["lock"] - marks["acq_start"]) /
                                                           384.0))
    states = [s[2] for s in starts]
    print("frame starts %d, servo states seen %s" % (len(starts), sorted(set(states))))
    print("marks: %s" % " ".join("%s=%d" % item for item in sorted(marks.items(),
                                                                    key=lambda i: i[1])))
    print("raw records %d, grid alignment %d slots" % (len(seen_raw), alignment))
    print("sift groups %d: %d required, %d dropped while flagged, %d either; %d events seen "
          "in %d words, %d kept of the optional" % (
              len(expected), counts["required"], counts["dropped"], counts["optional"],
              len(got), wanted[sifting.WORDS],
              sum(1 for e in kept if e["status"] == "optional")))
    for name in ("lock_loss", "lock_stat"):
        if name in regs:
            print("register %s 0x%08x" % (name, regs[name]))
    # The run must hold flagged stretches under both DROP settings
    if not any(e["status"] == "dropped" for e in expected):
        failures.append("no group was dropped while flagged with DROP.unlocked set")
    if not any(e["status"] == "required" and e["flagged"] for e in expected):
        failures.append("no group was kept while flagged with DROP.unlocked clear")
    for state, name in ((5, "holdover"), (6, "coasting"), (3, "pull-in")):
        if state not in states:
            failures.append("no frame start in %s" % name)
    for failure in failures:
        print("FAIL: " + failure)
    ok = not failures
    print("SIFT LOOP CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
