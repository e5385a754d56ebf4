"""Shared steps of the top-level cases that add their own stimulus, model and check."""

import json
import os

import numpy as np

import abq_model
import datapath
from checker import read_seen
from registers import RegisterMap
from script import REG_SLACK, Script
from stimulus import TICKS_PER_CYCLE, case_taps

# Cycles a record may take from its port cycle to the slot map output
LATENCY = datapath.LATENCY_MAX


class TimedScript(Script):
    """Script that also keeps the cycle window of every logged read."""

    def __init__(self, *args, **kwargs):
        self.reads = []
        super().__init__(*args, **kwargs)

    def step_rd_log(self, name, label=None):
        first = self.lo + 1
        super().step_rd_log(name, label)
        self.reads.append({"label": label or self.regmap.canonical(name).lower(),
                           "lo": first, "hi": self.hi + REG_SLACK})


def delays_of(case):
    """Tap delays exactly as the core draws them, from the first numbers of the case's seed."""
    rng = np.random.default_rng(int(case["seed"]))
    return case_taps(rng, case)


def timed_script(case, delays):
    return TimedScript(RegisterMap(), case["script"], abq_model.table_values(delays),
                       abq_model.ideal_skew(delays), case.get("ring"))


def placed_hit(delays, input_id, ticks):
    """extra_hits entry that puts a hit on input_id as close to a true time as a tap allows."""
    first = int(delays[input_id][0])
    cycle = ((int(ticks) + first) >> 28) + 1
    elapsed = cycle * TICKS_PER_CYCLE - int(ticks)
    code = int(np.searchsorted(delays[input_id], elapsed, side="left"))
    return [cycle, int(input_id), {"code": code}]


def run_core(case, case_path, out_dir, build=None, removal=None):
    """Run the core generator on a copy of the case, with optional wrappers around its
    build and removal steps; returns what the build wrapper returned last."""
    plain = {key: value for key, value in case.items() if key != "extension"}
    folder = os.path.join(out_dir, "case")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, os.path.basename(case_path))
    with open(path, "w") as handle:
        json.dump(plain, handle)
    saved = (abq_model.build, abq_model.removal_windows)
    try:
        if build is not None:
            abq_model.build = build
        if removal is not None:
            abq_model.removal_windows = removal
        abq_model.generate(path, out_dir)
    finally:
        abq_model.build, abq_model.removal_windows = saved


def append_meta(out_dir, pairs):
    with open(os.path.join(out_dir, "expected_meta.txt"), "a") as handle:
        for key, value in pairs:
            handle.write("%s %s\n" % (key, value))


def write_json(out_dir, name, data):
    with open(os.path.join(out_dir, name), "w") as handle:
        json.dump(data, handle, indent=1, sort_keys=True)


def read_json(out_dir, name):
    with open(os.path.join(out_dir, name)) as handle:
        return json.load(handle)


def logged_registers(out_dir):
    """Every logged read in order, as (label, value)."""
    return [(entry[1], entry[2]) for entry in read_seen(out_dir) if entry[0] == "reg"]


def logged_events(out_dir):
    """Text of every event line of seen.txt, in order."""
    return [entry[1] for entry in read_seen(out_dir) if entry[0] == "event"]


def seen_words(out_dir):
    """Ring words read by the host after the last reset event."""
    entries = read_seen(out_dir)
    start = 0
    for index, entry in enumerate(entries):
        if entry[0] == "event" and entry[1].split()[0] == "reset":
            start = index + 1
    return [entry[1] for entry in entries[start:] if entry[0] == "word"]


def check_reads(expected, logged):
    """Compare logged reads with (label, value, mask) expectations; returns failure lines."""
    failures = []
    values = {}
    for label, value in logged:
        values.setdefault(label, []).append(value)
    for label, value, mask in expected:
        seen = values.get(label)
        if not seen:
            failures.append("register read %s was not logged" % label)
            continue
        got = seen.pop(0)
        status = "ok" if got & mask == value & mask else "MISMATCH"
        print("  %-22s read %08x expected %08x mask %08x  %s" % (label, got, value, mask, status))
        if status != "ok":
            failures.append("%s reads %08x, the model expects %08x under mask %08x" %
                            (label, got, value, mask))
    return failures
