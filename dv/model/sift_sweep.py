"""Sifting cases that sweep a write over the cycles around pulses at known port cycles."""

import bisect
import os

import abq_model
import checker
import datapath
import decoy
import runs
import sifting
from dma_errors import Bus
from sift_cases import pulse_hits
from stimulus import SLOTS_PER_PILOT, TICKS_PER_CYCLE, pilot_grid

# The specification names a cycle inside the block for each outcome (the commit, the take of
# a snapshot, RUN falling at the slot map) but not its distance K from a port cycle, so the
# model predicts every K in this range and the check keeps the ones that match
K_RANGE = range(-60, 70)

# Settings of the commit sweep: the first value is the one in use before the sweep
COMMIT_VALUES = {
    "GATE_CFG": ({"GATE_START": 400, "GATE_END": 3700}, {"GATE_START": 3000, "GATE_END": 3700}),
    "SIFT_CTRL": ({"ENABLE": 1, "MULTI": 1, "DROP": 0}, {"ENABLE": 1, "MULTI": 0, "DROP": 8}),
    "SIFT_CTRL_ENABLE": ({"ENABLE": 1, "MULTI": 1, "DROP": 0},
                         {"ENABLE": 0, "MULTI": 1, "DROP": 0}),
    "SIFT_MAP": ("0x00732AA3", "0x00732A73"),
    "SIFT_EARLY": ({"START": 0, "END": 2048}, {"START": 0, "END": 512}),
    "SIFT_LATE": ({"START": 2048, "END": 4096}, {"START": 3500, "END": 4096}),
    "SIFT_ACCEPT": ({"START": 0, "END": 4096}, {"START": 0, "END": 1000}),
    "SIFT_SEED": ("0x12345678", "0x9E3779B9"),
}

# Sweeps that write the same register with other values
REGISTER_OF = {"SIFT_CTRL_ENABLE": "SIFT_CTRL"}

# Pulses of every frame of the commit sweep: slot after the frame start, phase, inputs. The
# first is the frame's first record, so it places the frame start, and each later one shows
# one setting: the windows, the map, DROP and squashing with the generator.
COMMIT_PATTERN = [
    (0, 0.5, [7]),
    (30, 0.25, [0]),
    (60, 0.75, [0]),
    (90, 0.5, [2]),
    (120, 0.25, [1]),
    (150, 0.05, [3]),
    (180, 0.25, [4, 5]),
    (220, 0.25, [4, 5]),
    (260, 0.75, [4, 5]),
    (300, 0.75, [4, 5]),
]
# Cycles by which a record has surely reached the DMA from its port cycle
FIRST_OWED = 60
# A run that holds whole frames starts this many cycles before its first frame start,
# beyond a record's latency
FRAME_RUN_LEAD = datapath.LATENCY_MAX + 50
# A register is put back to its first value this many cycles into the rest frame
RESTORE_AT = 70


def slot_cycles(pilot):
    _, period = pilot_grid(pilot)
    return period / SLOTS_PER_PILOT / TICKS_PER_CYCLE


def port_of(case, delays, slot, phase, input_id):
    """Port cycle of a pulse placed on the pilot's undisturbed grid."""
    entry = pulse_hits({"pilot": case["pilot"], "sift_pulses": [[slot, [input_id], phase]]},
                       delays)[0]
    return int(entry[0])


def with_gate(item, gate):
    word = item["words"][0]
    flag = int(datapath.in_gate((word >> 44) & 0xFFF, gate & 0xFFF, (gate >> 16) & 0xFFF))
    copy = dict(item)
    copy["words"] = [(word & ~(1 << 59)) | flag << 59]
    return copy


# Commit sweep
def plan_commit(case, delays):
    spec = case["sweep"]
    length = 256 * (int(spec["len_pilots_m1"]) + 1)
    first_offset, last_offset = (int(v) for v in spec["offsets"])
    registers = spec.get("registers", list(COMMIT_VALUES))
    frame = int(spec["first_frame"])
    pulses = []
    points = []
    restores = []
    # Frames of the pattern: one before the sweep, then a swept and a rest frame per point
    frames = [frame - 1]
    for name in registers:
        count = 0
        for offset in range(first_offset, last_offset + 1):
            points.append({"register": REGISTER_OF.get(name, name), "offset": offset,
                           "frame": frame, "value": COMMIT_VALUES[name][1 - count % 2]})
            frames += [frame, frame + 1]
            count += 1
            frame += 2
        if count % 2:
            restores.append({"register": REGISTER_OF.get(name, name), "frame": frame - 1,
                             "value": COMMIT_VALUES[name][0]})
    frames.append(frame)
    deciding = {}
    for number in frames:
        for slot, phase, inputs in COMMIT_PATTERN:
            pulses.append([number * length + slot, inputs, phase])
        deciding[number] = port_of(case, delays, number * length, COMMIT_PATTERN[0][1],
                                   COMMIT_PATTERN[0][2][0])
    writes = []
    for point in points:
        cycle = deciding[point["frame"]] + point["offset"]
        writes.append({"cycle": cycle, "name": point["register"], "value": point["value"],
                       "point": point})
    for restore in restores:
        writes.append({"cycle": deciding[restore["frame"]] + RESTORE_AT,
                       "name": restore["register"], "value": restore["value"], "point": None})
    writes.sort(key=lambda w: w["cycle"])
    for before, after in zip(writes, writes[1:]):
        if after["cycle"] - before["cycle"] < 4:
            raise datapath.CaseError("writes at cycles %d and %d are too close" %
                                     (before["cycle"], after["cycle"]))
    steps = []
    for write in writes:
        steps.append(["wait_cycle", write["cycle"]])
        steps.append(["wr", write["name"], write["value"]])
    return {"pulses": pulses, "steps": steps, "writes": writes, "deciding": deciding,
            "hidden": {REGISTER_OF.get(name, name) for name in registers}, "length": length,
            "last_cycle": deciding[frames[-1]] + 400}


def commit_variants(expected, script, plan):
    """The sifted stream under every K: a write with setup cycle s is taken by the first
    frame whose first record has port cycle p with s - p <= K."""
    segment = expected.segment
    run = segment.timeline("RUN", lambda w: w & 1)
    rise = [lo for lo, hi, old, new in run.changes() if new == 1][0]
    initial = {}
    for name in list(sifting.REGISTERS) + ["GATE_CFG"]:
        initial[name] = segment.timeline(name).value(rise)
    frames = sorted({item["frame"] for item in expected.items})
    # The frame of each first pulse, from its record
    first_input = COMMIT_PATTERN[0][2][0]
    by_cycle = {item["cycle"]: item["frame"] for item in expected.items
                if item["kind"] == "det" and item["words"][0] >> 60 == first_input}
    deciding = {}
    for number, cycle in plan["deciding"].items():
        if cycle not in by_cycle:
            raise datapath.CaseError("no record of the first pulse at cycle %d" % cycle)
        deciding[by_cycle[cycle]] = cycle
    writes = [w for w in plan["writes"]]
    encoded = {}
    for write in writes:
        event = next(e for e in script.events if e.kind == "write" and
                     e.name == write["name"] and e.lo - 1 == write["cycle"])
        encoded[id(write)] = event.value
    variants = []
    by_frames = FrameSifter(expected.items, 1)
    for k in K_RANGE:
        configs = {}
        seeds = seeds_before(script, rise)
        values = dict(initial)
        pending = list(writes)
        gates = {}
        for number in frames:
            limit = deciding.get(number)
            while pending and limit is not None and pending[0]["cycle"] - limit <= k:
                write = pending.pop(0)
                values[write["name"]] = encoded[id(write)]
                if write["name"] == "SIFT_SEED":
                    seeds += 1
            if limit is None and min(deciding) < number < max(deciding):
                raise datapath.CaseError("frame %d has no first pulse to place it" % number)
            configs[number] = sifting.SiftConfig.from_registers(
                {name: values[name] for name in sifting.REGISTERS}, seeds)
            gates[number] = values["GATE_CFG"]
        add_variant(variants, k, by_frames.run(configs, gates))
    return variants


class FrameSifter:
    """The sifted stream built frame by frame. A frame start closes every group and word,
    so only the generator state crosses it, and a frame's output is kept for reuse under
    the same settings and generator state."""

    def __init__(self, items, seed):
        self.segments = []
        for item in items:
            if item["kind"] == "frame" or not self.segments:
                self.segments.append([])
            self.segments[-1].append(item)
        self.seed = seed
        self.cache = {}

    def run(self, configs, gates):
        state = (self.seed, 0)
        output = []
        for number, segment in enumerate(self.segments):
            frame = segment[0]["frame"]
            config = configs[frame]
            key = (number, tuple(sorted(config.registers().items())), config.seed_writes,
                   gates[frame], state)
            if key not in self.cache:
                result = sifting.SiftResult()
                sifter = sifting._Sifter(result, state[0])
                sifter.seed_writes = state[1]
                for item in segment:
                    if item["kind"] == "frame":
                        sifter.switch(config)
                        result.items.append(item)
                    else:
                        sifter.record(with_gate(item, gates[frame]), config, 0)
                sifter.close_all((0, 0))
                self.cache[key] = (result.items, (sifter.x, sifter.seed_writes))
            items, state = self.cache[key]
            output += items
        result = sifting.SiftResult()
        result.items = output
        return result


# Snapshot sweep
def plan_snapshot(case, delays):
    """Points of one pattern each: a squashed group, the record that closes it and opens the
    next group, a raw record that closes the word, a drop-mode and an inconclusive record
    inside the open group, and the record that closes it. The snapshot is written at a
    swept offset from the pattern's first pulse."""
    spec = case["sweep"]
    first_offset, last_offset = (int(v) for v in spec["offsets"])
    spacing = int(spec.get("spacing_slots", 1024))
    length = 256 * (int(spec["len_pilots_m1"]) + 1)
    pattern = [(0, 0.25, [0, 1]), (40, 0.25, [2]), (80, 0.5, [6]), (120, 0.5, [5]),
               (160, 0.05, [3]), (200, 0.75, [4])]
    slot = int(spec["first_slot"])
    pulses = []
    steps = []
    points = []
    margin = 1200
    for offset in range(first_offset, last_offset + 1):
        while (slot % length) < margin or (slot % length) > length - margin:
            slot += spacing
        for place, phase, inputs in pattern:
            pulses.append([slot + place, inputs, phase])
        reference = port_of(case, delays, slot, pattern[0][1], pattern[0][2][0])
        cycle = reference + offset
        label = "snap%d" % len(points)
        points.append({"cycle": cycle, "offset": offset, "reference": reference,
                       "label": label})
        steps.append(["wait_cycle", cycle])
        steps.append(["wr", "STATS_CTRL", 1])
        steps.append(["wait", 4])
        for number in range(sifting.NUM_COUNTS):
            steps.append(["rd_log", "SIFT_COUNT%d" % number, "%s_sift%d" % (label, number)])
        for input_id in range(8):
            steps.append(["rd_log", "STATS_COUNT%d" % input_id, "%s_stats%d" % (label,
                                                                              input_id)])
        slot += spacing
    return {"pulses": pulses, "steps": steps, "points": points, "hidden": set(),
            "length": length, "last_cycle": points[-1]["cycle"] + 400}


# RUN = 0 sweep
def plan_run_stop(case, delays):
    """Runs of a few records each. The run's last record has a known port cycle p, and RUN
    is written 0 with its setup phase in p + offset, for every offset of the range and for
    each of the case's scenarios, while DMA_STAT is read back to back before and after."""
    spec = case["sweep"]
    first_offset, last_offset = (int(v) for v in spec["offsets"])
    length = 256 * (int(spec["len_pilots_m1"]) + 1)
    per_slot = slot_cycles(case["pilot"])
    spacing = int(spec.get("spacing_slots", 5120))
    slot = int(spec["first_slot"])
    scenarios = spec["scenarios"]
    pulses = []
    steps = []
    points = []
    sweeps = []
    for scenario in scenarios:
        for parity in scenario.get("parities", [0]):
            for offset in range(first_offset, last_offset + 1):
                for gap in scenario.get("gaps", [None]):
                    chosen = scenario
                    if gap is not None:
                        chosen = dict(scenario, restart=dict(scenario["restart"], gap=gap))
                    sweeps.append((chosen, parity, offset))
    for scenario, parity, offset in sweeps:
        pattern = [tuple(entry) for entry in scenario["pattern"]]
        whole = int(scenario.get("frames", 0))
        if whole:
            # The run holds whole frames, each with the pattern, and ends in the frame after
            # them. Its frame starts lie more than a record latency inside the run.
            boundary = -(-slot // length) * length
            pad = int(spec["pad_slots"])
            for number in range(whole):
                for place, phase, inputs in pattern:
                    pulses.append([boundary + number * length + pad + place, inputs, phase])
            rise = port_of(case, delays, boundary, 0.5, pattern[0][2][0]) - FRAME_RUN_LEAD
            slot = boundary + whole * length + pad
            stop_slot = slot + pattern[-1][0] + int((last_offset + 100) / per_slot)
            if stop_slot >= boundary + (whole + 1) * length:
                raise datapath.CaseError("the run of %s meets the frame start after it" %
                                         scenario["name"])
        else:
            # Keep every frame start out of the run and away from RUN's edges
            while True:
                start_slot = slot
                stop_slot = slot + pattern[-1][0] + int(800 / per_slot)
                boundary = -(-(start_slot - int(500 / per_slot)) // length) * length
                if boundary > stop_slot:
                    break
                slot = boundary + int(600 / per_slot)
        for place, phase, inputs in pattern:
            pulses.append([slot + place, inputs, phase])
        last = pattern[-1]
        reference = port_of(case, delays, slot + last[0], last[1], last[2][0])
        first = port_of(case, delays, slot + pattern[0][0], pattern[0][1],
                        pattern[0][2][0])
        if whole:
            first = port_of(case, delays, boundary + pad + pattern[0][0], pattern[0][1],
                            pattern[0][2][0])
            if reference + first_offset - datapath.LATENCY_MAX - 20 < port_of(
                    case, delays, slot - pad, 0.5, pattern[0][2][0]):
                raise datapath.CaseError("the last frame start of %s is too close to RUN = 0" %
                                         scenario["name"])
        else:
            rise = first - 200
        label = "stop%d" % len(points)
        stop = reference + offset
        points.append({"label": label, "offset": offset, "reference": reference,
                       "stop": stop, "scenario": scenario["name"], "first": first,
                       "parity": parity})
        if whole:
            points[-1]["frames"] = whole
        steps.append(["wait_cycle", rise - 50])
        steps.append(["wr", "SIFT_CTRL", scenario["sift_ctrl"]])
        steps.append(["wait_cycle", rise])
        steps.append(["mark", "open_" + label])
        steps.append(["wr", "RUN", 1])
        steps.append(["wait_cycle", stop - 40])
        steps.append(["watch", "DMA_STAT", 36, "pre_" + label])
        steps.append(["wait_cycle", stop])
        steps.append(["mark", "quiet_" + label])
        steps.append(["wr", "RUN", 0])
        restart = scenario.get("restart")
        if restart is not None:
            # RUN = 1 again while the first run drains, a short second run, its RUN = 0
            steps.append(["wait", int(restart["gap"])])
            steps.append(["wr", "RUN", 1])
            second = stop + int(restart["pulse_after"])
            slot_of = slot + last[0] + int(round((second - reference) / per_slot))
            for place, phase, inputs in restart["pattern"]:
                pulses.append([slot_of + place, inputs, phase])
            points[-1]["stop2"] = stop + int(restart["stop_after"])
            points[-1]["gap"] = int(restart["gap"])
            if "ring_wr_after" in restart:
                # RING_WR as the first run's report would leave it
                steps.append(["wait_cycle", stop + int(restart["ring_wr_after"])])
                steps.append(["rd_log", "RING_WR", "ring_wr_" + label])
            steps.append(["wait_cycle", points[-1]["stop2"]])
            steps.append(["mark", "again_" + label])
            steps.append(["wr", "RUN", 0])
        # Reads take two cycles, so the odd runs start a cycle later to see the others
        if parity:
            steps.append(["wait", 1])
        steps.append(["watch", "DMA_STAT", int(spec.get("watch_cycles", 400)),
                      "post_" + label])
        steps.append(["poll_until", "DMA_STAT", "0x1", "0x1", points[-1].get("stop2", stop) +
                      int(spec.get("idle_by", 500)), "idle_" + label])
        if whole:
            # The result of the run's whole frames, which its end closed
            steps.append(["decoy", "read", 1])
            slot = boundary + (whole + 3) * length
        else:
            slot += spacing
    return {"pulses": pulses, "steps": steps, "points": points, "hidden": {"RUN", "SIFT_CTRL"},
            "length": length, "last_cycle": points[-1]["stop"] + 600}


def run_stop_variants(expected, script, plan):
    """Under every K a record with port cycle q sees the RUN write of the latest setup cycle
    w with q - w >= K, and it is sent in that write's run when the write set RUN. So RUN = 0
    written in s ends a run with the records of q - s < K, and a frame start outside every
    run is not sent."""
    segment = expected.segment
    writes = sorted((e.lo - 1, e.value & 1) for e in script.events if e.kind == "write" and
                    e.name == "RUN")
    ctrl = sorted((e.lo - 1, e.value) for e in script.events if e.kind == "write" and
                  e.name == "SIFT_CTRL")
    rises = [cycle for cycle, value in writes if value]
    falls = [cycle for cycle, value in writes if not value]
    if len(rises) != len(falls) or any(r > f for r, f in zip(rises, falls)):
        raise datapath.CaseError("every run must end with RUN = 0")
    configs = []
    for rise in rises:
        value = [v for c, v in ctrl if c < rise][-1]
        configs.append(sifting.SiftConfig.from_registers(
            {"SIFT_CTRL": value, **fixed_sift(segment, rise)}, seeds_before(script, rise)))
    cycles = [cycle for cycle, _ in writes]
    variants = []
    for k in K_RANGE:
        members = [[] for _ in rises]
        for item in expected.items:
            if item["kind"] == "det":
                index = bisect.bisect_right(cycles, item["cycle"] - k) - 1
                if index >= 0 and writes[index][1]:
                    members[rises.index(writes[index][0])].append(item)
            else:
                for number, (rise, fall) in enumerate(zip(rises, falls)):
                    if rise + datapath.LATENCY_MAX < item["cycle"] < fall - datapath.LATENCY_MAX:
                        members[number].append(item)
        items = []
        ends = []
        settings = {}
        for number, fall in enumerate(falls):
            for item in members[number]:
                settings[id(item)] = configs[number]
            items += members[number]
            ends.append((len(items), (fall, fall)))
        result = sifting.sift_items(items, lambda item: settings[id(item)], ends, latency=0)
        # The decoy counters take the records and groups of each run
        result.members = items
        add_variant(variants, k, result)
    return variants


def seeds_before(script, cycle):
    """SIFT_SEED writes taken by a cycle, so the generator is loaded with the last one."""
    return sum(1 for e in script.events if e.kind == "write" and e.name == "SIFT_SEED" and
               not e.error and e.hi < cycle)


def fixed_sift(segment, cycle):
    return {name: segment.timeline(name).value(cycle)
            for name in sifting.REGISTERS if name != "SIFT_CTRL"}


# Shared steps
def run_ends(expected, items):
    segment = expected.segment
    run = segment.timeline("RUN", lambda w: w & 1)
    ends = []
    for lo, hi, old, new in run.changes():
        if new == 0:
            position = sum(1 for item in items if item["cycle"] < lo)
            ends.append((position, (lo, hi)))
    return ends


def add_variant(variants, k, result):
    words = [w for item in result.items for w in item["words"]]
    optional = [position for position, item in enumerate(result.items) if item["optional"]]
    for variant in variants:
        if variant["words"] == words and variant["optional"] == optional:
            variant["k"].append(k)
            return
    variants.append({"k": [k], "words": words, "optional": optional, "result": result})


def write_variant(out_dir, number, variant):
    path = os.path.join(out_dir, "variant_%d.txt" % number)
    with open(path, "w") as handle:
        optional = set(variant["optional"])
        position = 0
        for index, item in enumerate(variant["result"].items):
            for word in item["words"]:
                handle.write("%016x%s\n" % (word, " optional" if index in optional and
                                            word == item["words"][0] else ""))
                position += 1


def read_variant(out_dir, number):
    words = []
    optional = set()
    with open(os.path.join(out_dir, "variant_%d.txt" % number)) as handle:
        for line in handle:
            parts = line.split()
            if not parts:
                continue
            if len(parts) > 1:
                optional.add(len(words))
            words.append(int(parts[0], 16))
    items = []
    index = 0
    while index < len(words):
        if words[index] >> 60 == checker.CODE_FRAME:
            items.append({"words": words[index:index + 2], "frame": True,
                          "optional": index in optional, "index": index})
            index += 2
        else:
            items.append({"words": [words[index]], "frame": False, "optional": False,
                          "index": index})
            index += 1
    return items


def count_log(result, close_delay):
    """Each count of the model's log as (index, amount, cycle at which it is taken into an
    interval, less K): records at their port cycle, closes two cycles after the closer."""
    entries = []
    closing = {sifting.SQUASHED, sifting.MULTI_DROP, sifting.WORDS} | set(range(4))
    for low, high, index, amount in result.log:
        entries.append((index, amount, low + (close_delay if index in closing else 0)))
    return entries


PLANNERS = {"commit": plan_commit, "snapshot": plan_snapshot, "run_stop": plan_run_stop}


def generate(case, case_path, out_dir):
    spec = case["sweep"]
    kind = spec["kind"]
    delays = runs.delays_of(case)
    plan = PLANNERS[kind](case, delays)
    case = dict(case)
    case["sift_pulses"] = plan["pulses"]
    case["extra_hits"] = pulse_hits(case, delays)
    del case["sift_pulses"]
    script = []
    for step in case["script"]:
        if step[0] == "sweep":
            script += plan["steps"]
        elif step[0] == "wait_cycle" and int(step[1]) == 0:
            # Past the last pulse of the sweep
            script.append(["wait_cycle", plan["last_cycle"]])
        else:
            script.append(step)
    # An end step at 0 ends the case shortly after the last step, with the pilot
    if any(step[0] == "end" and int(step[1]) == 0 for step in script):
        probe = [step for step in script if step[0] != "end"] + [["end", 1 << 40]]
        compiled = runs.timed_script(dict(case, script=probe), delays)
        last = max(compiled.hi, plan["last_cycle"]) + 500
        script = [["end", last] if step[0] == "end" else step for step in script]
        case["pilot"] = dict(case["pilot"], stop_cycle=last - 200)
    case["script"] = script
    found = {}

    original_build = abq_model.build
    original_apply = sifting.apply

    def build(build_case, build_delays, hits, build_script):
        # The record model sees the swept registers at their values when the run starts
        events = build_script.events
        rise = next(e.lo for e in events if e.kind == "write" and e.name == "RUN" and
                    e.value & 1)
        build_script.events = [e for e in events if not (
            e.kind == "write" and e.name in plan["hidden"] and e.lo > rise + 2)]
        try:
            return original_build(build_case, build_delays, hits, build_script)
        finally:
            build_script.events = events

    def apply(expected, build_script):
        if kind == "commit":
            variants = commit_variants(expected, build_script, plan)
        elif kind == "run_stop":
            variants = run_stop_variants(expected, build_script, plan)
        else:
            items = expected.items
            config = fixed_config(expected, build_script)
            result = sifting.sift_items(items, lambda item: config,
                                        run_ends(expected, items), latency=0)
            variants = []
            add_variant(variants, K_RANGE[0], result)
            variants[0]["k"] = list(K_RANGE)
        found["records"] = [(item["words"][0] >> 60, item["cycle"]) for item in expected.items
                            if item["kind"] == "det"]
        expected.items = variants[0]["result"].items
        expected.sift = variants[0]["result"]
        expected.meta["sift_counts"] = " ".join(str(c) for c in
                                                variants[0]["result"].counts)
        found["variants"] = variants
        return variants[0]["result"]

    def count_reads(result, build_script, segment):
        return []

    # The record model saw one run, so the decoy counters take the sweep's own records
    def decoy_apply(decoy_case, expected, records, groups, build_script):
        if kind != "run_stop":
            raise datapath.CaseError("the decoy counters are modelled only in the RUN = 0 sweep")
        try:
            if any(point.get("frames") for point in plan["points"]):
                decoy.apply_runs(expected, found["variants"], build_script)
            else:
                decoy.apply_outside_frames(expected, expected.items, build_script)
        except ValueError as error:
            raise datapath.CaseError("decoy model: %s" % error)

    saved_reads = sifting.count_reads
    saved_decoy = decoy.apply
    abq_model.build = build
    sifting.apply = apply
    sifting.count_reads = count_reads
    decoy.apply = decoy_apply
    try:
        runs.run_core(case, case_path, out_dir)
    finally:
        abq_model.build = original_build
        sifting.apply = original_apply
        sifting.count_reads = saved_reads
        decoy.apply = saved_decoy

    variants = found["variants"]
    pairs = [("extension", "sift_sweep"), ("sweep_kind", kind), ("variants", len(variants))]
    if "wb_address" in spec:
        pairs.append(("wb_address", spec["wb_address"]))
    pairs.append(("ring_base", case["ring"]["base"]))
    for number, variant in enumerate(variants):
        write_variant(out_dir, number, variant)
        pairs.append(("variant_k", "%d %s" % (number, " ".join(str(k) for k in variant["k"]))))
    plan_out = {"kind": kind, "points": [], "writes": []}
    if kind == "commit":
        plan_out["writes"] = [{"cycle": w["cycle"], "name": w["name"],
                               "offset": w["point"]["offset"] if w["point"] else None}
                              for w in plan["writes"]]
    else:
        plan_out["points"] = plan["points"]
    if kind == "snapshot":
        close_delay = int(spec.get("close_delay", 2))
        plan_out["close_delay"] = close_delay
        result = variants[0]["result"]
        plan_out["log"] = count_log(result, close_delay)
        plan_out["records"] = found["records"]
    runs.write_json(out_dir, "sweep_plan.json", plan_out)
    if kind == "run_stop":
        # The record model saw one run, so count the stops here
        falls = sum(1 for step in case["script"] if step[:2] == ["wr", "RUN"] and
                    not int(step[2]) & 1)
        path = os.path.join(out_dir, "expected_meta.txt")
        with open(path) as handle:
            lines = [line for line in handle if not line.startswith("run_gaps ")]
        with open(path, "w") as handle:
            handle.writelines(lines)
        pairs.append(("run_gaps", falls))
    runs.append_meta(out_dir, pairs)
    print("  %d variants over K = %d..%d" % (len(variants), K_RANGE[0], K_RANGE[-1]))
    return 0


def fixed_config(expected, script):
    segment = expected.segment
    run = segment.timeline("RUN", lambda w: w & 1)
    rise = [lo for lo, hi, old, new in run.changes() if new == 1][0]
    return sifting.SiftConfig.from_registers(
        {name: segment.timeline(name).value(rise) for name in sifting.REGISTERS},
        seeds_before(script, rise))


# The check
def check(out_dir):
    meta = checker.read_meta(os.path.join(out_dir, "expected_meta.txt"))
    plan = runs.read_json(out_dir, "sweep_plan.json")
    kind = plan["kind"]
    seen = runs.seen_words(out_dir)
    failures = []
    matching = []
    for text in meta.get("variant_k", []):
        number, *ks = text.split()
        items = read_variant(out_dir, int(number))
        comparison = checker.Comparison(items, seen)
        if comparison.mismatch is None and not comparison.markers:
            matching += [int(k) for k in ks]
    print("ring stream: %d words, %d variants, the stream matches for K in %s" % (
        len(seen), len(meta.get("variant_k", [])), spans(matching) or "none"))
    if not matching:
        failures.append("no K makes the model's stream equal to the ring")
    elif kind == "commit" and len(set(matching)) != 1:
        failures.append("the sweep does not place the commit to one cycle (K in %s)" %
                        spans(matching))
    for index, problem in checker.invariants(seen, int(meta.get("run_gaps", ["0"])[0]))[:10]:
        failures.append("invariant: seen word %d: %s" % (index, problem))
    events = runs.logged_events(out_dir)
    regs = runs.logged_registers(out_dir)
    if kind == "commit":
        failures += check_write_cycles(out_dir, plan)
    elif kind == "snapshot":
        matching, more = check_snapshots(plan, regs, matching)
        failures += more
    elif kind == "run_stop":
        more = check_stops(plan, events, meta, matching, regs)
        failures += more
    for failure in failures:
        print("FAIL: " + failure)
    ok = not failures
    print("SWEEP CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok


def spans(values):
    values = sorted(set(values))
    parts = []
    for value in values:
        if parts and parts[-1][1] == value - 1:
            parts[-1][1] = value
        else:
            parts.append([value, value])
    return ", ".join("%d" % a if a == b else "%d..%d" % (a, b) for a, b in parts)


def check_write_cycles(out_dir, plan):
    """Every swept write has its setup phase in the planned cycle."""
    failures = []
    path = os.path.join(out_dir, "gates.txt")
    if not os.path.exists(path):
        return ["gates.txt is missing; the case needs +gate_log for the write cycles"]
    logged = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "write":
                logged.append(int(parts[1]))
    logged = set(logged)
    late = [w for w in plan["writes"] if w["cycle"] not in logged]
    if late:
        failures.append("%d swept writes missed their planned setup cycle (first at %d)" %
                        (len(late), late[0]["cycle"]))
    print("%d swept writes, %d at their planned setup cycle" % (
        len(plan["writes"]), len(plan["writes"]) - len(late)))
    return failures


def check_snapshots(plan, regs, matching):
    """Counts of every snapshot under each K: the sift counts and STATS_COUNT each must fit
    one K over all snapshots."""
    failures = []
    values = {}
    for label, value in regs:
        values[label] = value
    points = plan["points"]
    log = plan["log"]
    records = plan["records"]
    fits_sift = []
    fits_stats = []
    for k in K_RANGE:
        sift_ok = True
        stats_ok = True
        previous = None
        for point in points:
            take = point["cycle"] + k
            low = previous
            counts = [0] * sifting.NUM_COUNTS
            for index, amount, cycle in log:
                if (low is None or cycle >= low) and cycle < take:
                    counts[index] += amount
            stats = [0] * 8
            for input_id, cycle in records:
                if (low is None or cycle >= low) and cycle < take:
                    stats[input_id] += 1
            for number in range(sifting.NUM_COUNTS):
                label = "%s_sift%d" % (point["label"], number)
                if values.get(label) != counts[number]:
                    sift_ok = False
            for input_id in range(8):
                label = "%s_stats%d" % (point["label"], input_id)
                if values.get(label) != stats[input_id]:
                    stats_ok = False
            previous = take
        if sift_ok:
            fits_sift.append(k)
        if stats_ok:
            fits_stats.append(k)
    print("snapshots: %d, the SIFT counts fit K in %s, STATS_COUNT fits K in %s" % (
        len(points), spans(fits_sift) or "none", spans(fits_stats) or "none"))
    if fits_sift:
        # Snapshots that fall inside a pattern, with a group or a word open
        k = fits_sift[0]
        inside = 0
        for point in points:
            take = point["cycle"] + k
            near = [c for _, _, c in log if 0 <= c - point["reference"] <= 80]
            near += [c for _, c in records if 0 <= c - point["reference"] <= 80]
            if near and min(near) < take <= max(near):
                inside += 1
        print("snapshots taken inside a pattern, with a group or a word open: %d" % inside)
    if not fits_sift:
        failures.append("no K fits the SIFT counts of every snapshot")
        report_snapshot(points, log, records, values, fits_stats)
    if not fits_stats:
        failures.append("no K fits STATS_COUNT of every snapshot")
    return matching, failures


def report_snapshot(points, log, records, values, fits_stats):
    """For the K that STATS_COUNT fits, the first snapshot whose sift counts differ."""
    if not fits_stats:
        return
    k = fits_stats[0]
    previous = None
    for point in points:
        take = point["cycle"] + k
        counts = [0] * sifting.NUM_COUNTS
        for index, amount, cycle in log:
            if (previous is None or cycle >= previous) and cycle < take:
                counts[index] += amount
        seen = [values.get("%s_sift%d" % (point["label"], n)) for n in range(sifting.NUM_COUNTS)]
        if seen != counts:
            print("  at K = %d snapshot %s (offset %d): SIFT counts %s, the model has %s" % (
                k, point["label"], point["offset"], seen, counts))
            return
        previous = take


def check_stops(plan, events, meta, matching, regs):
    """IDLE never reads 1 while a word of the run can still be written, every word of the run
    is written before IDLE, and each RUN = 0 gives one report and one flush."""
    failures = []
    bus = Bus(events)
    ring_wr = dict(regs)
    base = int(meta["ring_base"][0], 0)
    wb = int(meta["wb_address"][0], 0) if "wb_address" in meta else None
    marks = dict(bus.marks)
    rows = []
    for point in plan["points"]:
        label = point["label"]
        stop = marks.get("quiet_" + label)
        start = marks.get("open_" + label)
        if stop is None or start is None:
            failures.append("%s: marks missing" % label)
            continue
        if stop != point["stop"]:
            failures.append("%s: RUN = 0 written at cycle %d, planned for %d" %
                            (label, stop, point["stop"]))
        nxt = [c for name, c in bus.marks if name.startswith("open_") and c > stop]
        end = nxt[0] if nxt else None
        second_stop = marks.get("again_" + label)
        stops = [stop] if second_stop is None else [stop, second_stop]
        post = [w for w in bus.watches if w["label"] == "post_" + label]
        pre = [w for w in bus.watches if w["label"] == "pre_" + label]
        idle = [w["cycle"] for w in post if w["value"] & 1]
        if not idle:
            failures.append("%s: DMA_STAT.IDLE never read 1 in %d reads after RUN = 0" %
                            (label, len(post)))
            continue
        first_idle = idle[0]
        again = [w["cycle"] for w in post if w["cycle"] > first_idle and not w["value"] & 1]
        if again:
            failures.append("%s: IDLE read 0 again at cycle %d after 1 at %d" %
                            (label, again[0], first_idle))
        # Once the run's first record is surely in the DMA, IDLE stays clear until RUN = 0
        owed = [w["cycle"] for w in pre if w["value"] & 1 and w["cycle"] >= point["first"] +
                FIRST_OWED]
        if owed:
            failures.append("%s: IDLE read 1 at cycle %d, before RUN = 0 and with the run's "
                            "first record owed" % (label, owed[0]))
        data = [i for i, aw in enumerate(bus.aws) if aw["valid"] >= start and
                (end is None or aw["valid"] < end) and aw["address"] != wb]
        backs = [i for i, aw in enumerate(bus.aws) if aw["valid"] >= stop and
                 (end is None or aw["valid"] < end) and aw["address"] == wb]
        if second_stop is not None:
            # The first run's report comes before the second RUN = 0
            early = [i for i in backs if bus.aws[i]["valid"] < second_stop]
            if len(early) != 1:
                failures.append("%s: %d pointer writebacks between the two RUN = 0 writes, one "
                                "report expected" % (label, len(early)))
        last_b = max([bus.bs[i]["cycle"] for i in data + backs if i < len(bus.bs)],
                     default=None)
        late = [bus.aws[i]["valid"] for i in data + backs if bus.aws[i]["valid"] >= first_idle]
        if late:
            failures.append("%s: an AW rose at cycle %d, after IDLE read 1 at %d" %
                            (label, late[0], first_idle))
        if last_b is not None and last_b >= first_idle:
            failures.append("%s: a B of the run at cycle %d, IDLE read 1 at %d" %
                            (label, last_b, first_idle))
        if wb is not None and len(backs) != len(stops):
            failures.append("%s: %d pointer writebacks after %d RUN = 0 writes, one report "
                            "each expected" % (label, len(backs), len(stops)))
        # After the last RUN = 0 no word arrives, so a block written twice was flushed twice
        flushed = [bus.aws[i]["address"] >> 8 for i in data if bus.aws[i]["valid"] >= stops[-1]]
        if len(flushed) != len(set(flushed)):
            failures.append("%s: a block was flushed twice after RUN = 0" % label)
        if post and (post[0]["cycle"] - stops[-1]) % 2 != (point["parity"] + 2) % 2:
            failures.append("%s: the first read after RUN = 0 is at cycle %d, off its parity" %
                            (label, post[0]["cycle"]))
        if "ring_wr_" + label in ring_wr:
            rows.append("%s: RING_WR 0x%x between the two RUN = 0 writes, data bursts of the "
                        "first run up to 0x%x" % (
                            label, ring_wr["ring_wr_" + label],
                            max([bus.aws[i]["address"] + 16 * bus.aws[i]["beats"] - base
                                 for i in data if bus.aws[i]["valid"] < stops[-1]],
                                default=0)))
        rows.append("%s %s offset %d: RUN = 0 at %d, reads from %d, %d data bursts, last B "
                    "%s, IDLE first 1 at %d (%d after RUN = 0)" % (
                        label, point["scenario"], point["offset"], stops[-1],
                        post[0]["cycle"] - stops[-1] if post else -1, len(data), last_b,
                        first_idle, first_idle - stops[-1]))
    for row in rows:
        print(row)
    return failures
