"""Background recalibration at the top level, ending in a swap to its table under full load.

The core model follows the code-density run and every record with the tables it knows. This
module counts the out-of-gate samples of the background pass from the expected stream, builds
the pass's table, and gives every record of a recalibrated input after the swap its value with
that table. The check is the bank check, record by record.
"""

import numpy as np

import banks
import datapath
import runs
from frames import Capture
from registers import field
from script import linear_table
from stimulus import TAPS

# Cycles from the BG_EN write to the first sample the pass may count: the command, a clear
# sweep like a run's and the record latency
START_REACH = 16 + 193 + 16
# Cycles from the last counted sample to the end of the build
BUILD_CYCLES = 200


def build_table(addresses, hits_log2):
    return datapath.code_density_table(np.bincount(addresses, minlength=TAPS), hits_log2)


def generate(case, case_path, out_dir):
    case = dict(case)
    steps = []
    for step in case["script"]:
        if step[0] == "read_table":
            steps.append(["wr", "TBL_ADDR", {"ADDR": 0, "BANK": step[2], "INPUT": step[1]}])
            steps.extend(["rd_log", "TBL_DATA", "table%d_%d" % (step[1], a)] for a in range(TAPS))
        else:
            steps.append(step)
    case["script"] = banks.expand_script(steps)
    slack = datapath.FRONT_END_SLACK
    capture = Capture()
    kept = {}

    def last_swap(script):
        return banks.swap_events(script)[-1]

    def removal(script):
        windows = datapath.removal_windows(script)
        event = last_swap(script)
        window = (event.lo - slack - 8, event.hi + slack + 8)
        for index in range(8):
            if window in windows[index]:
                windows[index].remove(window)
        return windows

    def build(build_case, delays, hits, script):
        event = last_swap(script)
        lo, hi = event.lo, event.hi
        try:
            event.hi = hi + slack
            event.lo = event.hi + 2 * slack + 1
            expected = datapath.build(build_case, delays, hits, script)
        finally:
            event.lo, event.hi = lo, hi
        kept["expected"] = expected
        kept["hits"] = hits
        kept["delays"] = delays
        kept["swap"] = (lo, hi)
        kept["script"] = script
        return expected

    capture.install()
    try:
        runs.run_core(case, case_path, out_dir, build=build, removal=removal)
    finally:
        capture.remove()
    expected = kept["expected"]
    script = kept["script"]
    swap_lo, swap_hi = kept["swap"]
    first_port, last_port = swap_lo - slack, swap_hi + slack
    segment = datapath.Segment(script)

    # The pass: the data inputs and HITS_LOG2 of the last run, from the BG_EN write on
    starts = [e for e in segment.writes if e.name == "CAL_CTRL" and e.value & 1]
    enables = [e for e in segment.writes
               if e.name == "CAL_CTRL" and field("CAL_CTRL", e.value, "BG_EN")]
    if len(starts) != 1 or not enables:
        raise datapath.CaseError("the case needs one START and then BG_EN")
    mask = field("CAL_CTRL", starts[0].value, "CH_MASK") & 0xFF
    hits_log2 = min(24, max(8, field("CAL_CTRL", starts[0].value, "HITS_LOG2")))
    total = 1 << hits_log2
    enable = enables[0]
    gate = segment.timeline("GATE_CFG").values[-1]
    items = [item for item in expected.items if item["kind"] == "det"]

    tables = {}
    samples_used = {}
    last_counted = 0
    for index in range(8):
        if not (mask >> index) & 1:
            continue
        samples = [item for item in items
                   if item["words"][0] >> 60 == index and not (item["words"][0] >> 59) & 1]
        unsure = [s for s in samples
                  if enable.lo - runs.LATENCY <= s["cycle"] <= enable.hi + START_REACH]
        if unsure:
            raise datapath.CaseError("input %d sample at cycle %d may or may not start the pass"
                                     % (index, unsure[0]["cycle"]))
        counted = [s for s in samples if s["cycle"] > enable.hi + START_REACH][:total]
        if len(counted) < total:
            raise datapath.CaseError("input %d has %d samples for the pass" %
                                     (index, len(counted)))
        addresses = np.array([max(s["code"], 1) - 1 for s in counted], dtype=np.int64)
        tables[index] = build_table(addresses, hits_log2)
        samples_used[index] = (counted[0]["cycle"], counted[-1]["cycle"])
        last_counted = max(last_counted, counted[-1]["cycle"] + runs.LATENCY)
    if last_counted + BUILD_CYCLES >= swap_lo:
        raise datapath.CaseError("the background build may still run at the swap")
    print("  background pass counts samples at cycles %s, built by cycle %d" %
          (samples_used, last_counted + BUILD_CYCLES))

    # The table each recalibrated input read before the swap, from the core's run
    calibrated = run_tables(kept["hits"], kept["delays"], script, mask)

    linear = linear_table()
    epochs = capture.epochs
    numbering = capture.numbering
    gate_start, gate_end = gate & 0xFFF, (gate >> 16) & 0xFFF
    marker_len = (segment.timeline("FRAME_CFG").values[-1] >> 8) & 0x7FF
    rows = []
    for item in items:
        index = int(item["words"][0] >> 60)
        word = item["words"][0]
        time = item["time"]
        row = {"input": index, "port": item["cycle"],
               "count": int(expected.counts.count([item["cycle"]])[0]),
               "time": [time, time], "word": [word, word]}
        if index in tables and item["cycle"] >= first_port:
            address = max(item["code"], 1) - 1
            # The core read the run's table up to the end of the window and its own idea of
            # the other bank, the linear table, after it
            before = linear[address] if item["cycle"] > last_port else calibrated[index][address]
            new_time = time + int(before) - int(tables[index][address])
            slot, phase, covered = (int(v[0]) for v in epochs.map(np.array([new_time])))
            frame, in_frame = (int(v[0]) for v in numbering.frame_and_slot(np.array([slot])))
            if frame != item["frame"]:
                raise datapath.CaseError("a recalibrated record moves to another frame")
            in_gate = int(datapath.in_gate(phase, gate_start, gate_end))
            flags = (in_gate << 3) | (int(in_frame < marker_len) << 2) | (word >> 56) & 2 | \
                int(not covered)
            new_word = datapath.detection_word(index, flags, phase, in_frame, frame)
            row["time"][1] = new_time
            row["word"][1] = new_word
            if item["cycle"] > last_port:
                row["time"][0] = new_time
                row["word"][0] = new_word
        rows.append(row)
    rows.sort(key=lambda r: (r["time"][0], r["input"]))
    frames = [{"words": item["words"], "frame": item["frame"], "optional": item["optional"]}
              for item in expected.items if item["kind"] == "frame"]
    runs.write_json(out_dir, "banks_expected.json", {
        "records": rows, "frames": frames,
        "swaps": [{"lo": swap_lo, "hi": swap_hi, "first_port": first_port,
                   "last_port": last_port}],
        "tables": {str(k): [int(v) for v in t] for k, t in tables.items()}})
    runs.append_meta(out_dir, [("extension", "recalibration")])
    for index, table in tables.items():
        differ = int(np.count_nonzero(table != calibrated[index]))
        print("  input %d: background table differs from the run's table at %d of 192 codes"
              % (index, differ))
    return 0


def run_tables(hits, delays, script, mask):
    """Tables the code-density run built, as the core model finds them."""
    from closedloop import calibration_run
    segment = datapath.Segment(script)
    event = [e for e in segment.writes if e.name == "CAL_CTRL" and e.value & 1][0]
    result = calibration_run(hits, delays, event, segment, segment.start + datapath.FILL_MIN)
    tables = {}
    for index in range(8):
        if (mask >> index) & 1:
            entry = result["inputs"].get(index)
            if entry is None or int(entry["spread"].max()):
                raise datapath.CaseError("input %d run table is not exact" % index)
            tables[index] = entry["table"]
    return tables


def check(out_dir):
    data = runs.read_json(out_dir, "banks_expected.json")
    logged = runs.logged_registers(out_dir)
    failures = []
    for index, table in data.get("tables", {}).items():
        seen = [value & 0x1FFF for label, value in logged
                if label.startswith("table%s_" % index)]
        if len(seen) != len(table):
            failures.append("input %s: %d table entries logged, 192 expected" % (index, len(seen)))
            continue
        wrong = [a for a in range(len(table)) if seen[a] != table[a]]
        print("input %s background table read back: %d of 192 entries differ from the model" %
              (index, len(wrong)))
        if wrong:
            failures.append("input %s table entry %d reads %d, the model built %d" %
                            (index, wrong[0], seen[wrong[0]], table[wrong[0]]))
    ok = banks.check(out_dir)
    for failure in failures:
        print("FAIL: " + failure)
    ok = ok and not failures
    print("RECALIBRATION CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
