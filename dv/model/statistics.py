"""Statistics at the top level: counts, gated counts and phase histograms per snapshot interval.

A snapshot splits the record stream in two, so the model keeps the stream and finds the one
split point that explains every register read after a snapshot taken in mid-traffic.
"""

import os

import numpy as np

import datapath
import runs
from checker import check as check_stream, read_meta
from registers import RegisterMap
from script import ACCESS_MAX

DATA_INPUTS = 8
BINS = 256


def expand_script(case):
    """Expand the snapshot steps into register writes and logged reads."""
    regmap = RegisterMap()
    count0 = regmap.lookup("STATS_COUNT0")
    gated0 = count0 + 0x40
    steps = []
    names = []
    for step in case["script"]:
        if step[0] != "snapshot":
            steps.append(step)
            continue
        name, histograms = step[1], step[2]
        names.append(name)
        steps.append(["mark", "snapshot_" + name])
        steps.append(["wr", "STATS_CTRL", 1])
        steps.append(["wait", 100])
        if case.get("snapshot_cause"):
            # SNAPSHOT has risen by now, and HIST_DROP is set only where losses are expected
            mask = 0xC000 if "expect_hist_drop" in case else 0x4000
            value = 0xC000 if case.get("expect_hist_drop", 0) else 0x4000
            steps.append(["rd", "IRQ_CAUSE", "0x%x" % value, "0x%x" % mask])
            steps.append(["wr", "IRQ_CAUSE", "0xc000"])
        for index in range(DATA_INPUTS):
            steps.append(["rd_log", "0x%x" % (count0 + 4 * index), "%s_count%d" % (name, index)])
            steps.append(["rd_log", "0x%x" % (gated0 + 4 * index), "%s_gated%d" % (name, index)])
        steps.append(["rd_log", "STATS_SLIPS", "%s_slips" % name])
        steps.append(["rd_log", "STATS_LOCK_LOSS", "%s_lock_loss" % name])
        if case.get("hist_drop_register", True):
            steps.append(["rd_log", "0x%x" % (regmap.lookup("STATS_LOCK_LOSS") + 0xC),
                          "%s_hist_drop" % name])
        for index in histograms:
            steps.append(["wr", "0x%x" % regmap.lookup("RESID_ADDR"), index << 8])
            for bin_number in range(BINS):
                steps.append(["rd_log", "RESID_DATA", "%s_resid%d_%d" % (name, index,
                                                                         bin_number)])
    return steps, names


def expand_trains(case):
    """Placed hits at a fixed step and code, several inputs in the same cycles."""
    hits = list(case.get("extra_hits", []))
    for train in case.get("trains", []):
        for cycle in range(int(train["first"]), int(train["last"]) + 1, int(train["step"])):
            for index in train["inputs"]:
                hits.append([cycle, int(index), {"code": int(train["code"])}])
    return hits


def generate(case, case_path, out_dir):
    case = dict(case)
    case["script"], names = expand_script(case)
    if "trains" in case:
        case["extra_hits"] = expand_trains(case)
        del case["trains"]
    delays = runs.delays_of(case)
    script = runs.timed_script(case, delays)
    kept = {}

    def build(build_case, build_delays, hits, build_script):
        kept["expected"] = datapath.build(build_case, build_delays, hits, build_script)
        return kept["expected"]

    runs.run_core(case, case_path, out_dir, build=build)
    expected = kept["expected"]
    segment = datapath.Segment(script)

    records = [item for item in expected.items if item["kind"] == "det"]
    inputs = [int(item["words"][0] >> 60) for item in records]
    gated = [int((item["words"][0] >> 59) & 1) for item in records]
    bins = [int((item["words"][0] >> 48) & 0xFF) for item in records]
    ports = [item["cycle"] for item in records]

    # Every snapshot command, with the records it may split
    snapshots = []
    writes = [e for e in segment.writes if e.name == "STATS_CTRL" and e.value & 1]
    if len(writes) != len(names):
        raise datapath.CaseError("snapshot steps and STATS_CTRL writes disagree")
    for name, event in zip(names, writes):
        first = next((i for i, p in enumerate(ports) if p + runs.LATENCY >= event.lo),
                     len(ports))
        last = next((i for i, p in enumerate(ports) if p > event.hi), len(ports))
        snapshots.append({"name": name, "lo": event.lo, "hi": event.hi, "first": first,
                          "last": last})
        print("  snapshot %s at cycles %d..%d splits the stream between records %d and %d" %
              (name, event.lo, event.hi, first, last))

    runs.write_json(out_dir, "statistics_expected.json",
                    {"inputs": inputs, "gated": gated, "bins": bins, "snapshots": snapshots,
                     "ports": ports})
    pairs = [("extension", "statistics")]
    if "expect_hist_drop" in case:
        pairs.append(("expect_hist_drop", int(case["expect_hist_drop"])))
    runs.append_meta(out_dir, pairs)
    return 0


def interval(data, first, last):
    inputs = np.array(data["inputs"][first:last], dtype=np.int64)
    gated = np.array(data["gated"][first:last], dtype=np.int64)
    bins = np.array(data["bins"][first:last], dtype=np.int64)
    counts = np.bincount(inputs, minlength=DATA_INPUTS)[:DATA_INPUTS]
    gate_counts = np.bincount(inputs[gated == 1], minlength=DATA_INPUTS)[:DATA_INPUTS]
    histograms = np.zeros((DATA_INPUTS, BINS), dtype=np.int64)
    np.add.at(histograms, (inputs, bins), 1)
    return counts, gate_counts, histograms


def check(out_dir):
    print("stream against the model:")
    passed = check_stream(out_dir)
    meta = read_meta(os.path.join(out_dir, "expected_meta.txt"))
    drop_wanted = meta.get("expect_hist_drop")
    data = runs.read_json(out_dir, "statistics_expected.json")
    logged = dict(runs.logged_registers(out_dir))
    failures = []
    start = 0
    total_records = len(data["inputs"])
    marks = {}
    for text in runs.logged_events(out_dir):
        fields = text.split()
        if fields[0] == "mark" and fields[1].startswith("snapshot_"):
            marks[fields[1][len("snapshot_"):]] = int(fields[2])
    for snapshot in data["snapshots"]:
        name = snapshot["name"]
        # The write starts at its mark and ends within one access, and the take follows
        if name in marks and "ports" in data:
            take_first = marks[name] + 2
            take_last = marks[name] + ACCESS_MAX + 2
            ports = data["ports"]
            snapshot["first"] = max(snapshot["first"], next(
                (i for i, p in enumerate(ports) if p + runs.LATENCY >= take_first), len(ports)))
            snapshot["last"] = min(snapshot["last"], next(
                (i for i, p in enumerate(ports) if p > take_last), len(ports)))
        seen_counts = [logged.get("%s_count%d" % (name, i)) for i in range(DATA_INPUTS)]
        seen_gated = [logged.get("%s_gated%d" % (name, i)) for i in range(DATA_INPUTS)]
        if None in seen_counts or None in seen_gated:
            failures.append("snapshot %s: count registers not logged" % name)
            continue
        # The split point: every count register must agree with one prefix of the stream
        inputs = np.array(data["inputs"], dtype=np.int64)
        gated = np.array(data["gated"], dtype=np.int64)
        running = np.zeros((len(inputs) + 1, 2 * DATA_INPUTS), dtype=np.int64)
        running[1 + np.arange(len(inputs)), inputs] = 1
        running[1 + np.arange(len(inputs)), DATA_INPUTS + inputs] = gated
        running = np.cumsum(running, axis=0)
        wanted = np.array(seen_counts + seen_gated, dtype=np.int64) + running[start]
        candidates = [cut for cut in range(max(start, snapshot["first"]), snapshot["last"] + 1)
                      if np.array_equal(running[cut], wanted)]
        if not candidates:
            counts, gate_counts, _ = interval(data, start, snapshot["last"])
            failures.append("snapshot %s: no split of records %d..%d explains the counts %s "
                            "(model total to the latest split %s)" %
                            (name, snapshot["first"], snapshot["last"], seen_counts,
                             list(counts)))
            continue
        cut = candidates[0]
        counts, gate_counts, histograms = interval(data, start, cut)
        print("snapshot %s: records %d..%d of %d, split found among %d candidate points" %
              (name, start, cut, total_records, snapshot["last"] - snapshot["first"] + 1))
        print("  counts %s" % " ".join(str(v) for v in counts))
        print("  gated  %s" % " ".join(str(v) for v in gate_counts))
        for key, want in (("slips", 0), ("lock_loss", 0)):
            got = logged.get("%s_%s" % (name, key))
            if got is None:
                failures.append("snapshot %s: %s not logged" % (name, key))
            elif got != want:
                failures.append("snapshot %s: %s reads %d, the model expects %d" %
                                (name, key, got, want))
        drop = logged.get("%s_hist_drop" % name)
        if drop is not None:
            print("  histogram drops %d" % drop)
        if drop_wanted is not None:
            if drop is None:
                failures.append("snapshot %s: STATS_HIST_DROP not logged" % name)
            elif drop != int(drop_wanted[0]):
                failures.append("snapshot %s: STATS_HIST_DROP reads %d, expected %s" %
                                (name, drop, drop_wanted[0]))
        histogram_inputs = sorted({int(label.split("_resid")[1].split("_")[0])
                                   for label in logged if label.startswith(name + "_resid")})
        total_bins = 0
        for index in histogram_inputs:
            seen = [logged.get("%s_resid%d_%d" % (name, index, b)) for b in range(BINS)]
            if None in seen:
                failures.append("snapshot %s: histogram of input %d not read whole" %
                                (name, index))
                continue
            total_bins += sum(seen)
            wrong = [b for b in range(BINS) if seen[b] != histograms[index][b]]
            print("  input %d histogram: %d records in bins, model %d, %d bins differ" %
                  (index, sum(seen), int(histograms[index].sum()), len(wrong)))
            if wrong and not drop:
                failures.append("snapshot %s input %d: bin %d reads %d, the model has %d" %
                                (name, index, wrong[0], seen[wrong[0]],
                                 histograms[index][wrong[0]]))
            if drop and any(seen[b] > histograms[index][b] for b in range(BINS)):
                failures.append("snapshot %s input %d: a bin holds more than the model's" %
                                (name, index))
        if drop is not None and len(histogram_inputs) == DATA_INPUTS:
            print("  bins of all inputs %d, counts %d less drops %d" %
                  (total_bins, int(counts.sum()), drop))
            if total_bins != int(counts.sum()) - drop:
                failures.append("snapshot %s: bins add up to %d, counts less drops give %d" %
                                (name, total_bins, int(counts.sum()) - drop))
        start = cut
    if start != total_records:
        failures.append("the snapshots account for %d of %d records" % (start, total_records))
    for failure in failures:
        print("FAIL: " + failure)
    ok = passed and not failures
    print("STATISTICS CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
