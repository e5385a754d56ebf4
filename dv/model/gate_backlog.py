"""Merge backlog against gate loss: the backlog of every epoch and where LATE begins."""

import bisect
import os

import gates
from checker import decode, invariants, read_meta, read_seen
from loopcheck import read_rows

# Cycles from the count passing an epoch's time to its publish with the merge empty
PUBLISH_LAG = 5
# Cycles from a publish to the end of the emission cycles a waiting first gate misses
MISSED = gates.EPOCH_DELAY + gates.GATE_LOOK


def backlog(model, epoch):
    """B of one epoch: publish cycle less the cycle in which the count passed its time,
    less the lag of an empty merge."""
    count = model.count(epoch["cycle"])
    passed = ((epoch["epoch"] >> 12) + 1) & gates.COUNT_MASK
    return gates.count_difference(count, passed) - PUBLISH_LAG


def check(model, plan, failures):
    tight = plan.get("tight_inputs", [])
    since = plan.get("from_cycle", 0)
    epochs = [e for e in model.log.publishes if e["cycle"] >= since]
    if not epochs:
        failures.append("no epoch published after cycle %d to measure the backlog" % since)
        return
    values = [backlog(model, e) for e in epochs]
    late = sum(sum(v) for c, v in model.counts["late"].items() if c >= since)
    print("  merge backlog over %d epochs from cycle %d: largest %d cycles, smallest %d, "
          "LATE %d" % (len(epochs), since, max(values), min(values), late))
    if max(values) < plan.get("least_backlog", 0):
        failures.append("the largest backlog is %d cycles, the case needs %d" %
                        (max(values), plan["least_backlog"]))

    # A first gate that waits for its epoch is handled 16 cycles after the publish and is
    # LATE exactly when its emission cycle lies before publish + 20
    waited = [g for g in model.first_gates if g["waited"] and g["cycle"] >= since and
              not g["masked"]]
    wrong = 0
    for gate in waited:
        emission = gate["cycle"] + gate["offset"]
        want_late = emission < gate["epoch"]["cycle"] + MISSED
        if (gate["offset"] < gates.GATE_LOOK) != want_late or \
                gate["cycle"] != gate["epoch"]["cycle"] + gates.EPOCH_DELAY:
            wrong += 1
            if wrong == 1:
                failures.append("input %d, first gate of period %d: handled in cycle %d with "
                                "emission cycle %d, epoch published in cycle %d" %
                                (gate["input"], gate["k"], gate["cycle"], emission,
                                 gate["epoch"]["cycle"]))
    print("  first gates that waited for their epoch: %d, %d of them LATE" %
          (len(waited), sum(1 for g in waited if g["offset"] < gates.GATE_LOOK)))

    # At OFFSET 0 and the most negative delay LATE begins at B = 14. The 34.6 cycles behind
    # that figure are not whole cycles, so an epoch whose time lies early in its cycle
    # already loses the gate at B = 13, and we accept either there.
    threshold = plan.get("late_from", 14)
    by_backlog = {}
    spilled = 0
    for gate in model.first_gates:
        if gate["input"] not in tight or gate["cycle"] < since or gate["masked"]:
            continue
        dropped = gate["offset"] < gates.GATE_LOOK
        if dropped and not gate["waited"]:
            # Reached only after the late gates of the period before, at three a cycle
            spilled += 1
            continue
        if gate["k_minus_r"] != 2:
            continue
        value = backlog(model, gate["epoch"])
        counts = by_backlog.setdefault(value, [0, 0])
        counts[dropped] += 1
    print("  first gates on inputs %s two periods after their epoch, by its backlog:" % tight)
    for value in sorted(by_backlog):
        kept, dropped = by_backlog[value]
        print("    B %d: %d kept, %d LATE" % (value, kept, dropped))
        if value < threshold - 1 and dropped:
            failures.append("first gates of inputs %s LATE at backlog %d, below %d" %
                            (tight, value, threshold))
        if value >= threshold and kept:
            failures.append("first gates of inputs %s kept at backlog %d, at or above %d" %
                            (tight, value, threshold))
    print("  first gates on inputs %s LATE without waiting, behind the period before: %d" %
          (tight, spilled))
    if not any(v >= threshold for v in by_backlog):
        failures.append("no epoch reached backlog %d, where LATE begins" % threshold)
    if not any(v < threshold - 1 for v in by_backlog):
        failures.append("no waiting first gate below backlog %d" % (threshold - 1))


# Records under the backlog, mapped with the epochs the servo published

RECORD_CODE_DROP = 0xE
DT_LIMIT = 1 << 18
SERVO_OPEN_LOOP = 1
SERVO_LOCKED = 4
# Seen records of one input looked for past a lost one, and the epochs before the model's
# own that an uncovered record may have been compared with
LOST_LOOKAHEAD = 64
UNCOVERED_REACH = 3


def run_epochs(log):
    """Epochs of the last run, in publish order, from the last reset or restart on."""
    since = max(log.resets + log.restarts, default=-1)
    return [p for p in log.publishes if p["cycle"] > since]


def mapping(epochs, k, time):
    """Absolute slot, phase and coverage of one time mapped with epoch k."""
    epoch = epochs[k]
    dt = time - epoch["epoch"]
    if not 0 <= dt < DT_LIMIT:
        return 256 * k - 1, 0, False
    product = dt * epoch["recip"]
    return 256 * k + (product >> 41), (product >> 29) & 0xFFF, True


def record_word(row, slots, phase, covered, state, settings):
    length, marker_len, gate_start, gate_end = settings
    if slots < 0:
        frame, in_frame = 0, length - 1
    else:
        frame, in_frame = slots // length + 1, slots % length
    if gate_start == gate_end:
        in_gate = 1
    elif gate_start < gate_end:
        in_gate = int(gate_start <= phase < gate_end)
    else:
        in_gate = int(phase >= gate_start or phase < gate_end)
    unlocked = int(not covered or state not in (SERVO_OPEN_LOOP, SERVO_LOCKED))
    flags = (in_gate << 3) | (int(in_frame < marker_len) << 2) | (row["afterpulse"] << 1) | \
        unlocked
    return ((row["input"] << 60) | (flags << 56) | (phase << 44) | (in_frame << 28) |
            (frame & 0xFFFFFFF))


def classify(row, word, epochs, times, settings):
    """What a seen word is for one model row: exact, uncovered (with the epoch it was
    compared with), older (mapped exactly with an older epoch) or None."""
    k = bisect.bisect_right(times, row["time"]) - 1
    if k < 0:
        want = record_word(row, -1, 0, False, 0, settings)
        return ("exact", k) if word == want else None
    slots, phase, covered = mapping(epochs, k, row["time"])
    if word == record_word(row, slots, phase, covered, epochs[k]["state"], settings):
        return ("exact" if covered else "uncovered_expected", k)
    for older in range(k - 1, max(-1, k - 1 - UNCOVERED_REACH), -1):
        slots, phase, covered = mapping(epochs, older, row["time"])
        if word == record_word(row, slots, phase, covered, epochs[older]["state"], settings):
            return ("older" if covered else "uncovered", older)
    return None


def check_records(out_dir, log, failures):
    """Every seen detection record is the model's word, or uncovered and counted. Records the
    merge lost in its overflow are counted against OVF_COUNT."""
    meta = read_meta(os.path.join(out_dir, "expected_meta.txt"))
    rows = read_rows(out_dir)
    entries = read_seen(out_dir)
    regs = {e[1]: e[2] for e in entries if e[0] == "reg"}
    seen = [e[1] for e in entries if e[0] == "word"]
    gate_start, gate_end = (int(v) for v in meta["gate"][0].split())
    settings = (int(meta["frame_length"][0]), int(meta["marker_len"][0]), gate_start, gate_end)
    epochs = run_epochs(log)
    times = [e["epoch"] for e in epochs]
    if any(b <= a for a, b in zip(times, times[1:])):
        failures.append("the logged epochs do not increase")

    # Stream shape: frame starts, numbering, markers
    for index, problem in invariants(seen)[:10]:
        failures.append("invariant: seen word %d: %s" % (index, problem))
    markers = [(i, w) for i, w in enumerate(seen) if w >> 60 == RECORD_CODE_DROP]
    marker_lost = sum(w & 0xFFFFFFFF for _, w in markers)

    # Rows and seen records per input, in stream order
    by_input = {}
    for number, row in enumerate(rows):
        by_input.setdefault(row["input"], []).append(number)
    pointer = {index: 0 for index in by_input}
    outcome = {"exact": 0, "uncovered": 0, "uncovered_expected": 0, "older": 0, "wrong": 0}
    lost = [0] * gates.DATA_INPUTS
    wrong = []
    uncovered = []
    older = []
    order = []
    for position, word in enumerate(seen):
        if word >> 60 > 7:
            continue
        index = word >> 60
        mine = by_input.get(index, [])
        start = pointer.get(index, 0)
        found = None
        for step in range(start, min(len(mine), start + LOST_LOOKAHEAD)):
            result = classify(rows[mine[step]], word, epochs, times, settings)
            if result is not None:
                found = (step, result)
                break
        if found is None:
            outcome["wrong"] += 1
            if start < len(mine):
                row = rows[mine[start]]
                k = bisect.bisect_right(times, row["time"]) - 1
                slots, phase, covered = mapping(epochs, k, row["time"]) if k >= 0 else \
                    (-1, 0, False)
                want = record_word(row, slots, phase, covered,
                                   epochs[k]["state"] if k >= 0 else 0, settings)
                wrong.append("seen word %d: %s; the model has %s for input %d, port cycle %d, "
                             "time %d, epoch %d" % (position, decode(word), decode(want), index,
                                                    row["port"], row["time"], k))
                pointer[index] = start + 1
                order.append(mine[start])
            else:
                wrong.append("seen word %d: %s, past every model row of input %d" %
                             (position, decode(word), index))
            continue
        step, (kind, k) = found
        lost[index] += step - start
        pointer[index] = step + 1
        outcome[kind] += 1
        row = rows[mine[step]]
        order.append(mine[step])
        if kind in ("uncovered", "uncovered_expected"):
            uncovered.append((row["port"], index, row["time"], k))
        if kind == "older":
            older.append("seen word %d: %s, input %d, port cycle %d, time %d, mapped with epoch"
                         " %d where the model uses epoch %d" %
                         (position, decode(word), index, row["port"], row["time"], k,
                          bisect.bisect_right(times, row["time"]) - 1))
    for index, mine in by_input.items():
        lost[index] += len(mine) - pointer[index]
    disorder = sum(1 for a, b in zip(order, order[1:]) if b <= a)

    # Losses against the merge's overflow counts and the drop markers
    overflow = [regs.get("ovf_count%d" % i) for i in range(gates.DATA_INPUTS)]
    if None in overflow:
        failures.append("OVF_COUNT of every data input must be logged")
        overflow = [v or 0 for v in overflow]
    records = sum(1 for w in seen if w >> 60 <= 7)
    print("records against the record model, with the logged epochs:")
    print("  %d model rows, %d seen records, %d frame starts, %d drop markers (%d lost)" %
          (len(rows), records, sum(1 for w in seen if w >> 60 == 0xF) // 2, len(markers),
           marker_lost))
    print("  exact %d, uncovered %d (%d of them where the model's own epoch leaves them "
          "uncovered), mapped with an older epoch %d, wrong %d, out of order %d" %
          (outcome["exact"], outcome["uncovered"] + outcome["uncovered_expected"],
           outcome["uncovered_expected"], outcome["older"], outcome["wrong"], disorder))
    print("  lost per input %s, OVF_COUNT %s" % (lost, overflow))
    drops = meta.get("dead_time_drops", [""])[0].split()
    for index, count in enumerate(drops[:gates.DATA_INPUTS]):
        name = "dt_drop%d" % index
        if name in regs and regs[name] != int(count):
            failures.append("DT_DROP%d reads %d, the model drops %s" % (index, regs[name], count))
    if uncovered:
        cycles = sorted(u[0] for u in uncovered)
        print("  uncovered records from port cycle %d to %d" % (cycles[0], cycles[-1]))
        runs = []
        for cycle in cycles:
            if runs and cycle - runs[-1][1] <= 200:
                runs[-1][1] = cycle
                runs[-1][2] += 1
            else:
                runs.append([cycle, cycle, 1])
        for first, last, count in runs:
            print("    port cycles %d..%d: %d records" % (first, last, count))
    for line in older[:10]:
        print("  older epoch: " + line)
    for line in wrong[:10]:
        print("  wrong: " + line)
    if outcome["wrong"]:
        failures.append("%d records differ from the model, first: %s" %
                        (outcome["wrong"], wrong[0]))
    if outcome["older"]:
        failures.append("%d records mapped with an older epoch than the newest not after "
                        "them, first: %s" % (outcome["older"], older[0]))
    if disorder:
        failures.append("%d records out of the model's stream order" % disorder)
    if sum(lost) != sum(overflow) + marker_lost or \
            (not markers and lost != overflow):
        failures.append("records lost per input %s, OVF_COUNT %s and drop markers %d" %
                        (lost, overflow, marker_lost))
    if markers:
        failures.append("%d drop markers where none may occur (first at seen word %d)" %
                        (len(markers), markers[0][0]))
    return outcome, uncovered
