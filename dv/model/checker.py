"""Comparison of the words the host read with the model's stream."""

import os
import re

from loopcheck import check_loop

CODE_FRAME = 0xF
CODE_DROP = 0xE
CODE_SIFT = 0xD
CLOCK_HZ = 384e6
STATES = ["idle", "open-loop", "acquiring", "pull-in", "locked", "holdover", "coasting", "?"]
HEX_WORD = re.compile(r"^[0-9a-fA-F]{16}$")


class CheckError(Exception):
    """A file the check needs is missing or has a line it cannot read."""


def decode(word):
    """One word as readable fields."""
    code = word >> 60
    if code == CODE_FRAME:
        if (word >> 59) & 1:
            dco = (word >> 32) & 0xFFFFFF
            dco -= (1 << 24) if dco >> 23 else 0
            error = word & 0xFFFFFFFF
            error -= (1 << 32) if error >> 31 else 0
            return "frame-start second: state=%s dco=%d phase_error=%d" % (
                STATES[(word >> 56) & 7], dco, error)
        return "frame-start first: frame=%d realign=%d unlocked=%d" % (
            word & ((1 << 48) - 1), (word >> 58) & 1, (word >> 56) & 1)
    if code == CODE_DROP:
        reasons = (word >> 56) & 7
        names = [n for bit, n in ((0, "ring"), (1, "buffer"), (2, "bus")) if (reasons >> bit) & 1]
        return "drop marker: reasons=%s lost=%d" % ("+".join(names) or "none", word & 0xFFFFFFFF)
    if code <= 7:
        flags = (word >> 56) & 0xF
        return "detection: input=%d gate=%d marker=%d afterpulse=%d unlocked=%d phase=%d " \
               "slot=%d frame=%d" % (code, flags >> 3, (flags >> 2) & 1, (flags >> 1) & 1,
                                     flags & 1, (word >> 44) & 0xFFF, (word >> 28) & 0xFFFF,
                                     word & 0xFFFFFFF)
    if code == CODE_SIFT:
        count = ((word >> 58) & 3) + 1
        slot = (word >> 36) & 0xFFFF
        events = []
        for index in range(count):
            if index:
                slot += (word >> (36 - 8 * index)) & 0xFF
            value = (word >> (9 - 3 * index)) & 7
            events.append("%d:%s%d%d" % (slot, "m" if value >> 2 else "", (value >> 1) & 1,
                                         value & 1))
        return "sifted: check=%d events(slot:basis bit)=%s" % ((word >> 52) & 0x3F,
                                                              " ".join(events))
    return "unknown code %d" % code


def read_meta(path):
    meta = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, value = line.partition(" ")
            meta.setdefault(key, []).append(value.strip())
    return meta


def read_expected(out_dir):
    words = []
    path = os.path.join(out_dir, "expected.txt")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            if not HEX_WORD.match(line):
                raise CheckError("%s:%d: not a 64-bit word: %r" % (path, number, line))
            words.append(int(line, 16))
    meta = read_meta(os.path.join(out_dir, "expected_meta.txt"))
    optional = {int(v) for v in meta.get("optional", [])}
    items = []
    index = 0
    while index < len(words):
        word = words[index]
        if word >> 60 == CODE_FRAME:
            items.append({"words": words[index:index + 2], "frame": True,
                          "optional": index in optional, "index": index})
            index += 2
        else:
            items.append({"words": [word], "frame": False, "optional": False, "index": index})
            index += 1
    return items, meta


def read_seen(out_dir):
    """Entries in file order: ('word', value), ('reg', name, value), ('irq', cycle),
    ('event', text)."""
    path = os.path.join(out_dir, "seen.txt")
    if not os.path.exists(path):
        raise CheckError("%s is missing" % path)
    entries = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            parts = line.split()
            try:
                if len(parts) == 1 and HEX_WORD.match(parts[0]):
                    entries.append(("word", int(parts[0], 16)))
                elif parts[0] == "reg" and len(parts) == 3:
                    entries.append(("reg", parts[1], int(parts[2], 16)))
                elif parts[0] == "irq" and len(parts) == 2:
                    entries.append(("irq", int(parts[1])))
                elif parts[0] == "event" and len(parts) >= 2:
                    entries.append(("event", " ".join(parts[1:])))
                else:
                    raise ValueError
            except ValueError:
                raise CheckError("%s:%d: cannot read %r" % (path, number, raw.rstrip()))
    return entries


def is_frame_first(word):
    return word >> 60 == CODE_FRAME and not (word >> 59) & 1


def is_frame_second(word):
    return word >> 60 == CODE_FRAME and (word >> 59) & 1


class Comparison:
    """Walks the seen words against the expected items. A drop marker stands for exactly its
    count of missing records; optional frame starts may be absent."""

    def __init__(self, items, seen):
        self.items = items
        self.seen = seen
        self.markers = []
        self.extra_frames = 0
        self.mismatch = None
        self.consumed = 0
        self.matched_records = 0
        self.matched_frames = 0
        self.run()

    def matches(self, item_index, seen_index):
        words = self.items[item_index]["words"]
        return self.seen[seen_index:seen_index + len(words)] == words

    def continues(self, item_index, seen_index):
        """The stream can go on from this item: skipping optional items, one matches."""
        if seen_index >= len(self.seen) or self.seen[seen_index] >> 60 == CODE_DROP:
            return True
        while item_index < len(self.items):
            if self.matches(item_index, seen_index):
                return True
            if not self.items[item_index]["optional"]:
                return False
            item_index += 1
        return is_frame_first(self.seen[seen_index])

    def marker(self, item_index, seen_index, lost):
        """Item index after skipping exactly lost records, or None."""
        candidates = []
        required = total = 0
        position = item_index
        while True:
            if required <= lost <= total:
                candidates.append(position)
            if required > lost or position == len(self.items):
                break
            total += 1
            required += 0 if self.items[position]["optional"] else 1
            position += 1
        if not candidates:
            return None
        if seen_index + 1 >= len(self.seen):
            return candidates[-1]
        for candidate in candidates:
            if self.continues(candidate, seen_index + 1):
                return candidate
        return None

    def run(self):
        item = 0
        index = 0
        last_second = None
        last_frame = None
        for entry in self.items:
            if entry["frame"]:
                last_second = entry["words"][1]
        while index < len(self.seen):
            word = self.seen[index]
            if word >> 60 == CODE_DROP:
                lost = word & 0xFFFFFFFF
                self.markers.append((index, (word >> 56) & 7, lost))
                target = self.marker(item, index, lost)
                if target is None:
                    self.mismatch = (item, index, "drop marker for %d records does not fit the "
                                     "expected stream here" % lost)
                    return
                item = target
                index += 1
                continue
            if item < len(self.items):
                if self.matches(item, index):
                    count = len(self.items[item]["words"])
                    if self.items[item]["frame"]:
                        self.matched_frames += 1
                        last_frame = self.items[item]["words"][0] & ((1 << 48) - 1)
                    else:
                        self.matched_records += 1
                    index += count
                    item += 1
                    continue
                if self.items[item]["optional"]:
                    item += 1
                    continue
                self.mismatch = (item, index, "word differs")
                return
            # Past the model's stream only further frame starts may follow
            if (is_frame_first(word) and index + 1 < len(self.seen) and
                    is_frame_second(self.seen[index + 1]) and last_frame is not None and
                    (word & ((1 << 48) - 1)) == last_frame + 1 and
                    (last_second is None or self.seen[index + 1] == last_second)):
                last_frame += 1
                self.extra_frames += 1
                index += 2
                continue
            self.mismatch = (item, index, "word after the end of the expected stream")
            return
        self.consumed = item
        missing = [i for i in range(item, len(self.items)) if not self.items[i]["optional"]]
        if missing:
            self.mismatch = (missing[0], len(self.seen),
                             "%d expected records never arrived" % len(missing))


def invariants(words, run_gaps=0):
    """Problems in the seen stream that need no model: pairs, numbering, slot order. Each
    stop of RUN lets the numbering jump once, because frame starts are not written then."""
    problems = []
    jumps = run_gaps
    frame = None
    record_frame = None
    last_slot = None
    marker_since = False
    index = 0
    while index < len(words):
        word = words[index]
        code = word >> 60
        if code == CODE_FRAME:
            if (word >> 59) & 1:
                problems.append((index, "frame-start second word without its first"))
                index += 1
                continue
            if index + 1 >= len(words) or not is_frame_second(words[index + 1]):
                problems.append((index, "frame-start first word not followed by its second"))
                index += 1
                continue
            number = word & ((1 << 48) - 1)
            if frame is not None:
                if number <= frame or (number != frame + 1 and not marker_since):
                    if number > frame and jumps > 0:
                        jumps -= 1
                    else:
                        problems.append((index, "frame number %d after %d" % (number, frame)))
            frame = number
            last_slot = None
            marker_since = False
            index += 2
            continue
        if code == CODE_DROP:
            marker_since = True
            if (word >> 56) & 0x8 or (word >> 32) & 0xFFFFFF:
                problems.append((index, "drop marker with reserved bits set"))
        elif code == CODE_SIFT:
            if frame is not None and not marker_since and (word >> 52) & 0x3F != frame & 0x3F:
                if jumps > 0:
                    jumps -= 1
                    frame = None
                    last_slot = None
                else:
                    problems.append((index, "sifted word with check bits %d inside frame %d" %
                                     ((word >> 52) & 0x3F, frame)))
        elif code <= 7:
            slot = (word >> 28) & 0xFFFF
            low = word & 0xFFFFFFF
            # A run that starts in mid-frame has no frame start yet, so its records carry
            # the frame themselves
            current = frame & 0xFFFFFFF if frame is not None else record_frame
            if current is not None and not marker_since and low != current:
                if jumps > 0:
                    jumps -= 1
                    frame = None
                    last_slot = None
                else:
                    problems.append((index, "record of frame %d inside frame %d" % (low,
                                                                                   current)))
            record_frame = low
            if last_slot is not None and slot < last_slot and not marker_since:
                problems.append((index, "slot %d after %d in one frame" % (slot, last_slot)))
            last_slot = slot
        else:
            problems.append((index, "unknown record code %d" % code))
        index += 1
    return problems


def context(words, index, label):
    lines = []
    for position in range(max(0, index - 3), min(len(words), index + 3)):
        mark = ">>" if position == index else "  "
        lines.append("  %s %s[%d] %016x  %s" % (mark, label, position, words[position],
                                                decode(words[position])))
    return lines


def check(out_dir):
    """Print the comparison and return True on a match."""
    try:
        items, meta = read_expected(out_dir)
        entries = read_seen(out_dir)
    except (CheckError, OSError) as error:
        print("CHECK FAILED: %s" % error)
        return False

    failures = []
    resets = int(meta.get("resets", ["0"])[0])
    reset_positions = [i for i, e in enumerate(entries)
                       if e[0] == "event" and e[1].split()[0] == "reset"]
    if len(reset_positions) < resets:
        failures.append("expected %d reset events in seen.txt, found %d" %
                        (resets, len(reset_positions)))
        start = len(entries)
    else:
        start = reset_positions[resets - 1] + 1 if resets else 0
    seen = [e[1] for e in entries[start:] if e[0] == "word"]
    regs = {e[1]: e[2] for e in entries if e[0] == "reg"}
    events = [e[1] for e in entries if e[0] == "event"]

    if "closed_loop" in meta:
        run_gaps = int(meta.get("run_gaps", ["0"])[0])
        return check_loop(out_dir, meta, seen, regs, events, invariants(seen, run_gaps))

    comparison = Comparison(items, seen)
    expected_words = [w for item in items for w in item["words"]]
    records = sum(1 for item in items if not item["frame"])
    frames = sum(1 for item in items if item["frame"])
    optional = sum(1 for item in items if item["optional"])
    seen_records = sum(1 for w in seen if w >> 60 <= 7)
    seen_frames = sum(1 for w in seen if is_frame_first(w))
    lost = sum(m[2] for m in comparison.markers)

    if comparison.mismatch:
        item_index, seen_index, reason = comparison.mismatch
        failures.append("first mismatch (%s) at expected word %s, seen word %d" % (
            reason, items[item_index]["index"] if item_index < len(items) else "end",
            seen_index))
        expected_index = items[item_index]["index"] if item_index < len(items) else len(
            expected_words)
        detail = ["  expected:"] + context(expected_words, expected_index, "expected")
        detail += ["  seen:"] + context(seen, seen_index, "seen")
    else:
        detail = []

    run_gaps = int(meta.get("run_gaps", ["0"])[0])
    for index, problem in invariants(seen, run_gaps)[:10]:
        failures.append("invariant: seen word %d: %s" % (index, problem))

    # Case-specific rules
    if "expect_no_drop" in meta and comparison.markers:
        failures.append("%d drop markers where none may occur" % len(comparison.markers))
    if "expect_marker_reasons" in meta:
        allowed = int(meta["expect_marker_reasons"][0], 0)
        for index, reasons, count in comparison.markers:
            if reasons & ~allowed or not reasons:
                failures.append("drop marker at seen word %d has reasons %d" % (index, reasons))
    if "expect_min_markers" in meta:
        least = int(meta["expect_min_markers"][0])
        if len(comparison.markers) < least:
            failures.append("%d drop markers, at least %d expected" %
                            (len(comparison.markers), least))
    for rule in meta.get("marker_sum_reg", []):
        name, mask = rule.split()
        total = sum(m[2] for m in comparison.markers if m[1] & int(mask, 0))
        if name not in regs:
            failures.append("register %s was not logged" % name)
        elif regs[name] != total:
            failures.append("register %s reads %d, drop markers account for %d" %
                            (name, regs[name], total))
    for rule in meta.get("reg_expect", []):
        name, value, mask = rule.split()
        if name not in regs:
            failures.append("register %s was not logged" % name)
        elif regs[name] & int(mask, 16) != int(value, 16) & int(mask, 16):
            failures.append("register %s reads %08x, expected %s under mask %s" %
                            (name, regs[name], value, mask))
    if "marker_at" in meta:
        position = int(meta["marker_at"][0])
        if position >= len(seen) or seen[position] >> 60 != CODE_DROP:
            failures.append("no drop marker at seen word %d, where the failing record began" %
                            position)
    if "expect_straddle" in meta:
        entries_in_ring = int(meta["ring_entries"][0])
        straddles = [i for i in range(len(seen) - 1)
                     if i % entries_in_ring == entries_in_ring - 1 and is_frame_first(seen[i])]
        if not straddles:
            failures.append("no frame-start record straddles the ring end")
        else:
            print("frame starts across the ring end at seen words %s" %
                  " ".join(str(i) for i in straddles[:8]))
    if "dco_word" in meta:
        wanted = int(meta["dco_word"][0])
        strobes = [e[1].split() for e in entries[start:] if e[0] == "event"]
        strobes = [(int(f[1]), int(f[2])) for f in strobes if f[0] == "dco" and len(f) >= 3]
        wrong = [s for s in strobes if s[1] != wanted]
        if wrong:
            failures.append("DCO word %d at cycle %d, expected %d" % (wrong[0][1], wrong[0][0],
                                                                     wanted))
        if "epoch_cycles" in meta and len(strobes) > 2:
            spacing = float(meta["epoch_cycles"][0])
            span = strobes[-1][0] - strobes[0][0]
            if abs(span / spacing + 1 - len(strobes)) > 2:
                failures.append("%d DCO strobes over %d cycles, one per epoch is %.0f" %
                                (len(strobes), span, span / spacing + 1))
    if "dead_time_regs" in meta:
        counts = meta["dead_time_drops"][0].split()
        for index, count in enumerate(counts):
            name = "dt_drop%d" % index
            # Pilot B's count is checked where a case reads it; with no hits it must stay 0
            if index == 9 and name not in regs and int(count) == 0:
                continue
            if name not in regs:
                failures.append("register %s was not logged" % name)
            elif regs[name] != int(count):
                failures.append("DT_DROP%d reads %d, the model drops %s" % (index, regs[name],
                                                                          count))
    if "first_hit_count" in meta:
        wanted = int(meta["first_hit_count"][0])
        tolerance = int(meta.get("first_hit_count_tolerance", ["0"])[0])
        reported = [e.split()[1] for e in events if e.split()[0] == "first_hit_count"]
        if not reported:
            failures.append("seen.txt has no first_hit_count event")
        elif abs(int(reported[0]) - wanted) > tolerance:
            failures.append("first hit at count %s, the model puts it at %d" %
                            (reported[0], wanted))

    if "sift_counts" in meta:
        from sifting import check_events
        failures += check_events(expected_words, seen, meta, comparison.markers, regs)

    print("summary: expected %d records and %d frame starts (%d optional); seen %d records, "
          "%d frame starts, %d drop markers accounting for %d lost records, %d frame starts "
          "past the model's end" % (records, frames, optional, seen_records, seen_frames,
                                    len(comparison.markers), lost, comparison.extra_frames))
    if "rate_window" in meta:
        first, last = (int(v) for v in meta["rate_window"][0].split())
        rate = records / ((last - first) / CLOCK_HZ) / 1e6
        delivered = seen_records / ((last - first) / CLOCK_HZ) / 1e6
        print("rate: %.1f M detections/s offered as records, %.1f M records/s delivered" %
              (rate, delivered))
    for failure in failures:
        print("FAIL: " + failure)
    for line in detail:
        print(line)
    if failures:
        print("CHECK FAILED")
        return False
    print("CHECK PASSED")
    return True
