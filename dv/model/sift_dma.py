"""Sifted streams at the DMA: RUN = 0 with a word held, idle reads, losses and the ring end."""

import abq_model
import runs
import sifting
from checker import check as check_stream, read_meta, read_seen
from datapath import CaseError
from dma_errors import Bus
from script import REG_SLACK, Event, Script

# A read returns its setup cycle; the register may be sampled a cycle either side of it
READ_SLACK = 2
WORD_BYTES = 8
BEAT_BYTES = 16
SIFT_ACTIVE = 0x1
SIFT_BUSY = 0x2
DMA_IDLE = 0x1


class SiftScript(Script):
    """Script with a write retried while it gets PSLVERR, and values known only once the
    sifted stream is built."""

    def __init__(self, *args, **kwargs):
        self.extra_values = {}
        super().__init__(*args, **kwargs)

    def step_wr_retry(self, name, value, timeout, label):
        name = self.regmap.canonical(name)
        address = self.regmap.lookup(name)
        lo, hi = self.access()
        self.hi += int(timeout)
        word = int(str(value), 0) & 0xFFFFFFFF
        self.lines.append("wr_retry %04x %08x %d %s" % (address, word, int(timeout), label))
        # The record model reads none of the guarded registers, so the write stays out of
        # its timelines
        self.events.append(Event("write_retry", lo, self.hi + REG_SLACK, name=name,
                                 value=word))

    def resolve(self, values):
        merged = dict(self.extra_values)
        merged.update(values)
        return super().resolve(merged)


def run_pieces(expected, script):
    """Words of the sifted stream up to the end of each run, checked to end in a word that
    the end of the run closed."""
    run = expected.segment.timeline("RUN", lambda w: w & 1)
    falls = [lo for lo, hi, old, new in run.changes() if new == 0]
    pieces = []
    for lo in falls:
        items = [item for item in expected.items if item["cycle"] <= lo]
        if not items:
            raise CaseError("no record before the RUN = 0 write near cycle %d" % lo)
        if any(item["optional"] for item in items):
            raise CaseError("an optional record precedes the RUN = 0 write near cycle %d" % lo)
        last = items[-1]
        if last["kind"] != "sift" or last["cycle"] != lo:
            raise CaseError("the run that ends near cycle %d holds no word at its end" % lo)
        pieces.append({"cycle": lo, "words": sum(len(item["words"]) for item in items),
                       "events": len(last["events"])})
    return pieces


def ring_wrap_plan(expected, plan):
    """Smallest ring that puts a frame-start first word and a sifted word in its last entry,
    each in some pass over the ring."""
    words = []
    for item in expected.items:
        for word in item["words"]:
            words.append((word, item))
    first_optional = next((i for i, (_, item) in enumerate(words) if item["optional"]),
                          len(words))
    for size in range(int(plan["min_size"]), int(plan["max_size"]) + 1, 256):
        entries = size // 8
        ends = range(entries - 1, first_optional - 1, entries)
        frame = [i for i in ends if words[i][1]["kind"] == "frame" and
                 words[i][0] == words[i][1]["words"][0]]
        sifted = [i for i in ends if words[i][1]["kind"] == "sift"]
        if frame and sifted:
            return {"ring_size": size, "straddle_word": frame[0], "wrap_word": sifted[0]}
    raise CaseError("no ring size in range puts both a frame start and a sifted word at the "
                    "ring end")


def generate(case, case_path, out_dir):
    plans = {}
    original_apply = sifting.apply

    def apply(expected, script):
        result = original_apply(expected, script)
        if case.get("stops"):
            pieces = run_pieces(expected, script)
            if len(pieces) != len(case["stops"]):
                raise CaseError("%d RUN = 0 writes for %d stops" % (len(pieces),
                                                                    len(case["stops"])))
            for stop, piece in zip(case["stops"], pieces):
                script.extra_values["words_" + stop["label"]] = piece["words"]
            plans["pieces"] = pieces
        if "wrap" in case:
            plan = ring_wrap_plan(expected, case["wrap"])
            script.extra_values.update(plan)
            plans["wrap"] = plan
        return result

    saved = abq_model.Script
    abq_model.Script = SiftScript
    sifting.apply = apply
    try:
        runs.run_core(case, case_path, out_dir)
    finally:
        abq_model.Script = saved
        sifting.apply = original_apply

    pairs = [("extension", "sift_dma"), ("ring_base", int(str(case["ring"]["base"]), 0))]
    for stop, piece in zip(case.get("stops", []), plans.get("pieces", [])):
        pairs.append(("sift_stop", "%s %s %s %d %d" % (stop["label"], stop["kind"],
                                                       stop["mark"], piece["words"],
                                                       piece["events"])))
        print("  run ending at the %s stop: %d ring words, %d events in its last word" %
              (stop["label"], piece["words"], piece["events"]))
    if "flush_bound" in case:
        pairs.append(("flush_bound", int(case["flush_bound"])))
    if "frames_lost_min" in case:
        pairs.append(("frames_lost_min", int(case["frames_lost_min"])))
    for label, kind in case.get("held", []):
        pairs.append(("sift_held", "%s %s" % (label, kind)))
    if "wrap" in plans:
        plan = plans["wrap"]
        pairs += [("ring_entries", plan["ring_size"] // 8), ("expect_straddle", 1),
                  ("wrap_word", plan["wrap_word"])]
        print("  ring of %d bytes: frame start at word %d and sifted word at word %d end it" %
              (plan["ring_size"], plan["straddle_word"], plan["wrap_word"]))
    runs.append_meta(out_dir, pairs)
    return 0


def covering_burst(bus, address, before):
    """Index of the last burst raised before a cycle whose beats cover a ring word. A beat
    with one word is written again by a later burst with the other half's strobes, which
    the log does not show, so bursts of the next run are left out."""
    found = None
    for index, aw in enumerate(bus.aws):
        if before is not None and aw["valid"] >= before:
            break
        first = aw["address"]
        end = (first & ~(BEAT_BYTES - 1)) + BEAT_BYTES * aw["beats"]
        if first <= address < end:
            found = index
    return found


def check_stop(bus, stop, base, retries, flush_bound, failures):
    label, kind, mark, words, events = stop.split()
    words = int(words)
    marks = [cycle for name, cycle in bus.marks if name == mark]
    if not marks:
        failures.append("no mark %s" % mark)
        return
    start = marks[0]
    opens = sorted(cycle for name, cycle in bus.marks if name.startswith("open") and
                   cycle > start)
    end = opens[0] if opens else None
    address = base + WORD_BYTES * (words - 1)
    index = covering_burst(bus, address, end)
    if index is None or index >= len(bus.bs):
        failures.append("%s: the run's last word (ring entry %d) was never written with a B" %
                        (label, words - 1))
        return
    aw = bus.aws[index]
    done = bus.bs[index]["cycle"]
    later = [a for a in bus.aws if a["valid"] > done and (end is None or a["valid"] < end)]
    print("%s: RUN = 0 at cycle %d, the last word (ring entry %d, %s event%s) raised at %d, "
          "its B at %d" % (label, start, words - 1, events, "" if events == "1" else "s",
                           aw["valid"], done))
    if later:
        failures.append("%s: an AW to 0x%010x at cycle %d follows the run's last word" %
                        (label, later[0]["address"], later[0]["valid"]))
    # Below IRQ_TIMEOUT, so only the RUN = 0 flush, with the word already in the DMA, can
    # have sent it
    if flush_bound is not None and aw["valid"] - start > flush_bound:
        failures.append("%s: the run's last word left %d cycles after RUN = 0, later than the "
                        "RUN = 0 flush (%d)" % (label, aw["valid"] - start, flush_bound))

    if kind == "idle":
        reads = [w for w in bus.watches if w["label"] == label]
        if not reads:
            failures.append("%s: no DMA_STAT read was watched" % label)
            return
        idle = [w for w in reads if w["value"] & DMA_IDLE]
        if not idle:
            failures.append("%s: DMA_STAT.IDLE never read 1 in %d reads" % (label, len(reads)))
            return
        first = idle[0]["cycle"]
        print("%s: %d DMA_STAT reads, IDLE first read 1 at cycle %d, %d cycles after RUN = 0 "
              "and %d after the last B" % (label, len(reads), first, first - start,
                                          first - done))
        if first < done - READ_SLACK:
            failures.append("%s: DMA_STAT.IDLE read 1 at cycle %d before the B of the run's "
                            "last word at cycle %d" % (label, first, done))
        if aw["valid"] > first + READ_SLACK:
            failures.append("%s: DMA_STAT.IDLE read 1 at cycle %d while the run's last word "
                            "was still held (its AW rose at cycle %d)" % (label, first,
                                                                           aw["valid"]))
        again = [w for w in reads if w["cycle"] > first and not w["value"] & DMA_IDLE]
        if again:
            failures.append("%s: DMA_STAT.IDLE read 0 again at cycle %d" %
                            (label, again[0]["cycle"]))
    elif kind == "busy":
        reads = [w for w in bus.watches if w["label"] == label]
        if not reads:
            failures.append("%s: no SIFT_STAT read was watched" % label)
            return
        inactive = [w for w in reads if not w["value"] & SIFT_ACTIVE]
        if inactive:
            failures.append("%s: SIFT_STAT.ACTIVE read 0 at cycle %d in a sifted frame" %
                            (label, inactive[0]["cycle"]))
        free = [w for w in reads if not w["value"] & SIFT_BUSY]
        if not free:
            failures.append("%s: SIFT_STAT.BUSY never read 0 in %d reads" % (label, len(reads)))
            return
        first = free[0]["cycle"]
        busy_reads = [w["cycle"] for w in reads if w["cycle"] < first]
        # The specification's bound on the last word is not yet confirmed, so it is printed
        # and not held
        print("%s: %d SIFT_STAT reads, BUSY read 1 in %d of them and first read 0 at cycle "
              "%d, %d cycles after RUN = 0" % (label, len(reads), len(busy_reads), first,
                                               first - start))
        if busy_reads and busy_reads[-1] > aw["valid"] + READ_SLACK:
            failures.append("%s: SIFT_STAT.BUSY read 1 at cycle %d, after the AW of the run's "
                            "last word at cycle %d" % (label, busy_reads[-1], aw["valid"]))
        again = [w for w in reads if w["cycle"] > first and w["value"] & SIFT_BUSY]
        if again:
            failures.append("%s: SIFT_STAT.BUSY read 1 again at cycle %d" %
                            (label, again[0]["cycle"]))
    elif kind == "guard":
        retry = retries.get(label)
        if retry is None:
            failures.append("%s: the guarded write was not logged" % label)
            return
        refused, first_refused, last_refused, taken = retry
        print("%s: RING_BASE_LO refused %d times from cycle %d to %d, taken at cycle %d, %d "
              "cycles after RUN = 0 and %d after the last B" % (
                  label, refused, first_refused, last_refused, taken, taken - start,
                  taken - done))
        if taken < 0:
            failures.append("%s: RING_BASE_LO was never taken" % label)
            return
        if refused == 0:
            failures.append("%s: RING_BASE_LO was taken at once, with the run's last word "
                            "held" % label)
        if taken < done - READ_SLACK:
            failures.append("%s: RING_BASE_LO taken at cycle %d, before the B of the run's "
                            "last word at cycle %d" % (label, taken, done))
        new_ring = [a for a in bus.aws if a["valid"] >= taken - READ_SLACK]
        if new_ring:
            failures.append("%s: an AW to 0x%010x at cycle %d after the new ring was written" %
                            (label, new_ring[0]["address"], new_ring[0]["valid"]))
    else:
        failures.append("unknown stop kind %s" % kind)


def check_held(bus, held, failures):
    """While a run holds an open group, SIFT_STAT.BUSY reads 1 and DMA_STAT.IDLE 0."""
    label, kind = held.split()
    reads = [w for w in bus.watches if w["label"] == label]
    if not reads:
        failures.append("%s: no read was watched" % label)
        return
    quiet = [b["cycle"] for b in bus.bs if b["cycle"] < reads[0]["cycle"]]
    flushed = not [a for a in bus.aws if reads[0]["cycle"] <= a["valid"] <= reads[-1]["cycle"]]
    print("%s: %d reads from cycle %d to %d, last B before them at %s, %s" % (
        label, len(reads), reads[0]["cycle"], reads[-1]["cycle"],
        quiet[-1] if quiet else "none", "no AW among them" if flushed else "bursts among them"))
    if kind == "busy":
        wrong = [w for w in reads if (w["value"] & 0x3) != SIFT_ACTIVE | SIFT_BUSY]
        if wrong:
            failures.append("%s: SIFT_STAT read 0x%x at cycle %d with a group held" %
                            (label, wrong[0]["value"], wrong[0]["cycle"]))
    elif kind == "idle":
        wrong = [w for w in reads if w["value"] & DMA_IDLE]
        if wrong:
            failures.append("%s: DMA_STAT.IDLE read 1 at cycle %d with a group held" %
                            (label, wrong[0]["cycle"]))
    else:
        failures.append("unknown held kind %s" % kind)


def check_wrap(seen, meta, failures):
    entries = int(meta["ring_entries"][0])
    wrapped = [i for i in range(entries - 1, len(seen) - 1, entries) if seen[i] >> 60 ==
               sifting.CODE_SIFT]
    if not wrapped:
        failures.append("no sifted word in the last ring entry")
    else:
        print("sifted words in the last ring entry at seen words %s" %
              " ".join(str(i) for i in wrapped[:8]))
    if len(seen) < 2 * entries:
        failures.append("%d words never wrapped a ring of %d entries twice" % (len(seen),
                                                                               entries))


def check_losses(seen, least, failures):
    """Frames whose frame starts a drop marker stands for, so that the check bits alone could
    not place the words after it."""
    last = None
    pending = None
    longest = 0
    for index, word in enumerate(seen):
        code = word >> 60
        if code == sifting.CODE_FRAME and not (word >> 59) & 1:
            number = word & sifting.FRAME_MASK
            if pending is not None and last is not None:
                skipped = number - last - 1
                longest = max(longest, skipped)
                print("drop marker at seen word %d for %d records: frame %d, then frame %d "
                      "(%d frames without a frame start)" % (pending[0], pending[1], last,
                                                             number, skipped))
            pending = None
            last = number
        elif code == sifting.CODE_DROP:
            pending = (index, word & 0xFFFFFFFF)
    if longest < least:
        failures.append("the longest loss skips %d frames, the case needs %d or more" %
                        (longest, least))


def check(out_dir):
    print("stream against the model:")
    passed = check_stream(out_dir)
    meta = read_meta("%s/expected_meta.txt" % out_dir)
    entries = read_seen(out_dir)
    events = [e[1] for e in entries if e[0] == "event"]
    bus = Bus(events)
    retries = {}
    for text in events:
        fields = text.split()
        if fields[0] == "retry":
            retries[fields[1]] = tuple(int(v) for v in fields[2:6])
    failures = []
    if len(bus.aws) != len(bus.bs):
        failures.append("%d AW handshakes but %d B handshakes" % (len(bus.aws), len(bus.bs)))
    for index, (aw, b) in enumerate(zip(bus.aws, bus.bs)):
        if aw["address"] != b["address"]:
            failures.append("B %d answers 0x%010x, AW %d was 0x%010x" % (
                index, b["address"], index, aw["address"]))
            break
    base = int(meta["ring_base"][0])
    flush_bound = int(meta["flush_bound"][0]) if "flush_bound" in meta else None
    for stop in meta.get("sift_stop", []):
        check_stop(bus, stop, base, retries, flush_bound, failures)
    for held in meta.get("sift_held", []):
        check_held(bus, held, failures)
    if "frames_lost_min" in meta:
        check_losses(runs.seen_words(out_dir), int(meta["frames_lost_min"][0]), failures)
    if "wrap_word" in meta:
        check_wrap(runs.seen_words(out_dir), meta, failures)
    for failure in failures:
        print("FAIL: " + failure)
    ok = passed and not failures
    print("SIFT DMA CHECK %s" % ("PASSED" if ok else "FAILED"))
    return ok
