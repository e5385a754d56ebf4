"""Class-table accesses against a commit of DECOY_CTRL.ENABLE = 1 swept over a frame start."""

import checker
import datapath
import decoy
import runs
from sift_cases import pulse_hits
from sift_sweep import port_of, slot_cycles, spans

# The specification places the slot map's commit in a cycle c inside the block but not its
# distance C from a port cycle, so the check tries every C of this range against the port
# cycle of the record that places the frame start
C_RANGE = range(-30, 91)
# Served table accesses take four cycles, refused ones two
SERVED_READY = 3
REFUSED_READY = 1
# Data inputs are quiet for this many cycles before each deciding pulse, so that the pulse
# is the first record of its frame and leaves the merge a fixed time after its port cycle
QUIET_BEFORE = 60
QUIET_AFTER = 2
# Cycles from the RUN = 0 write after the sweep to the end step
END_AFTER = 1000


def plan(case, delays):
    """One point per pair of frames: the swept frame, whose frame start a lone pulse places,
    and a rest frame in which the result and the table are read back."""
    spec = case["sweep"]
    length = 256 * (int(spec["len_pilots_m1"]) + 1)
    frame_cycles = length * slot_cycles(case["pilot"])
    first_offset, last_offset = (int(v) for v in spec["offsets"])
    deciding_input = int(spec.get("input", 7))
    phase = float(spec.get("phase", 0.5))
    base_word = int(spec["base_word"])
    if base_word * decoy.ENTRIES_PER_WORD < length:
        raise datapath.CaseError("the swept table words must lie above LEN")
    frame = int(spec["first_frame"])
    pulses = []
    quiet = []
    init = []
    steps = []
    points = []
    for number, offset in enumerate(range(first_offset, last_offset + 1)):
        slot = frame * length
        port = port_of(case, delays, slot, phase, deciding_input)
        pulses.append([slot, [deciding_input], phase])
        quiet.append([port - QUIET_BEFORE, port + QUIET_AFTER])
        address = base_word + 2 * number
        before = [0x3C3C0000 | (2 * number), 0x3C3C0000 | (2 * number + 1)]
        init += before
        label = "point%d" % number
        written = [0xA5A50000 | number, 0x5A5A0000 | number]
        steps += [["wait_cycle", port - 80], ["wr", "DECOY_TBL_ADDR", address],
                  ["wait_cycle", port + offset],
                  ["burst", label,
                   ["wr", "DECOY_CTRL", {"ENABLE": 1, "QUALIFY": 0}],
                   ["wr", "DECOY_CTRL", {"ENABLE": 0, "QUALIFY": 0}],
                   ["wr", "DECOY_TBL_DATA", written[0]],
                   ["rd", "DECOY_TBL_DATA"],
                   ["wr", "DECOY_TBL_DATA", written[1]]],
                  ["wait_cycle", port + int(frame_cycles) + int(spec.get("read_after", 250))],
                  ["decoy", "read", 1],
                  ["rd_log", "DECOY_TBL_ADDR", "addr_" + label],
                  ["wr", "DECOY_TBL_ADDR", address],
                  ["rd_log", "DECOY_TBL_DATA", "data0_" + label],
                  ["rd_log", "DECOY_TBL_DATA", "data1_" + label]]
        points.append({"label": label, "offset": offset, "port": port, "slot": slot,
                       "address": address, "before": before, "written": written})
        frame += 2
    table_steps = decoy.expand_script([["decoy_table", spec["table"], length]])
    table_steps.append(["wr", "DECOY_TBL_ADDR", base_word])
    table_steps += [["wr", "DECOY_TBL_DATA", "0x%08X" % value] for value in init]
    return {"pulses": pulses, "quiet": quiet, "steps": steps, "table_steps": table_steps,
            "points": points, "table_spec": spec["table"], "length": length,
            "frame_cycles": frame_cycles,
            "input": deciding_input, "last_cycle": points[-1]["port"] + 3 * int(frame_cycles)}


def generate(case, case_path, out_dir):
    delays = runs.delays_of(case)
    sweep = plan(case, delays)
    case = dict(case)
    case["sift_pulses"] = sweep["pulses"]
    case["extra_hits"] = list(case.get("extra_hits", [])) + pulse_hits(case, delays)
    del case["sift_pulses"]
    case["quiet"] = list(case.get("quiet", [])) + sweep["quiet"]
    script = []
    for step in case["script"]:
        if step[0] == "sweep":
            script += sweep["steps"]
        elif step[0] == "sweep_table":
            script += sweep["table_steps"]
        elif step[0] == "wait_cycle" and int(step[1]) == 0:
            script.append(["wait_cycle", sweep["last_cycle"]])
        else:
            script.append(step)
    # An end step at 0 ends the case shortly after the script can have reached it
    if any(step[0] == "end" and int(step[1]) == 0 for step in script):
        probe = [step for step in script if step[0] != "end"] + [["end", 1 << 40]]
        reach = runs.timed_script(dict(case, script=probe), delays).hi
        last = max(reach, sweep["last_cycle"]) + END_AFTER
        script = [["end", last] if step[0] == "end" else step for step in script]
        case["pilot"] = dict(case["pilot"], stop_cycle=last - 200)
    case["script"] = script
    # The light runs to the end of the sweep
    case["sources"] = [dict(source, stop_cycle=sweep["last_cycle"] - 200)
                       for source in case.get("sources", [])]
    found = {}

    def decoy_apply(decoy_case, expected, records, groups, build_script):
        try:
            found["points"] = frames_of_points(expected, records, sweep, build_script)
        except ValueError as error:
            raise datapath.CaseError("decoy model: %s" % error)

    saved = decoy.apply
    decoy.apply = decoy_apply
    try:
        runs.run_core(case, case_path, out_dir)
    finally:
        decoy.apply = saved
    runs.write_json(out_dir, "access_plan.json", {"points": found["points"]})
    runs.append_meta(out_dir, [("extension", "decoy_access")])
    taken = [p for p in found["points"] if p["whole"]]
    print("  %d points, each with a whole swept frame: %d" % (len(found["points"]), len(taken)))
    return 0


def frames_of_points(expected, records, sweep, script):
    """The frame that each deciding pulse opens and its counts, were ENABLE committed for it."""
    if any(e.kind == "write" and e.name in decoy.CHANGE_REGISTERS and e.name != "DECOY_CTRL"
           for e in decoy.segment_events(script) if e.lo > sweep["points"][0]["port"] - 200):
        raise ValueError("only DECOY_CTRL may be written during the sweep")
    table = decoy.table_pattern(sweep["table_spec"], sweep["length"])
    tallies, _ = decoy.frame_tallies(records, [], lambda tally: table, lambda item: 0)
    by_frame = {tally.frame: tally for tally in tallies}
    detections = [item for item in records if item["kind"] == "det"]
    points = []
    for point in sweep["points"]:
        first = [item for item in detections if item["cycle"] >= point["port"] - 4][:1]
        if not first or first[0]["cycle"] != point["port"] or \
                first[0]["words"][0] >> 60 != sweep["input"]:
            raise ValueError("the pulse at cycle %d is not a record of input %d" %
                             (point["port"], sweep["input"]))
        frame = first[0]["frame"]
        tally = by_frame.get(frame)
        opening = [item for item in records[tally.position + 1:] if item["kind"] == "det"][:1] \
            if tally is not None else []
        if opening != first:
            raise ValueError("the pulse at cycle %d does not open frame %d" %
                             (point["port"], frame))
        if tally.end is None or tally.end[3] - point["port"] < sweep["frame_cycles"] / 2:
            raise ValueError("frame %d ends too early" % frame)
        reason = decoy.whole(tally, decoy.Settings(enable=1, qualify=0, frames=1))
        points.append(dict(point, frame=frame, counts=tally.counts(), whole=reason is None,
                           reason=reason, next_start=tally.end[3]))
    return points


# The check
def check(out_dir):
    print("stream against the model:")
    passed = checker.check(out_dir)
    points = runs.read_json(out_dir, "access_plan.json")["points"]
    events = [text.split() for text in runs.logged_events(out_dir)]
    regs = {}
    for label, value in runs.logged_registers(out_dir):
        regs.setdefault(label, value)
    bursts = {}
    for parts in events:
        if parts[0] == "burst":
            label, index, setup, ready, error, data = parts[1:7]
            bursts.setdefault(label, []).append({"setup": int(setup), "ready": int(ready),
                                                 "error": int(error), "data": int(data, 16)})
    results = [decoy.parse_result(" ".join(parts)) for parts in events
               if parts[0] == "decoy_result" and parts[1] == "script"]
    failures = []
    matching = []
    for offset in C_RANGE:
        problems = judge(points, bursts, regs, results, offset)
        if not problems:
            matching.append(offset)
    print("the accesses, the table and the results match for C in %s" %
          (spans(matching) or "none"))
    if not matching:
        # Report against the C that explains the most points
        best = min(C_RANGE, key=lambda c: len(judge(points, bursts, regs, results, c)))
        problems = judge(points, bursts, regs, results, best)
        print("closest C = %d, %d problems:" % (best, len(problems)))
        failures += problems[:20]
        failures.append("no commit cycle explains every access and result")
    else:
        offset = matching[0]
        taken = [p for p in points if took_enable(p, bursts[p["label"]], offset)]
        print("commit cycle C = %d: ENABLE = 1 taken at the points with write offsets %s" %
              (offset, " ".join(str(p["offset"]) for p in taken) or "none"))
        if not taken:
            failures.append("no point's commit took ENABLE = 1, so the sweep missed the commit")
        judge(points, bursts, regs, results, offset, verbose=True)
    for failure in failures:
        print("FAIL: " + failure)
    ok = passed and not failures
    print("ACCESS CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok


def took_enable(point, burst, offset):
    """A commit in cycle c takes ENABLE as written in c, which is 1 from the cycle after the
    access cycle of the write of 1 to the access cycle of the write of 0."""
    written_one = burst[0]["setup"] + 2
    written_zero = burst[1]["setup"] + 2
    commit = point["port"] + offset
    return written_one <= commit < written_zero


def refused(point, burst, offset, setup):
    written_one = burst[0]["setup"] + 2
    written_zero = burst[1]["setup"] + 2
    enable_written = any(written_one <= cycle < written_zero for cycle in (setup, setup - 1))
    counting = took_enable(point, burst, offset) and setup >= point["port"] + offset + 2
    return enable_written or counting


def judge(points, bursts, regs, results, offset, verbose=False):
    problems = []
    wanted = []
    for point in points:
        label = point["label"]
        burst = bursts.get(label, [])
        if len(burst) != 5:
            problems.append("%s: %d burst accesses logged, 5 expected" % (label, len(burst)))
            continue
        for index in (0, 1):
            access = burst[index]
            if access["error"] or access["ready"] != access["setup"] + 1:
                problems.append("%s: DECOY_CTRL write %d ended with PSLVERR %d after %d cycles" %
                                (label, index, access["error"], access["ready"] -
                                 access["setup"] + 1))
        address = point["address"]
        memory = {address: point["before"][0], address + 1: point["before"][1]}
        outcomes = []
        writes = iter(point["written"])
        for index in (2, 3, 4):
            access = burst[index]
            refuse = refused(point, burst, offset, access["setup"])
            value = next(writes) if index != 3 else None
            outcomes.append("refused" if refuse else "served")
            ready = REFUSED_READY if refuse else SERVED_READY
            if access["error"] != int(refuse) or access["ready"] != access["setup"] + ready:
                problems.append("%s: TBL_DATA access %d with setup cycle %d ended with PSLVERR "
                                "%d in cycle %d of the transfer; the rule gives %s, PREADY in "
                                "cycle %d" % (label, index, access["setup"], access["error"],
                                              access["ready"] - access["setup"] + 1,
                                              "PSLVERR" if refuse else "no PSLVERR", ready + 1))
                continue
            if refuse:
                continue
            if index == 3 and access["data"] != memory.get(address):
                problems.append("%s: TBL_DATA read gave %08x, the table holds %08x" %
                                (label, access["data"], memory.get(address, 0)))
            if value is not None:
                memory[address] = value
            address += 1
        for name, wanted_value in (("addr_" + label, address & 0xFFF),
                                   ("data0_" + label, memory[point["address"]]),
                                   ("data1_" + label, memory[point["address"] + 1])):
            if regs.get(name) != wanted_value:
                problems.append("%s reads %s, the rule gives %08x" % (
                    name, "nothing" if regs.get(name) is None else "%08x" % regs[name],
                    wanted_value))
        taken = took_enable(point, burst, offset)
        if taken and point["whole"]:
            wanted.append(point)
        if verbose:
            print("  %s: writes at %+d, commit %s, accesses %s" % (
                label, burst[0]["setup"] - point["port"],
                "took ENABLE = 1, frame %d counted" % point["frame"] if taken else "took 0",
                " ".join(outcomes)))
    if len(results) != len(wanted):
        problems.append("%d results read, %d frames took ENABLE = 1" % (len(results),
                                                                       len(wanted)))
    for result, point in zip(results, wanted):
        model = {"first": point["frame"], "frames": 1, "counts": point["counts"], "overrun": 0}
        if verbose:
            decoy.compare(result, model, "result of frame %d" % point["frame"], problems)
        elif any(result[key] != model[key] for key in model):
            problems.append("result of frame %d differs from the model" % point["frame"])
    return problems


if __name__ == "__main__":
    raise SystemExit("run through abq_model.py")
