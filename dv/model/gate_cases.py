"""Top-level gate cases: the record path as usual, plus the gate stream against the gate model."""

import bisect
import math
import os

import numpy as np

import datapath
import gate_backlog
import gates
import runs
from checker import check as check_stream
from stimulus import PILOT_INPUT, TICKS_PER_U

U_PS = 1e12 / 384e6 / 4096
GATE_GATES0 = 0x860
GATE_HELD0 = 0x880
GATE_LATE0 = 0x8A0
GATE_SKIPPED0 = 0x8C0
GATE_STAT = 0x804
DATA_INPUTS = 8
# Cycles a logged read may start after its mark
READ_SLACK = 40
DELAY_MIN = -(1 << 17)
DELAY_MAX = (1 << 17) - 1
# Cycles from a write's setup phase after which every gate on the port belongs to its set
# or to a later one, and the seen delay inside that figure
TAKE_BOUND = 51
TAKE_LAST = 46


def random_writes(seed, plan):
    """Writes to GATE_CTRL, the GATE_DELAY registers and, where the plan asks, GATE_MIN_GAP at
    random cycles, so at random points of the pilot period. Each delay walks in random steps
    clipped to its limits, so that both limits are reached."""
    rng = np.random.default_rng(seed + int(plan.get("stream", 0)))
    steps = []
    delays = [0] * DATA_INPUTS
    cycle = int(plan["from"])
    low, high = plan["gap"]
    stride = int(plan.get("stride", 70000))
    while True:
        cycle += int(rng.integers(low, high + 1))
        if cycle >= int(plan["to"]):
            return steps
        steps.append(["wait_cycle", cycle])
        if "min_gap" in plan and rng.random() < plan["min_gap"]:
            # Up to the spacing of N = 4, so that no pattern drops a gate for the gap
            steps.append(["wr", "GATE_MIN_GAP", int(rng.integers(0, plan["gap_max"] + 1))])
            continue
        if rng.random() < plan.get("control", 0.3):
            pitch = int(rng.integers(2, 9))
            offset = int(rng.integers(0, 256))
            value = (0xFF << 16) | (offset << 8) | (pitch << 4) | 1
            steps.append(["wr", "GATE_CTRL", "0x%x" % value])
            continue
        for index in rng.choice(DATA_INPUTS, int(rng.integers(1, 4)), replace=False):
            index = int(index)
            step = int(rng.integers(-stride, stride + 1))
            delays[index] = min(DELAY_MAX, max(DELAY_MIN, delays[index] + step))
            steps.append(["wr", "0x%x" % (gates.REG_GATE_DELAY0 + 4 * index),
                          "0x%x" % (delays[index] & 0x3FFFF)])


def expand_script(case):
    steps = []
    names = []
    for step in case["script"]:
        if step[0] == "gate_random":
            steps.extend(random_writes(int(case["seed"]), step[1]))
        elif step[0] == "gate_counts":
            name = step[1]
            names.append(name)
            steps.append(["mark", "gate_snapshot_" + name])
            steps.append(["wr", "STATS_CTRL", 1])
            steps.append(["wait", 60])
            kinds = [("gates", GATE_GATES0), ("held", GATE_HELD0), ("late", GATE_LATE0)]
            if "skipped" in step[2:]:
                kinds.append(("skipped", GATE_SKIPPED0))
            for kind, base in kinds:
                for index in range(DATA_INPUTS):
                    steps.append(["rd_log", "0x%x" % (base + 4 * index),
                                  "%s_%s%d" % (name, kind, index)])
        elif step[0] == "gate_irq":
            steps.append(["mark", "gate_irq_" + step[1]])
            steps.append(["rd_log", "IRQ_CAUSE", "%s_irq" % step[1]])
        elif step[0] == "gate_stat":
            steps.append(["mark", "gate_stat_" + step[1]])
            steps.append(["rd_log", "0x%x" % GATE_STAT, "%s_stat" % step[1]])
        else:
            steps.append(step)
    return steps, names


def place_wait(plan, first):
    """Wait until lead cycles before the emission cycle of a slot, at a delay, in the first
    pilot period whose slot 0 is emitted after the given cycle and leaves the wait after it
    too. The bench starts a write in the cycle its wait ends while the bus is idle."""
    period = first["period"]
    lead = int(plan.get("lead", 0))
    k = 0
    while True:
        time = first["time"] + (((256 * k + int(plan["slot"])) * period) >> gates.FRACTION_BITS) \
            + int(plan.get("delay", 0))
        zero = first["time"] + ((256 * k * period) >> gates.FRACTION_BITS)
        cycle = (zero >> 12) - gates.GATE_LEAD - datapath.COUNT_AT_CYCLE_ZERO
        emission = (time >> 12) - gates.GATE_LEAD - datapath.COUNT_AT_CYCLE_ZERO
        if cycle > int(plan["after"]) and emission - lead > int(plan["after"]):
            return ["wait_cycle", emission - lead]
        k += 1


def generate(case, case_path, out_dir):
    case = dict(case)
    case["script"], names = expand_script(case)
    delays = runs.delays_of(case)
    first = {}
    original = datapath.Epochs

    class Recorded(original):
        def __init__(self, first_time, period):
            super().__init__(first_time, period)
            first.setdefault("time", int(first_time))
            first.setdefault("period", int(period))

    # Closed-loop and restart cases keep RUN = 0, so they expect no record at all
    def no_records(build_case, build_delays, hits, script):
        expected = datapath.Expected()
        expected.segment = datapath.Segment(script)
        expected.counts = datapath.CountMap(expected.segment)
        return expected

    records = case.get("gate_checks", {}).get("records", True)
    build = None if records else no_records
    datapath.Epochs = Recorded
    try:
        # Writes placed against the open-loop epochs need epoch 0 first. The placed
        # waits change no stimulus, so a first run with plain waits finds the same epoch.
        placed = case["script"]
        if any(step[0] == "gate_wait_slot" for step in placed):
            case["script"] = [["wait_cycle", step[1]["after"]] if step[0] == "gate_wait_slot"
                              else step for step in placed]
            runs.run_core(case, case_path, out_dir, build=build)
            if "time" not in first:
                raise datapath.CaseError("no open-loop epoch to place the writes against")
            case["script"] = [place_wait(step[1], first) if step[0] == "gate_wait_slot"
                              else step for step in placed]
            first.clear()
        runs.run_core(case, case_path, out_dir, build=build)
    finally:
        datapath.Epochs = original

    info = {"snapshots": names, "checks": case.get("gate_checks", {}),
            "open_loop": first}
    pilot = case.get("pilot")
    grid = case.get("gate_checks", {}).get("grid")
    if pilot and grid:
        from stimulus import pilot_grid
        origin, period = pilot_grid(pilot)
        skew = 0
        for step in case["script"]:
            if step[0] == "skew_ideal" and int(step[1]) == PILOT_INPUT:
                skew = -int(round(delays[PILOT_INPUT][0] / TICKS_PER_U))
        info["grid"] = {"origin_u": (origin + int(delays[PILOT_INPUT][0])) / TICKS_PER_U,
                        "skew_u": skew, "slot_u": period / TICKS_PER_U / 256.0}
    runs.write_json(out_dir, "gates_expected.json", info)
    runs.append_meta(out_dir, [("extension", "gate_cases")])
    return 0


def marks(out_dir, kind="mark"):
    found = {}
    for text in runs.logged_events(out_dir):
        fields = text.split()
        if fields[0] == kind:
            found[fields[1]] = int(fields[2])
    return found


def port_rows(model):
    rows = {}
    for gate in model.emitted:
        key = (gate["cycle"], gate["input"])
        row = rows.setdefault(key, {"valid": [0, 0], "code": [0, 0], "gates": [None, None]})
        row["valid"][gate["port"]] = 1
        row["code"][gate["port"]] = gate["code"]
        row["gates"][gate["port"]] = gate
        row["width"] = gate["width"]
    return rows


def compare_ports(log, model, failures):
    expected = port_rows(model)
    seen = {}
    for cycle, count, index, valid0, valid1, code0, code1, width in log.gates:
        seen[(cycle, index)] = (count, valid0, valid1, code0 if valid0 else 0,
                                code1 if valid1 else 0, width)
    mismatches = []
    for key in sorted(set(expected) | set(seen)):
        want = expected.get(key)
        got = seen.get(key)
        want_tuple = None if want is None else (want["valid"][0], want["valid"][1],
                                                want["code"][0], want["code"][1],
                                                want["width"])
        got_tuple = None if got is None else got[1:]
        if want_tuple != got_tuple:
            detail = ""
            if want is not None:
                detail = " ".join("(k %d, j %d, T %d)" % (g["identity"][0], g["identity"][1],
                                                          g["time"])
                                  for g in want["gates"] if g is not None)
            mismatches.append("cycle %d input %d: seen %s, model %s %s" % (
                key[0], key[1], got_tuple, want_tuple, detail))
    print("  gate cycles: %d seen, %d in the model, %d differ" %
          (len(seen), len(expected), len(mismatches)))
    for line in mismatches[:12]:
        print("    " + line)
    if mismatches:
        failures.append("%d gate cycles differ from the model, first: %s" %
                        (len(mismatches), mismatches[0]))
    for cycle, count, index, *_ in log.gates:
        if model.count(cycle) != count:
            failures.append("count %d in cycle %d, the count map says %d" %
                            (count, cycle, model.count(cycle)))
            break


def port_invariants(log, failures):
    problems = []
    last_time = {}
    breaks = sorted(set(log.resets) | {c for c, _ in log.counts})
    for cycle, count, index, valid0, valid1, code0, code1, width in log.gates:
        while breaks and breaks[0] <= cycle:
            breaks.pop(0)
            last_time = {}
        if valid1 and not valid0:
            problems.append("cycle %d input %d: gate on [1] without [0]" % (cycle, index))
        if valid0 and valid1 and code1 - code0 < gates.GAP_FLOOR:
            problems.append("cycle %d input %d: codes %d, %d out of order or closer than %d" %
                            (cycle, index, code0, code1, gates.GAP_FLOOR))
        for valid, code in ((valid0, code0), (valid1, code1)):
            if not valid:
                continue
            time = ((count + gates.GATE_LEAD) << 12) + code
            if index in last_time:
                step = gates.signed(time - last_time[index], 60)
                if step < gates.GAP_FLOOR:
                    problems.append("cycle %d input %d: gate %d u after the one before" %
                                    (cycle, index, step))
            last_time[index] = time
    for line in problems[:8]:
        print("    " + line)
    failures.extend(problems[:8])


def compare_counts(out_dir, log, model, info, failures):
    names = info["snapshots"]
    if not names:
        return
    takes = [setup + 2 for setup, address, data, strobe, error in log.writes
             if address == gates.REG_STATS_CTRL and not error and data & 1]
    if len(takes) != len(names):
        failures.append("%d snapshot writes logged for %d gate_counts steps" %
                        (len(takes), len(names)))
        return
    resets = sorted(log.resets)
    logged = dict(runs.logged_registers(out_dir))
    previous = -1
    for name, take in zip(names, takes):
        start = max([previous] + [r + 1 for r in resets if r < take])
        for kind in ("gates", "held", "late", "skipped"):
            for index in range(DATA_INPUTS):
                want = sum(values[index] for cycle, values in model.counts[kind].items()
                           if start <= cycle < take)
                label = "%s_%s%d" % (name, kind, index)
                got = logged.get(label)
                if got is None and kind == "skipped":
                    continue
                if got is None:
                    failures.append("read %s was not logged" % label)
                elif got != want:
                    failures.append("%s reads %d, the model counts %d (cycles %d..%d)" %
                                    (label, got, want, start, take - 1))
        row = " ".join("%d/%d/%d" % (logged.get("%s_gates%d" % (name, i), -1),
                                     logged.get("%s_held%d" % (name, i), -1),
                                     logged.get("%s_late%d" % (name, i), -1))
                       for i in range(DATA_INPUTS))
        print("  snapshot %s at cycle %d, gates/held/late per input: %s" % (name, take, row))
        if "%s_skipped0" % name in logged:
            print("    skipped per input: %s" % " ".join(
                str(logged.get("%s_skipped%d" % (name, i), -1)) for i in range(DATA_INPUTS)))
        previous = take


def compare_irq(out_dir, log, model, failures):
    logged = dict(runs.logged_registers(out_dir))
    found = marks(out_dir)
    clears = [setup for setup, address, data, strobe, error in log.writes
              if address == gates.REG_IRQ_CAUSE and not error and (data >> 16) & 1]
    clears += sorted(log.resets)
    late_cycles = sorted([c for c, values in model.counts["late"].items() if sum(values)] +
                         model.reach_stops)
    for mark, cycle in sorted(found.items()):
        if not mark.startswith("gate_irq_"):
            continue
        name = mark[len("gate_irq_"):]
        value = logged.get("%s_irq" % name)
        if value is None:
            failures.append("IRQ_CAUSE read %s was not logged" % name)
            continue
        since = max([c for c in clears if c < cycle], default=-1)
        sure = [c for c in late_cycles if since + 2 < c <= cycle - 6]
        unsure = [c for c in late_cycles if cycle - 6 < c <= cycle + READ_SLACK or
                  since - 2 <= c <= since + 2]
        bit = (value >> 16) & 1
        print("  IRQ_CAUSE %s at cycle %d reads GATE_LATE %d, the model drops %d gates before" %
              (name, cycle, bit, len(sure)))
        if unsure:
            print("    a drop lies within the read's own slack, so the bit is not checked")
            continue
        if bit != int(bool(sure)):
            failures.append("IRQ_CAUSE.GATE_LATE reads %d at cycle %d, the model drops %d gates"
                            " since cycle %d" % (bit, cycle, len(sure), since))


def compare_open_loop(log, info, failures):
    first = info.get("open_loop", {})
    if not first or not log.publishes:
        return
    since = max(log.resets, default=-1)
    restarts = sorted(c for c in log.restarts if c > since)
    run = [p for p in log.publishes
           if p["cycle"] > since and (not restarts or p["cycle"] < restarts[0])]
    if not run:
        return
    period = first["period"]
    base = first["time"] << gates.FRACTION_BITS
    wrong = 0
    for number, epoch in enumerate(run):
        value = (base + number * 256 * period) & ((1 << 82) - 1)
        want = (value >> gates.FRACTION_BITS, value & ((1 << 22) - 1), period,
                (1 << 63) // period)
        got = (epoch["epoch"], epoch["fraction"], epoch["period"], epoch["recip"])
        if want != got:
            wrong += 1
            if wrong == 1:
                failures.append("open-loop epoch %d published in cycle %d is %s, predicted %s" %
                                (number, epoch["cycle"], got, want))
    print("  open-loop epochs: %d monitored after the last reset and before any restart, %d differ"
          " from the prediction" %
          (len(run), wrong))


def check_grid(out_dir, log, model, info, failures):
    grid = info.get("grid")
    checks = info["checks"]
    if not grid:
        return
    start = checks["grid"].get("from_cycle", 0)

    # Start at a polled event, such as the cycle in which LOCK_STAT first read locked
    event = checks["grid"].get("from_event")
    if event:
        polled = marks(out_dir, "polled").get(event)
        if polled is None:
            failures.append("no polled %s event to start the slot grid from" % event)
            return
        start = max(start, polled)
    origin = grid["origin_u"] + grid["skew_u"]
    slot = grid["slot_u"]
    matched = [g for g in model.emitted if g["cycle"] >= start]
    seen = {(c, i) for c, _, i, *_ in log.gates}
    errors = []
    offsets = set()
    per_input = {}
    per_error = {}
    for gate in matched:
        if (gate["cycle"], gate["input"]) not in seen:
            continue
        count_offset = model.count(gate["cycle"]) - gate["cycle"]
        position = (gate["time"] - gate["delay"] - origin - 4096 * count_offset) / slot
        nearest = round(position)
        errors.append((position - nearest) * slot * U_PS)
        per_error.setdefault(gate["input"], []).append(errors[-1])
        k, j = gate["identity"]
        offsets.add(nearest - (256 * k + gate["slot"]))
        per_input.setdefault(gate["input"], []).append((nearest, k, j, gate["pitch"]))
    if not errors:
        failures.append("no gate after cycle %d to hold against the slot grid" % start)
        return
    rms = math.sqrt(sum(e * e for e in errors) / len(errors))
    peak = max(abs(e) for e in errors)
    rms_limit = checks["grid"].get("rms_ps", 5.0)
    peak_limit = checks["grid"].get("peak_ps", 25.1)
    last = max(g["cycle"] for g in matched)
    print("  slot grid: %d gates in cycles %d..%d (%.3f ms), error %.2f ps RMS, %.2f ps peak" %
          (len(errors), start, last, (last - start) / 384e3, rms, peak))
    for index, values in sorted(per_error.items()):
        print("    input %d: %d gates, %.2f ps RMS, %.2f ps peak" %
              (index, len(values), math.sqrt(sum(e * e for e in values) / len(values)),
               max(abs(e) for e in values)))
    span_ms = checks["grid"].get("span_ms", 0.0)
    if (last - start) / 384e3 < span_ms:
        failures.append("the slot grid is held over %.3f ms, less than %.1f ms" %
                        ((last - start) / 384e3, span_ms))
    if rms > rms_limit:
        failures.append("gate error %.2f ps RMS against the grid, limit %.1f" % (rms, rms_limit))
    if peak > peak_limit:
        failures.append("gate error %.2f ps peak against the grid, limit %.1f" %
                        (peak, peak_limit))
    if len(offsets) != 1:
        failures.append("gates fall on %d different whole-period offsets of the grid" %
                        len(offsets))
    # Each gate is the one after the gate before, on the slot its identity names
    for index, slots in sorted(per_input.items()):
        for (first, k1, j1, pitch), (second, k2, j2, _) in zip(slots, slots[1:]):
            following = (k2, j2) == (k1, j1 + 1) or (k2 == k1 + 1 and j2 == 0 and
                                                     j1 == 256 // pitch - 1)
            if not following or second <= first:
                failures.append("input %d: gate (%d, %d) on slot %d follows (%d, %d) on slot %d" %
                                (index, k2, j2, second, k1, j1, first))
                break


def check_expectations(log, model, info, failures):
    checks = info["checks"]
    totals = {kind: [0] * DATA_INPUTS for kind in model.counts}
    for kind, table in model.counts.items():
        for values in table.values():
            totals[kind] = [a + b for a, b in zip(totals[kind], values)]
    print("  model totals per input: gates %s, held %s, late %s, skipped %s" %
          (totals["gates"], totals["held"], totals["late"], totals["skipped"]))
    if model.reach_stops:
        print("  gates stopped for an epoch out of reach in cycles %s" % model.reach_stops[:8])
    if checks.get("no_gates"):
        if log.gates:
            failures.append("%d cycles with a gate although the generator stays disabled" %
                            len(log.gates))
        if any(w for _, _, w in log.widths):
            failures.append("gate_width changes although the generator stays disabled")
    for index in checks.get("gated_inputs", []):
        if totals["gates"][index] == 0:
            failures.append("the model emits no gate on input %d" % index)
    print("  switches to a new set at a period's first gate: %d, gates skipped: %d" %
          (len(model.switches), len(model.skips)))
    if checks.get("skipped") and not model.skips:
        failures.append("the case meant gates to be skipped after a switch, but the model "
                        "skips none")
    if checks.get("no_skipped") and model.skips:
        failures.append("the model skips %d gates, the case meant none" % len(model.skips))
    for index in checks.get("gated_inputs", []):
        delays = {g["delay"] for g in model.emitted if g["input"] == index}
        missing = [d for d in checks.get("limit_delays", []) if d not in delays]
        if missing:
            failures.append("the model emits no gate of input %d at GATE_DELAY %s" %
                            (index, missing))
    if checks.get("no_late") and sum(totals["late"]):
        failures.append("the model drops %d gates as LATE" % sum(totals["late"]))
    if checks.get("late") and not sum(totals["late"]):
        failures.append("the case meant to drop gates, but the model drops none")
    if checks.get("held") and not sum(totals["held"]):
        failures.append("the case meant to hold gates off, but the model holds none")
    if checks.get("two_per_cycle"):
        pairs = sum(1 for g in log.gates if g[4])
        print("  cycles with two gates of one input: %d" % pairs)
        if not pairs:
            failures.append("no cycle with two gates of one input")


def check_commits(model, info, failures):
    """Every gate on the port from TAKE_BOUND cycles after a write's setup phase belongs to a
    set seen no earlier than that write, and the boundary cases the case asks for occur."""
    checks = info["checks"]
    changes = model.changes
    late_sets = 0
    for gate in model.emitted:
        mine = changes[gate["input"]]
        position = bisect.bisect_right(mine, gate["cycle"] - TAKE_BOUND + gates.SEEN_DELAY)
        if position and gate["set_cycle"] < mine[position - 1]:
            late_sets += 1
            if late_sets == 1:
                failures.append("input %d: gate (%d, %d) in cycle %d runs under the set taken "
                                "in cycle %d, before the set seen from cycle %d" %
                                (gate["input"], gate["identity"][0], gate["identity"][1],
                                 gate["cycle"], gate["set_cycle"], mine[position - 1]))
    # Nor is a gate of an older set taken more than TAKE_LAST cycles after the setup phase
    held = [d for d in model.dropped if d.get("reason") == "held"]
    for gate in model.emitted + held:
        mine = changes[gate["input"]]
        handled = gate["cycle"] - gates.GATE_LOOK
        position = bisect.bisect_right(mine, handled - TAKE_LAST - 1 + gates.SEEN_DELAY)
        if position and gate["set_cycle"] < mine[position - 1]:
            late_sets += 1
            failures.append("input %d: gate (%d, %d) taken in cycle %d under the set taken in "
                            "cycle %d, before the set seen from cycle %d" %
                            (gate["input"], gate["identity"][0], gate["identity"][1], handled,
                             gate["set_cycle"], mine[position - 1]))
            break
    longest = 0
    for switch in model.switches:
        mine = changes[switch["input"]]
        position = bisect.bisect_right(mine, switch["cycle"])
        if position:
            longest = max(longest, switch["cycle"] - mine[position - 1])

    # Seen changes against the cycles in which the same input handles a first gate
    handled = {index: set() for index in range(DATA_INPUTS)}
    for gate in model.first_gates:
        handled[gate["input"]].add(gate["cycle"])
    ordered = {index: sorted(cycles) for index, cycles in handled.items()}
    near = {"in": 0, "before": 0, "after": 0}
    replaced = 0
    for index, mine in changes.items():
        for number, seen in enumerate(mine):
            near["in"] += seen in handled[index]
            near["before"] += seen + 1 in handled[index]
            near["after"] += seen - 1 in handled[index]
            if number + 1 < len(mine):
                cycles = ordered[index]
                first = bisect.bisect_left(cycles, seen)
                if first == len(cycles) or cycles[first] >= mine[number + 1]:
                    replaced += 1
    print("  seen set changes: %d; seen in the cycle of a first gate %d, one cycle before it "
          "%d, one cycle after it %d; replaced before any boundary %d; longest wait from a "
          "seen change to its switch %d cycles; gates under a set older than the bound %d" %
          (sum(len(v) for v in changes.values()), near["in"], near["before"], near["after"],
           replaced, longest, late_sets))
    if checks.get("boundary_cycles"):
        for where, count in near.items():
            if not count:
                failures.append("no set change seen %s the cycle of a first gate" % {
                    "in": "in", "before": "one cycle before", "after": "one cycle after"}[where])
    if checks.get("replaced") and not replaced:
        failures.append("no set replaced by a later write before any boundary")


def check_skips(model, info, failures):
    """Skipped gates of the cases that give their number per switch."""
    expected = info["checks"].get("skips_per_switch")
    if not expected:
        return
    by_switch = {}
    for skip in model.skips:
        key = (skip["input"], skip["set_cycle"])
        by_switch[key] = by_switch.get(key, 0) + 1
    for label, plan in sorted(expected.items()):
        first, last = plan["cycles"]
        switches = [s for s in model.switches if first <= s["cycle"] <= last and
                    s["input"] in plan["inputs"]]
        counts = sorted({by_switch.get((s["input"], s["cycle"]), 0) for s in switches})
        print("  %s: %d switches in cycles %d..%d, skipped per switch %s" %
              (label, len(switches), first, last, counts))
        if len(switches) != len(plan["inputs"]):
            failures.append("%s: %d switches in cycles %d..%d, the case expects one on each of "
                            "inputs %s" % (label, len(switches), first, last, plan["inputs"]))
        if "switch_from_seen" in plan:
            for switch in switches:
                seen = [w[0] + gates.SEEN_DELAY for w in model.registers.writes
                        if first <= w[0] and w[0] + gates.SEEN_DELAY <= switch["cycle"]]
                want = plan["switch_from_seen"]
                low, high = want if isinstance(want, list) else (want, want)
                if not seen or not low <= switch["cycle"] - seen[-1] <= high:
                    failures.append("%s: input %d switches in cycle %d, %s after the write is "
                                    "seen, the case expects %d to %d" %
                                    (label, switch["input"], switch["cycle"],
                                     switch["cycle"] - seen[-1] if seen else "nothing",
                                     low, high))
                    break
        want = plan["skipped"]
        if isinstance(want, list):
            if not counts or counts[0] < want[0] or counts[-1] > want[1]:
                failures.append("%s: skipped per switch %s, the specification's example gives "
                                "%d to %d" % (label, counts, want[0], want[1]))
        elif counts != [want]:
            failures.append("%s: skipped per switch %s, the specification's example gives %d" %
                            (label, counts, want))


def check_widths(log, model, failures):
    want = [(c, i, w) for c, i, w in model.width_changes if w]
    got = [(c, i, w) for c, i, w in log.widths if w]
    if want != got:
        first = next(((a, b) for a, b in zip(want, got) if a != b),
                     (want[len(got)] if len(want) > len(got) else None,
                      got[len(want)] if len(got) > len(want) else None))
        failures.append("gate_width changes differ: %d seen, %d in the model, first "
                        "model %s seen %s" % (len(got), len(want), first[0], first[1]))
    print("  gate_width changes to a width: %d seen, %d in the model" % (len(got), len(want)))


def check(out_dir):
    info = runs.read_json(out_dir, "gates_expected.json")
    failures = []
    path = os.path.join(out_dir, "gates.txt")
    if not os.path.exists(path):
        print("FAIL: %s is missing" % path)
        return False
    log = gates.Log(path)
    failures.extend(log.problems[:8])
    if info["checks"].get("exact_records"):
        passed = True
        gate_backlog.check_records(out_dir, log, failures)
    else:
        print("record stream against the model:")
        passed = check_stream(out_dir)
    print("gate stream against the gate model:")
    print("  %d epochs published, %d restarts, %d strobe cycles, %d writes logged" %
          (len(log.publishes), len(log.restarts), len(log.hits), len(log.writes)))
    model = gates.Model(log).run()
    compare_ports(log, model, failures)
    port_invariants(log, failures)
    check_widths(log, model, failures)
    compare_counts(out_dir, log, model, info, failures)
    compare_irq(out_dir, log, model, failures)
    compare_open_loop(log, info, failures)
    check_grid(out_dir, log, model, info, failures)
    check_expectations(log, model, info, failures)
    check_commits(model, info, failures)
    check_skips(model, info, failures)
    if "backlog" in info["checks"]:
        gate_backlog.check(model, info["checks"]["backlog"], failures)
    for line in failures:
        print("FAIL: " + line)
    if passed and not failures:
        print("GATE CHECK PASSED")
    return passed and not failures
