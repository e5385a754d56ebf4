"""SKEW writes and CH_STAT.IDLE, decided cycle by cycle at the ports."""

import heapq
import os

import numpy as np

import datapath
import runs
import script as script_module
from datapath import FINE, FRONT_END_SLACK, CaseError, Timeline, sign_extend
from script import linear_table
from stimulus import NUM_INPUTS, code_of

# Port-cycle rules of the timing path and the skew guard
TAKE_CYCLES = 2
MERGE_CYCLES = 9
FIRST_LEAVE_CYCLES = 11
BOUND_LAG_CYCLES = 11
SKEW_MOST_NEGATIVE = -8192
LANES = 2
ACCESS_CYCLES = 2
# The slot map may hold the merge for single cycles after a frame start, so no decision may
# depend on the merge near a frame boundary
HOLD_GUARD = 400
# Windows of the core's register timelines. An access here takes exactly two cycles,
# because the testbench fails any wait state outside the table window.
ACCESS_WINDOW = ACCESS_CYCLES
MAX_PASSES = 8
# 20 ns in whole cycles, rounded up
DETECTOR_DEAD_CYCLES = 8
POLL_LIMIT = 400

# CH_STAT has a bit for each of the block's ten inputs, pilot B included
ALL_IDLE = 0x3FF
LINEAR = linear_table()


class Plan:
    """Script steps, extra hits and the register traffic with its setup cycles."""

    def __init__(self):
        self.steps = []
        self.hits = []
        self.transfers = []
        self.now = 0

    def wait_cycle(self, cycle):
        if self.now > cycle:
            raise CaseError("the script is at cycle %d, after the wait for cycle %d" %
                            (self.now, cycle))
        self.now = cycle
        self.steps.append(["wait_cycle", cycle])

    def transfer(self, step, **record):
        record["setup"] = self.now
        record["line"] = len(self.steps)
        self.transfers.append(record)
        self.steps.append(step)
        self.now += ACCESS_CYCLES
        return record


class Expander:
    """Turns the case's script into plain steps under a set of decisions."""

    def __init__(self, case, decisions, zones):
        self.case = case
        self.decisions = decisions
        self.zones = zones
        self.plan = Plan()
        self.skew = [0] * NUM_INPUTS
        self.enable = 0x3FF
        self.reads = 0
        self.writes = 0
        self.sequences = 0

    def in_zone(self, first, last):
        return any(first <= high and last >= low for low, high in self.zones)

    # Decided accesses
    def idle_read(self, purpose):
        key = ("read", self.reads)
        self.reads += 1
        value = self.decisions.get(key, ALL_IDLE)
        self.plan.transfer(["rd", "CH_STAT", "0x%08x" % value, "0xFFFFFFFF"], kind="read",
                           key=key, value=value, purpose=purpose)

    def skew_write(self, input_id, value, purpose):
        key = ("write", self.writes)
        self.writes += 1
        taken = self.decisions.get(key, True)
        word = value & 0x3FFF
        step = ["wr" if taken else "wr_err", "SKEW%d" % input_id, "0x%04x" % word]
        record = self.plan.transfer(step, kind="write", key=key, input=input_id,
                                    value=sign_extend(word, 14), taken=taken, purpose=purpose)
        if taken:
            self.skew[input_id] = sign_extend(word, 14)
        return record

    def skew_read(self, input_id):
        value = self.skew[input_id] & 0xFFFFFFFF
        self.plan.transfer(["rd", "SKEW%d" % input_id, "0x%08x" % value, "0xFFFFFFFF"],
                           kind="skew_read", input=input_id, value=value)

    def plain(self, step):
        self.plan.transfer(step, kind="plain", text=" ".join(str(part) for part in step))
        if step[0] == "wr" and step[1] == "CH_EN":
            self.enable = int(str(step[2]), 0) & 0x3FF

    # Steps
    def expand(self):
        for step in self.case["script"]:
            kind = step[0]
            handler = getattr(self, "step_" + kind, None)
            if handler is not None:
                handler(*step[1:])
            elif kind in ("wr", "wr_err", "rd", "rd_log"):
                name = str(step[1]).upper()
                if name.startswith("SKEW") or name == "CH_STAT":
                    raise CaseError("SKEW and CH_STAT go through the skew steps")
                self.plain(step)
            elif kind in ("axi", "host", "comment", "mark", "end"):
                self.plan.steps.append(step)
            else:
                raise CaseError("step %r is not supported in a skew case" % (step,))
        return self.plan

    def step_wait_cycle(self, cycle):
        self.plan.wait_cycle(int(cycle))

    def step_wait(self, cycles):
        self.plan.steps.append(["wait", int(cycles)])
        self.plan.now += int(cycles)

    def step_ring(self):
        """The ring without the host, which would take the bus at cycles of its own; the
        testbench reads the ring once at the end."""
        ring = self.case["ring"]
        base = int(str(ring["base"]), 0)
        size = int(str(ring["size"]), 0)
        self.plan.steps.append(["host", "base", base])
        self.plan.steps.append(["host", "size", size])
        self.plain(["wr", "RING_BASE_LO", "0x%08x" % (base & 0xFFFFFF00)])
        self.plain(["wr", "RING_BASE_HI", "0x%08x" % ((base >> 32) & 0xFF)])
        self.plain(["wr", "RING_SIZE", "0x%08x" % size])
        self.plain(["wr", "RING_RD", "0x0"])

    def step_ch_stat(self, cycle, count):
        """Back-to-back CH_STAT reads from a setup phase in the given cycle."""
        self.plan.wait_cycle(int(cycle))
        first, last = int(cycle), int(cycle) + ACCESS_CYCLES * int(count)
        if self.in_zone(first, last):
            raise CaseError("CH_STAT loop at cycles %d..%d meets a frame boundary" %
                            (first, last))
        for _ in range(int(count)):
            self.idle_read("loop")

    def step_skew_try(self, input_id, cycle, value, hit_before=None):
        """A SKEW write with its setup phase in the given cycle, whatever the input does,
        optionally with a hit placed some cycles before it."""
        if hit_before is not None:
            self.plan.hits.append([int(cycle) - int(hit_before), int(input_id), {"code": 96}])
        self.plan.wait_cycle(int(cycle))
        self.skew_write(int(input_id), int(value), "try")
        self.skew_read(int(input_id))

    def step_skew_sequence(self, input_id, cycle, value, hit_before=3, hit_at_enable=False,
                           poll_gap=1):
        """Clear the input's CH_EN bit, poll CH_STAT until it is idle, write SKEW and set the
        bit again. A hit placed before the clearing write is taken, so the polls find an event
        in flight, and one in the setup cycle of the setting write is taken too. Firmware
        leaves a cycle between the clearing write and the first poll; without it a strobe
        just before the write can be missed by the poll."""
        input_id = int(input_id)
        number = self.sequences
        self.sequences += 1
        if hit_before is not None:
            self.plan.hits.append([int(cycle) - int(hit_before), input_id, {"code": 96}])
        self.plan.wait_cycle(int(cycle))
        enable = self.enable
        clear = self.plan.now
        self.plain(["wr", "CH_EN", "0x%03x" % (enable & ~(1 << input_id))])
        if int(poll_gap):
            self.step_wait(int(poll_gap))
        polls = self.decisions.get(("polls", number), 1)
        for _ in range(polls):
            self.idle_read("poll %d" % number)
        self.plan.transfers[-1]["last_poll"] = (number, input_id, clear)
        self.skew_write(input_id, int(value), "sequence %d" % number)
        if hit_at_enable:
            self.plan.hits.append([self.plan.now, input_id, {"code": 96}])
        self.plain(["wr", "CH_EN", "0x%03x" % enable])
        self.skew_read(input_id)

    def step_skew_pair(self, input_id, cycle, first, second, first_code, second_code):
        """Two hits on one input with a SKEW change between them, 14 cycles apart, so the
        dead-time mask compares times that carry different skews."""
        input_id = int(input_id)
        port = int(cycle)
        self.plan.wait_cycle(port - 20)
        self.skew_write(input_id, int(first), "pair")
        self.skew_read(input_id)
        self.plan.hits.append([port, input_id, {"code": int(first_code)}])
        self.plan.wait_cycle(port + 17)
        self.skew_write(input_id, int(second), "pair")
        self.skew_read(input_id)
        self.plan.hits.append([port + 14, input_id, {"code": int(second_code)}])

    def step_probes(self):
        """One placed hit per trial on each input and a SKEW write at each offset from it."""
        probes = self.case["probes"]
        cursor = int(probes["first_cycle"])
        spacing = int(probes["spacing"])
        codes = probes["codes"]
        values = probes["skews"]
        trial = 0
        for input_id in probes["inputs"]:
            for offset in probes["offsets"]:
                offset = int(offset)
                while True:
                    port = cursor + max(0, -offset)
                    if not self.in_zone(port - spacing, port + spacing):
                        break
                    cursor += spacing
                value = int(values[trial % len(values)])
                if value == self.skew[input_id]:
                    value = value + 1 if value < 8191 else value - 1
                code = int(codes[trial % len(codes)])
                self.plan.hits.append([port, input_id, {"code": code}])
                self.plan.wait_cycle(port + offset)
                record = self.skew_write(input_id, value, "probe")
                record.update(probe_port=port, offset=offset, code=code)
                self.skew_read(input_id)
                cursor = port + spacing
                trial += 1
            # A later hit with the skew left in effect
            self.plan.hits.append([cursor, input_id, {"code": int(codes[trial % len(codes)])}])
            cursor += spacing


class Capture:
    """Wraps the core's build and removal so that skews and enables switch at their exact
    port cycles."""

    def __init__(self, plan):
        self.plan = plan
        self.result = None

    def exact_events(self, script):
        """(core event, transfer) of every SKEW and CH_EN write, in order."""
        pairs = []
        for name, kind in (("SKEW", "write"), ("CH_EN", "plain")):
            events = [event for event in script.events
                      if event.kind == "write" and event.name.startswith(name)]
            transfers = [t for t in self.plan.transfers if t["kind"] == kind and
                         (kind == "write" or t["text"].split()[:2] == ["wr", name])]
            if len(events) != len(transfers):
                raise CaseError("the core sees %d %s writes, the plan has %d" %
                                (len(events), name, len(transfers)))
            pairs += [(event, transfer, name) for event, transfer in zip(events, transfers)]
        return pairs

    def place(self, script):
        """Move each change to its exact port cycle. The core applies a change to ports
        after hi + FRONT_END_SLACK and is unsure from lo, so lo one past that is exact."""
        for event, transfer, name in self.exact_events(script):
            if name == "SKEW":
                # A hit taken in the cycle before the setup phase or later has the new skew
                first_port = transfer["setup"] - 1 - TAKE_CYCLES
                event.hi = first_port - 1 - FRONT_END_SLACK
                event.lo = first_port + FRONT_END_SLACK
            else:
                # CH_EN applies to strobes from the setup cycle on
                event.hi = transfer["setup"] - 1 - FRONT_END_SLACK
                event.lo = transfer["setup"]

    def removal(self, script):
        # Hits near these writes stay, because this model places them exactly
        self.place(script)
        hidden = []
        for event, _, _ in self.exact_events(script):
            if not event.error:
                event.error = True
                hidden.append(event)
        try:
            windows = datapath.removal_windows(script)
        finally:
            for event in hidden:
                event.error = False
        # A placed hit keeps the detector's dead time to the source's hits around it
        for port, input_id, _ in self.plan.hits:
            windows[input_id].append((port - DETECTOR_DEAD_CYCLES, port - 1))
            windows[input_id].append((port + 1, port + DETECTOR_DEAD_CYCLES))
        return windows

    def build(self, case, delays, hits, script):
        self.place(script)
        expected = datapath.build(case, delays, hits, script)
        self.result = (hits, script, expected)
        return expected


def skew_points(plan):
    """Per input, (first port cycle, skew) of every taken write, in order."""
    points = [[] for _ in range(NUM_INPUTS)]
    for transfer in plan.transfers:
        if transfer["kind"] == "write" and transfer["taken"]:
            points[transfer["input"]].append((transfer["setup"] - 1 - TAKE_CYCLES,
                                              transfer["value"]))
    return points


def skew_at(points, port):
    value = 0
    for first, skew in points:
        if port >= first:
            value = skew
    return value


def taken_events(hits, delays, script, counts, plan):
    """Every hit the front ends take, with its timestamp and whether the dead-time mask
    keeps it."""
    segment = datapath.Segment(script)
    if segment.resets:
        raise CaseError("a reset is not modelled in a skew case")
    for event in segment.writes:
        if event.name in ("TBL_DATA", "CAL_CTRL", "TB_CTRL"):
            raise CaseError("%s is not modelled in a skew case" % event.name)
    changes = [(lo, hi + FRONT_END_SLACK, value & 0x3FF)
               for lo, hi, value in segment.register("CH_EN")]
    enable = Timeline("CH_EN", 0x1FF, changes)
    dead = segment.timeline("DEAD_TIME", lambda w: max(w & 0xFF, 2))
    points = skew_points(plan)
    events = []
    last = [None] * NUM_INPUTS
    last_epoch = [None] * NUM_INPUTS
    for position in range(len(hits)):
        port = int(hits.cycle[position])
        index = int(hits.input_id[position])
        if port < datapath.FILL_MAX:
            raise CaseError("hit at cycle %d falls before the tables are surely ready" % port)
        first = np.searchsorted(enable.hi, port, side="left")
        started = np.searchsorted(enable.lo, port, side="right")
        bits = {(int(enable.values[k]) >> index) & 1 for k in range(first, started + 1)}
        if len(bits) != 1:
            raise CaseError("input %d hit at cycle %d while its CH_EN bit changes" %
                            (index, port))
        if not bits.pop():
            continue

        # The first event since the input was enabled is always kept
        epoch = sum(1 for k in range(first) if (int(enable.values[k + 1]) >> index) & 1 and
                    not (int(enable.values[k]) >> index) & 1)
        code = int(code_of(delays[index], hits.elapsed[position:position + 1],
                           hits.flip_a[position:position + 1],
                           hits.flip_b[position:position + 1])[0])
        time = (int(counts.count([port])[0]) * FINE - LINEAR[max(code, 1) - 1] +
                skew_at(points[index], port))
        limit = dead.value(port - FRONT_END_SLACK, port + FRONT_END_SLACK,
                           " near input %d hit at cycle %d" % (index, port)) * FINE
        kept = last[index] is None or epoch != last_epoch[index] or time - last[index] >= limit
        if kept:
            last[index] = time
            last_epoch[index] = epoch
        events.append({"port": port, "input": index, "time": time, "code": code,
                       "kept": kept})
    return events


def merge_leaves(events, counts):
    """Cycle in which each kept event leaves its merge FIFO. It arrives nine cycles after its
    port cycle and leaves in the first cycle x, two or more cycles after that, in which it is
    before {C, 12'b0} - 8192 with C the count of port cycle x - 11 and is one of the two
    oldest such events."""
    kept = [k for k in range(len(events)) if events[k]["kept"]]
    order = sorted(kept, key=lambda k: events[k]["port"])
    heap = []
    position = 0
    cycle = None
    while position < len(order) or heap:
        if not heap:
            cycle = max(cycle or 0, events[order[position]]["port"] + FIRST_LEAVE_CYCLES)
        while (position < len(order) and
               events[order[position]]["port"] + FIRST_LEAVE_CYCLES <= cycle):
            event = events[order[position]]
            heapq.heappush(heap, (event["time"], event["input"], order[position]))
            position += 1
        bound = int(counts.count([cycle - BOUND_LAG_CYCLES])[0]) * FINE + SKEW_MOST_NEGATIVE
        for _ in range(LANES):
            if heap and heap[0][0] < bound:
                events[heapq.heappop(heap)[2]]["leave"] = cycle
        cycle += 1
    for event in events:
        if not event["kept"]:
            # Dropped at the mask, so it stops counting in p + 9
            event["leave"] = event["port"] + MERGE_CYCLES - 1


class IdleStatus:
    """CH_STAT.IDLE of every input in every cycle."""

    def __init__(self, events):
        self.spans = [[] for _ in range(NUM_INPUTS)]
        for event in events:
            # Counts from the cycle after its take until the cycle it leaves
            self.spans[event["input"]].append((event["port"] + TAKE_CYCLES + 1, event["leave"]))
        self.starts = []
        self.ends = []
        for index in range(NUM_INPUTS):
            merged = []
            for first, last in sorted(self.spans[index]):
                if merged and first <= merged[-1][1] + 1:
                    merged[-1][1] = max(merged[-1][1], last)
                else:
                    merged.append([first, last])
            self.starts.append(np.array([m[0] for m in merged], dtype=np.int64))
            self.ends.append(np.array([m[1] for m in merged], dtype=np.int64))

    def idle(self, index, cycle):
        position = np.searchsorted(self.starts[index], cycle, side="right") - 1
        return position < 0 or cycle > self.ends[index][position]

    def word(self, cycle):
        # An input that the stimulus leaves out never leaves IDLE
        absent = ALL_IDLE & ~((1 << NUM_INPUTS) - 1)
        return absent | sum(int(self.idle(i, cycle)) << i for i in range(NUM_INPUTS))


def decide(plan, status, events):
    """Decisions that the hits imply for the plan's accesses."""
    decisions = {}
    for transfer in plan.transfers:
        seen = transfer["setup"] - 1
        if transfer["kind"] == "read":
            decisions[transfer["key"]] = status.word(seen)
        elif transfer["kind"] == "write":
            decisions[transfer["key"]] = bool(status.idle(transfer["input"], seen))
        if "last_poll" in transfer:
            # The input stays disabled until the polls end, so only hits before the clearing
            # write count, whatever this pass placed after it
            number, index, clear = transfer["last_poll"]
            drain = IdleStatus([e for e in events if e["input"] != index or e["port"] < clear])
            first = [t for t in plan.transfers if t.get("purpose") == "poll %d" % number][0]
            polls = 1
            while not drain.idle(index, first["setup"] + ACCESS_CYCLES * (polls - 1) - 1):
                polls += 1
                if polls > POLL_LIMIT:
                    raise CaseError("input %d is not idle after %d polls" % (index, POLL_LIMIT))
            decisions[("polls", number)] = polls
    return decisions


def frame_zones(expected):
    return sorted((cycle - 16, cycle + HOLD_GUARD)
                  for cycle in getattr(expected, "boundary_cycles", {}).values())


def check_zones(plan, zones):
    for transfer in plan.transfers:
        if transfer["kind"] not in ("read", "write"):
            continue
        seen = transfer["setup"] - 1
        for low, high in zones:
            if low <= seen <= high:
                raise CaseError("%s at cycle %d is decided near a frame boundary" %
                                (transfer["kind"], transfer["setup"]))


def write_plan(out_dir, plan, events, status):
    leaves = {}
    for event in events:
        leaves[(event["input"], event["port"])] = event
    with open(os.path.join(out_dir, "skew_plan.txt"), "w") as handle:
        handle.write("# script line, setup cycle, access, expectation\n")
        for transfer in plan.transfers:
            line = transfer["line"] + 1
            if transfer["kind"] == "write":
                text = "SKEW%d <- %d %s (IDLE %d in cycle %d)" % (
                    transfer["input"], transfer["value"],
                    "taken" if transfer["taken"] else "refused",
                    int(status.idle(transfer["input"], transfer["setup"] - 1)),
                    transfer["setup"] - 1)
                if "probe_port" in transfer:
                    event = leaves.get((transfer["input"], transfer["probe_port"]))
                    text += ", hit at port %d (offset %+d, code %d" % (
                        transfer["probe_port"], transfer["offset"], transfer["code"])
                    if event is not None:
                        text += ", time %d, leaves the merge in %d, idle again in %d" % (
                            event["time"], event["leave"], event["leave"] + 1)
                    text += ")"
            elif transfer["kind"] == "read":
                text = "CH_STAT reads %03x (%s)" % (transfer["value"], transfer["purpose"])
            elif transfer["kind"] == "skew_read":
                text = "SKEW%d reads %08x" % (transfer["input"], transfer["value"])
            else:
                text = transfer["text"]
            handle.write("%d %d %s\n" % (line, transfer["setup"], text))


# The outcome of every write and the value of every read follow from the hits, and the hits
# that the sources leave depend on the script, so we expand, generate and decide again until
# nothing changes. Each access takes exactly two cycles, because the host stays off, so every
# setup phase is known in advance.
def generate(case, case_path, out_dir):
    decisions = {}
    zones = []
    saved_window = script_module.ACCESS_MAX_ALONE
    script_module.ACCESS_MAX_ALONE = ACCESS_WINDOW
    try:
        for attempt in range(MAX_PASSES):
            plan = Expander(case, decisions, zones).expand()
            flat = dict(case)
            flat["script"] = plan.steps
            flat["extra_hits"] = list(case.get("extra_hits", [])) + plan.hits
            flat.setdefault("checks", {})
            capture = Capture(plan)
            runs.run_core(flat, case_path, out_dir, build=capture.build,
                          removal=capture.removal)
            hits, script, expected = capture.result
            delays = runs.delays_of(case)
            events = taken_events(hits, delays, script, expected.counts, plan)
            merge_leaves(events, expected.counts)
            status = IdleStatus(events)
            new_zones = frame_zones(expected)
            new_decisions = decide(plan, status, events)
            if new_decisions == decisions and new_zones == zones:
                break
            decisions, zones = new_decisions, new_zones
        else:
            raise CaseError("the decisions did not settle in %d passes" % MAX_PASSES)
    finally:
        script_module.ACCESS_MAX_ALONE = saved_window
    check_zones(plan, zones)
    drops = [sum(1 for e in events if e["input"] == i and not e["kept"])
             for i in range(NUM_INPUTS)]
    if " ".join(str(v) for v in drops) != expected.meta.get("dead_time_drops"):
        raise CaseError("dead-time drops %s, the core has %s" %
                        (drops, expected.meta.get("dead_time_drops")))
    write_plan(out_dir, plan, events, status)
    writes = [t for t in plan.transfers if t["kind"] == "write"]
    reads = [t for t in plan.transfers if t["kind"] == "read"]
    print("  settled after %d passes: %d SKEW writes (%d taken), %d CH_STAT reads (%d with an "
          "input busy)" % (attempt + 1, len(writes), sum(t["taken"] for t in writes), len(reads),
                           sum(t["value"] != ALL_IDLE for t in reads)))
    return 0
