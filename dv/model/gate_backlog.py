"""Merge backlog against gate loss: the backlog of every epoch and where LATE begins."""

import gates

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
