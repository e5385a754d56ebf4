"""Bus errors, pointer writebacks and DMA_STAT.IDLE at the top level.

The record stream is checked against the model as in every top-level case. On top of that
the bench logs each AW and B handshake, each failing burst and every watched DMA_STAT read,
and this module holds them to the DMA's error and idle rules.
"""

import runs
from script import REG_SLACK
from checker import CODE_DROP, check as check_stream, read_seen

# Reasons bit of a drop marker for a bus error
REASON_BUS = 4
# Cycles from a failing B to the interrupt line, through the registered cause and line
IRQ_DELAY_MAX = 8
# Slack around one APB read: the register may be sampled a cycle either side of setup
READ_SLACK = 2
# Cycles from the last outstanding B to IDLE in the error state
ERROR_IDLE_MAX = 10
# A write completes within this many cycles of the mark before it and acts 16 cycles later.
# Marks named quiet_* follow their write, so only the 16 cycles apply there.
WRITE_EFFECT = 40 + REG_SLACK


def generate(case, case_path, out_dir):
    runs.run_core(case, case_path, out_dir)
    ring = case["ring"]
    pairs = [("extension", "dma_errors"),
             ("ring_base", int(str(ring["base"]), 0)),
             ("ring_size", int(str(ring["size"]), 0))]
    for name in case.get("expect_idle", []):
        pairs.append(("expect_idle", name))
    for name in case.get("release_with_run", []):
        pairs.append(("release_with_run", name))
    if case.get("every_report_written_back"):
        pairs.append(("writeback_log", 1))
    if any(step[:2] == ["host", "log_causes"] for step in case["script"]):
        pairs.append(("log_causes", 1))
    if case.get("irq_on_error"):
        pairs.append(("irq_on_error", 1))
    runs.append_meta(out_dir, pairs)
    return 0


class Bus:
    """AW and B handshakes in order; the bench answers in order, so they pair up."""

    def __init__(self, events):
        self.aws = []
        self.bs = []
        self.errors = []
        self.marks = []
        self.watches = []
        self.causes = []
        for text in events:
            fields = text.split()
            kind = fields[0]
            if kind == "aw":
                self.aws.append({"cycle": int(fields[1]), "address": int(fields[2], 16),
                                 "beats": int(fields[3]), "valid": int(fields[4])})
            elif kind == "b":
                self.bs.append({"cycle": int(fields[1]), "resp": int(fields[2]),
                                "writeback": int(fields[3]), "address": int(fields[4], 16)})
            elif kind == "axi_error":
                self.errors.append({"cycle": int(fields[1]), "address": int(fields[2], 16)})
            elif kind == "mark":
                self.marks.append((fields[1], int(fields[2])))
            elif kind == "cause":
                self.causes.append((int(fields[1]), int(fields[2], 16)))
            elif kind == "watch":
                self.watches.append({"label": fields[1], "cycle": int(fields[2]),
                                     "value": int(fields[3], 16)})

    def outstanding(self):
        """First cycle with AWVALID, AW handshake and B handshake (or None) per burst."""
        spans = []
        for index, aw in enumerate(self.aws):
            done = self.bs[index]["cycle"] if index < len(self.bs) else None
            spans.append({"valid": aw["valid"], "aw": aw["cycle"], "b": done})
        return spans

    def error_bs(self):
        return [b for b in self.bs if b["resp"] != 0]

    def marks_named(self, prefix):
        return [cycle for name, cycle in self.marks if name.startswith(prefix)]


def windows(bus):
    """Cycle windows in which nothing new can reach the DMA, so once it reads idle it has
    nothing left to put on the bus: after a RUN = 0 write (mark quiet_*) and in the error
    state, each ending at the next mark open_* or release_*."""
    ends = sorted(bus.marks_named("open") + bus.marks_named("release"))
    starts = [(cycle + REG_SLACK, "RUN = 0") for cycle in bus.marks_named("quiet")]
    starts += [(b["cycle"] + 1, "error state") for b in bus.error_bs()]
    result = []
    for start, why in starts:
        end = next((cycle for cycle in ends if cycle > start), None)
        result.append((start, end, why))
    return result


def check_errors(bus, meta, logged, seen, failures):
    base = int(meta["ring_base"][0])
    size = int(meta["ring_size"][0])
    errors = bus.error_bs()
    if not errors:
        failures.append("no failing B response was logged")
    print("failing bursts: %s" % ", ".join("0x%010x at cycle %d" % (e["address"], e["cycle"])
                                          for e in bus.errors))
    releases = bus.marks_named("release")

    # No new AW from the failing B until the release, or until the last outstanding B when
    # the release came first
    for b in errors:
        end = next((cycle for cycle in releases if cycle > b["cycle"]), None)
        issued = [index for index, aw in enumerate(bus.aws) if aw["cycle"] <= b["cycle"]]
        last = max(bus.bs[index]["cycle"] for index in issued if index < len(bus.bs))
        if end is not None:
            end = max(end, last)
        late = [aw for aw in bus.aws if aw["valid"] > b["cycle"] + 1 and
                (end is None or aw["valid"] <= end)]
        if late:
            failures.append("AW at 0x%010x raised in cycle %d, after the SLVERR at cycle %d" %
                            (late[0]["address"], late[0]["valid"], b["cycle"]))

    # ERR_ADDR against the failing burst the bench chose
    for number, error in enumerate(bus.errors, 1):
        low = logged.get("err_addr_lo_%d" % number)
        high = logged.get("err_addr_hi_%d" % number)
        if low is None or high is None:
            continue
        address = ((high & 0xFF) << 32) | low
        status = "ok" if address == error["address"] else "MISMATCH"
        print("  ERR_ADDR after error %d reads 0x%010x, failing burst 0x%010x  %s" %
              (number, address, error["address"], status))
        if address != error["address"]:
            failures.append("ERR_ADDR reads 0x%010x, the failing burst was at 0x%010x" %
                            (address, error["address"]))

    # The drop marker goes where the record holding the failing burst's first word began.
    # For a failing writeback that is the first record not complete when its B came back,
    # which begins in the first ring burst, in issue order, not answered OKAY by then.
    pairs = list(zip(bus.aws, bus.bs))
    for error in bus.errors:
        offset = error["address"] - base
        if not 0 <= offset < size:
            failed = next((b for b in errors if b["address"] == error["address"] and
                           b["cycle"] >= error["cycle"]), None)
            if failed is None:
                continue
            pending = next((aw for aw, b in pairs if not b["writeback"] and
                            b["cycle"] > failed["cycle"]), None)
            if pending is None:
                failures.append("no ring burst after the failing writeback at cycle %d" %
                                failed["cycle"])
                continue
            offset = pending["address"] - base
        entry = offset // 8
        if len(seen) >= size // 8:
            failures.append("the ring wrapped, so seen word %d is not ring entry %d" %
                            (entry, entry))
            continue
        here = [i for i in (entry, entry - 1) if 0 <= i < len(seen) and
                seen[i] >> 60 == CODE_DROP and (seen[i] >> 56) & REASON_BUS]
        if not here:
            failures.append("no bus-error drop marker at ring entry %d or the one before it "
                            "(failing burst at 0x%010x)" % (entry, error["address"]))
        else:
            print("  drop marker at ring entry %d for the error at 0x%010x (resume at entry "
                  "%d), %d records lost" % (here[0], error["address"], entry,
                                            seen[here[0]] & 0xFFFFFFFF))

    # RING_WR read in the error state stays at or before the drop marker that resumes it
    markers = [i for i, word in enumerate(seen)
               if word >> 60 == CODE_DROP and (word >> 56) & REASON_BUS]
    if len(markers) != len(errors):
        failures.append("%d bus-error drop markers for %d failing bursts" %
                        (len(markers), len(errors)))
    for number, index in enumerate(markers, 1):
        pointer = logged.get("ring_wr_err_%d" % number)
        if pointer is None:
            continue
        status = "ok" if pointer <= 8 * index else "PAST"
        print("  RING_WR in error state %d reads 0x%x, drop marker at offset 0x%x  %s" %
              (number, pointer, 8 * index, status))
        if pointer > 8 * index:
            failures.append("RING_WR 0x%x in the error state is past the drop marker at 0x%x" %
                            (pointer, 8 * index))

    # DMA_ERROR on the line once per failing B, never ahead of it
    if "irq_on_error" in meta:
        rises = meta["irq_rises"]
        for b in errors:
            if not any(b["cycle"] < rise <= b["cycle"] + IRQ_DELAY_MAX for rise in rises):
                failures.append("no interrupt within %d cycles of the SLVERR at cycle %d" %
                                (IRQ_DELAY_MAX, b["cycle"]))
        for rise in rises:
            if not any(b["cycle"] < rise <= b["cycle"] + IRQ_DELAY_MAX for b in errors):
                failures.append("interrupt at cycle %d with only DMA_ERROR enabled and no "
                                "SLVERR just before it" % rise)


def check_causes(bus, failures):
    """The host's IRQ_CAUSE reads: RING after every writeback's B whatever its response, and
    never a drop cause. DMA_ERROR is left to the script's polls and the line, because the
    script clears it."""
    skipped = 0
    checked = 0
    for b in bus.bs:
        if not b["writeback"]:
            continue
        bits = [(0, "RING")]
        following = [(c, v) for c, v in bus.causes if c >= b["cycle"] + 4]
        if not following:
            failures.append("no IRQ_CAUSE read after the B at cycle %d" % b["cycle"])
            continue
        cycle, value = following[0]
        for bit, name in bits:
            # A clear of the same cause right around the B may take the new one with it
            racing = any(b["cycle"] - 8 <= c < b["cycle"] + 4 and (v >> bit) & 1
                         for c, v in bus.causes)
            if racing:
                skipped += 1
                continue
            checked += 1
            if not (value >> bit) & 1:
                failures.append("IRQ_CAUSE read at cycle %d shows no %s after the %s B at "
                                "cycle %d" % (cycle, name, "failing" if b["resp"] else "OKAY",
                                              b["cycle"]))
    for cycle, value in bus.causes:
        if value & 0xC:
            failures.append("IRQ_CAUSE 0x%08x at cycle %d has a drop cause" % (value, cycle))
            break
    print("  causes: %d host reads, %d cause rises checked, %d left out for a clear in flight" %
          (len(bus.causes), checked, skipped))


def check_idle(bus, meta, failures):
    spans = bus.outstanding()
    quiet = windows(bus)
    labels = {}
    for read in bus.watches:
        labels.setdefault(read["label"], [0, 0])[read["value"] & 1] += 1
    for label, (busy, idle) in labels.items():
        print("  watch %-18s %5d reads busy, %5d reads idle" % (label, busy, idle))
    for label in meta.get("expect_idle", []):
        if labels.get(label, [0, 0])[1] == 0:
            failures.append("watch %s never read DMA_STAT.IDLE set" % label)
    if not bus.watches:
        failures.append("no DMA_STAT read was watched")

    # With every report written back, ring words answered OKAY after the last writeback was
    # raised are owed a report. From a failing B until the release has acted the DMA
    # discards such words, so reads in that stretch are left out.
    releases = bus.marks_named("release")
    error_spans = []
    for b in bus.error_bs():
        end = next((cycle for cycle in releases if cycle > b["cycle"]), None)
        error_spans.append((b["cycle"], end + WRITE_EFFECT if end is not None else None))
    ring_done = [b["cycle"] for b in bus.bs if not b["writeback"] and b["resp"] == 0]
    writebacks = [aw["valid"] for aw, b in zip(bus.aws, bus.bs) if b["writeback"]]

    def owed_report(cycle):
        horizon = cycle - READ_SLACK
        floor = max([c for c in writebacks if c <= horizon], default=-1)
        for start, end in error_spans:
            if start <= cycle and (end is None or cycle <= end):
                return None
            if end is not None and end <= horizon:
                floor = max(floor, end)
        done = [c for c in ring_done if floor < c <= horizon]
        return done[-1] if done else None

    problems = []
    for read in bus.watches:
        cycle = read["cycle"]
        value = read["value"]
        idle = value & 1
        bursts = (value >> 4) & 0x1F
        # A burst counts from the cycle its AWVALID rises through its B handshake cycle, and
        # a read returns its setup cycle
        count = sum(1 for span in spans if span["valid"] <= cycle and
                    (span["b"] is None or cycle <= span["b"]))
        if bursts != count:
            problems.append("cycle %d: BURSTS_OUTSTANDING reads %d, the bus had %d" %
                            (cycle, bursts, count))
        if not idle:
            continue
        if bursts:
            problems.append("cycle %d: IDLE with BURSTS_OUTSTANDING %d" % (cycle, bursts))
        owed = [span for span in spans if span["valid"] <= cycle - READ_SLACK and
                (span["b"] is None or span["b"] >= cycle + READ_SLACK)]
        if owed:
            problems.append("cycle %d: IDLE while the burst raised at cycle %d is owed its B "
                            "(at %s)" % (cycle, owed[0]["valid"], owed[0]["b"]))
        if "writeback_log" in meta:
            words = owed_report(cycle)
            if words is not None:
                problems.append("cycle %d: IDLE with ring words answered at cycle %d and no "
                                "writeback since" % (cycle, words))
        for start, end, why in quiet:
            if cycle < start or (end is not None and cycle > end):
                continue
            later = [aw for aw in bus.aws if aw["valid"] > cycle + READ_SLACK and
                     (end is None or aw["valid"] <= end)]
            if later:
                problems.append("cycle %d: IDLE in the %s window, but an AW to 0x%010x follows at "
                                "cycle %d" % (cycle, why, later[0]["address"],
                                              later[0]["valid"]))
    # The error bit follows the error state
    releases = bus.marks_named("release")
    for b in bus.error_bs():
        end = next((cycle for cycle in releases if cycle > b["cycle"]), None)
        for read in bus.watches:
            inside = read["cycle"] > b["cycle"] + IRQ_DELAY_MAX and (end is None or
                                                                    read["cycle"] < end)
            if inside and not (read["value"] >> 1) & 1:
                problems.append("cycle %d: DMA_STAT.ERROR clear in the error state" %
                                read["cycle"])
                break
    for end in releases:
        following = [b["cycle"] for b in bus.error_bs() if b["cycle"] > end]
        stop = min(following) if following else None
        for read in bus.watches:
            after = read["cycle"] > end + WRITE_EFFECT and (stop is None or read["cycle"] < stop)
            if after and (read["value"] >> 1) & 1:
                problems.append("cycle %d: DMA_STAT.ERROR still set after the release" %
                                read["cycle"])
                break
    # In the error state IDLE sets within its bound once every B is back, whatever RUN is
    for b in bus.error_bs():
        end = next((cycle for cycle in releases if cycle > b["cycle"]), None)
        issued = [index for index, aw in enumerate(bus.aws) if aw["cycle"] <= b["cycle"]]
        last = max(bus.bs[index]["cycle"] for index in issued)
        for read in bus.watches:
            if read["cycle"] > last + ERROR_IDLE_MAX + READ_SLACK and (end is None or
                                                          read["cycle"] < end):
                if not read["value"] & 1:
                    problems.append("cycle %d: IDLE clear in the error state with every B "
                                    "back since cycle %d" % (read["cycle"], last))
                    break

    # A release with RUN = 1 owes the drop marker, so IDLE clears together with ERROR
    for name in meta.get("release_with_run", []):
        mark = next((cycle for label, cycle in bus.marks if label == name), None)
        if mark is None:
            problems.append("no mark %s" % name)
            continue
        read = next((r for r in bus.watches if r["cycle"] > mark and
                     not (r["value"] >> 1) & 1), None)
        if read is None:
            problems.append("no read with ERROR clear after mark %s" % name)
        elif read["value"] & 1:
            problems.append("cycle %d: ERROR clear but IDLE set just after the release with "
                            "RUN = 1" % read["cycle"])

    for problem in problems[:10]:
        failures.append("watch: " + problem)
    if len(problems) > 10:
        failures.append("watch: %d more problems" % (len(problems) - 10))


def check(out_dir):
    print("stream against the model:")
    passed = check_stream(out_dir)
    meta = {}
    with open("%s/expected_meta.txt" % out_dir) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            meta.setdefault(key, []).append(value)
    entries = read_seen(out_dir)
    bus = Bus([e[1] for e in entries if e[0] == "event"])
    meta["irq_rises"] = [e[1] for e in entries if e[0] == "irq"]
    logged = dict(runs.logged_registers(out_dir))
    seen = runs.seen_words(out_dir)
    failures = []
    print("bus: %d bursts, %d responses, %d failing" % (len(bus.aws), len(bus.bs),
                                                         len(bus.error_bs())))
    if len(bus.aws) != len(bus.bs):
        failures.append("%d AW handshakes but %d B handshakes" % (len(bus.aws), len(bus.bs)))
    for index, (aw, b) in enumerate(zip(bus.aws, bus.bs)):
        if aw["address"] != b["address"]:
            failures.append("B %d answers 0x%010x, AW %d was 0x%010x" % (
                index, b["address"], index, aw["address"]))
            break
    check_errors(bus, meta, logged, seen, failures)
    if bus.causes:
        check_causes(bus, failures)
    elif "log_causes" in meta:
        failures.append("the host logged no IRQ_CAUSE read")
    if bus.watches or "expect_idle" in meta:
        check_idle(bus, meta, failures)
    for failure in failures:
        print("FAIL: " + failure)
    ok = passed and not failures
    print("DMA CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
