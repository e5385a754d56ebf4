"""Check of a closed-loop run: exact stream fields, and slot and phase on the transmitter's grid."""

import bisect
import math
import os

import numpy as np

from datapath import LATENCY_MAX, in_gate

CODE_FRAME = 0xF
CODE_DROP = 0xE
CLOCK_MHZ = 384.0
STATE_IDLE = 0
STATE_OPEN_LOOP = 1
STATE_PULL_IN = 3
STATE_LOCKED = 4
STATE_HOLDOVER = 5
STATE_COAST = 6

# Pilot periods around a missing pilot in which records may carry the unlocked flag: the
# decision comes half a period late and two good pilots resume LOCKED
MISS_BEFORE = 1
MISS_AFTER = 5
# Records that may still use an epoch published before the lock was seen
LOCK_SETTLE_CYCLES = 400
# Cycles either side of a change of the active pilot in which a frame start may name either
ACTIVE_MARGIN = 1500


def read_rows(out_dir):
    rows = []
    path = os.path.join(out_dir, "expected_loop.txt")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if parts[0] != "det" or len(parts) not in (9, 10):
                raise ValueError("%s:%d: cannot read %r" % (path, number, line.rstrip()))
            rows.append({"input": int(parts[1]), "time": int(parts[2]), "spread": int(parts[3]),
                         "ideal": float(parts[4]), "true": float(parts[5]),
                         "afterpulse": int(parts[6]), "port": int(parts[7]),
                         "code": int(parts[8]),
                         "ideal_b": float(parts[9]) if len(parts) == 10 else None})
    return rows


def fields(word):
    return {"input": word >> 60, "gate": (word >> 59) & 1, "marker": (word >> 58) & 1,
            "afterpulse": (word >> 57) & 1, "unlocked": (word >> 56) & 1,
            "phase": (word >> 44) & 0xFFF, "slot": (word >> 28) & 0xFFFF,
            "frame": word & 0xFFFFFFF}


def pair_records(rows, records):
    """Pairs (row, seen index) in stream order; records on two inputs whose times the model
    knows only to within their spread may come in either order."""
    pairs = []
    index = 0
    while index < min(len(rows), len(records)):
        row = rows[index]
        seen_input = records[index][1] >> 60
        if seen_input == row["input"]:
            pairs.append((row, records[index]))
            index += 1
            continue
        if index + 1 < min(len(rows), len(records)):
            other = rows[index + 1]
            close = abs(other["time"] - row["time"]) <= row["spread"] + other["spread"] + 1
            if (close and seen_input == other["input"] and
                    records[index + 1][1] >> 60 == row["input"]):
                pairs.append((other, records[index]))
                pairs.append((row, records[index + 1]))
                index += 2
                continue
        return pairs, index
    if len(rows) != len(records):
        return pairs, index
    return pairs, None


def active_pilot(meta, cycle):
    """The model's active pilot at a cycle, or None near a change."""
    for text in meta["pilot_active"]:
        low, high, pilot = (float(v) for v in text.split())
        if low + ACTIVE_MARGIN <= cycle <= high - ACTIVE_MARGIN:
            return int(pilot)
    return None


def switch_windows(meta, errors, ports, peak_bound, rms_bound, figures):
    """Tracking figures over the window around each switch the model expects."""
    failures = []
    if "switch_window_us" not in meta:
        return failures
    half = float(meta["switch_window_us"][0]) * CLOCK_MHZ / 2
    for text in meta.get("pilot_switch", []):
        low, high = (int(v) for v in text.split()[:2])
        centre = (low + high) / 2
        inside = (ports >= centre - half) & (ports <= centre + half)
        if not inside.any():
            failures.append("no record within the window around the switch at cycle %d" % centre)
            continue
        values = errors[inside]
        rms = float(np.sqrt(np.mean(values ** 2)))
        peak = float(np.max(np.abs(values)))
        figures.append("switch_window %d..%d records %d rms_ps %.2f peak_ps %.2f" % (
            centre - half, centre + half, values.size, rms, peak))
        if rms > rms_bound or peak > peak_bound:
            failures.append("around the switch at cycle %d: %.2f ps RMS, %.2f ps peak (bounds "
                            "%.1f and %.1f)" % (centre, rms, peak, rms_bound, peak_bound))
    return failures


def check_switches(meta, seen, regs, figures):
    """Switch count and the pilot bit's changes against the model's switches."""
    failures = []
    wanted = int(meta.get("switch_count_expect", ["0"])[0])
    if "switch_count" in regs:
        figures.append("register switch_count %d (model %d)" % (regs["switch_count"], wanted))
        if regs["switch_count"] != wanted:
            failures.append("SWITCH_COUNT reads %d, the model switches %d times" %
                            (regs["switch_count"], wanted))
    bits = [(seen[i] >> 57) & 1 for i in range(len(seen) - 1)
            if seen[i] >> 60 == CODE_FRAME and not (seen[i] >> 59) & 1 and
            seen[i + 1] >> 60 == CODE_FRAME and (seen[i + 1] >> 59) & 1]
    changes = sum(1 for a, b in zip(bits, bits[1:]) if a != b)
    figures.append("pilot_bit_changes %d" % changes)
    for text in meta.get("pilot_switch", []):
        figures.append("model_switch %s" % text)
    return failures


def check_loop(out_dir, meta, seen, regs, events, invariant_problems):
    failures = []
    figures = []
    try:
        rows = read_rows(out_dir)
    except (OSError, ValueError) as error:
        print("CHECK FAILED: %s" % error)
        return False
    for index, problem in invariant_problems[:10]:
        failures.append("invariant: seen word %d: %s" % (index, problem))

    slot_ps = float(meta["slot_ps"][0])
    length = int(meta["frame_length"][0])
    marker_len = int(meta["marker_len"][0])
    gate_start, gate_end = (int(v) for v in meta["gate"][0].split())
    peak_bound = float(meta["track_peak_ps"][0])
    rms_bound = float(meta["track_rms_ps"][0])
    lock_window = int(meta["lock_window"][0])
    gaps = [tuple(int(v) for v in text.split()) for text in meta.get("pilot_gaps", [])]
    u_ps = 1e6 / CLOCK_MHZ / 4096

    # Stream structure and drop markers
    markers = [i for i, w in enumerate(seen) if w >> 60 == CODE_DROP]
    if markers:
        failures.append("%d drop markers where none may occur (first at seen word %d)" %
                        (len(markers), markers[0]))
    records = [(i, w) for i, w in enumerate(seen) if w >> 60 <= 7]
    pairs, mismatch = pair_records(rows, records)
    if mismatch is not None:
        if mismatch < min(len(rows), len(records)):
            row = rows[mismatch]
            failures.append("record %d (seen word %d) is from input %d, the model has input %d "
                            "(cycle %d)" % (mismatch, records[mismatch][0],
                                            records[mismatch][1] >> 60, row["input"],
                                            row["port"]))
        failures.append("%d detection records seen, the model expects %d" %
                        (len(records), len(rows)))

    # Lock point from the bench's marks
    marks = {}
    for text in events:
        parts = text.split()
        if parts[0] in ("mark", "polled") and len(parts) == 3:
            marks.setdefault(parts[1], int(parts[2]))
    lock_cycle = marks.get("lock")
    if "acq_start" in marks and lock_cycle is not None:
        lock_us = (lock_cycle - marks["acq_start"]) / CLOCK_MHZ
        figures.append("lock_time_us %.1f" % lock_us)
        limit = float(meta.get("lock_limit_us", ["1500"])[0])
        if lock_us > limit:
            failures.append("pilot lock took %.1f us, the limit is %.0f us" % (lock_us, limit))
    elif "acq_start" in marks:
        failures.append("the bench never saw PILOT_LOCK")
    # After a step of the pilot's path the records are held to the moved grid only from the
    # relock on, since until the loop loses lock they follow the old one
    relock_cycle = None
    if "relock_mark" in meta:
        relock_cycle = marks.get(meta["relock_mark"][0])
        if relock_cycle is None:
            failures.append("the bench never saw PILOT_LOCK again after the loss")
        else:
            figures.append("relock_cycle %d" % relock_cycle)
    step_spans = []
    for text in meta.get("pilot_steps", []):
        cycle = int(text.split()[0])
        end = relock_cycle + LOCK_SETTLE_CYCLES if relock_cycle is not None else float("inf")
        step_spans.append((cycle, end))
        if relock_cycle is not None:
            figures.append("relock_after_step_us %.1f" % ((relock_cycle - cycle) / CLOCK_MHZ))
    # Each locked run gets the figures of its own, over the records not flagged unlocked
    locked_runs = "locked_runs" in meta
    if "cal_done" in meta:
        low, high = (int(v) for v in meta["cal_done"][0].split())
        seen_done = marks.get("cal_done")
        if seen_done is None:
            failures.append("the bench never saw CAL_STAT DONE")
        else:
            figures.append("cal_done_cycle %d (model %d..%d)" % (seen_done, low, high))
            # The poll reads every few cycles, so it sees DONE a little late
            if not low <= seen_done <= high + 64:
                failures.append("CAL_STAT DONE seen at cycle %d, the model has %d..%d" %
                                (seen_done, low, high))

    # Record by record
    first_pilot_time = None
    if "first_uncovered_before" in meta:
        first_pilot_time = int(meta["first_uncovered_before"][0])
    alignment = None
    errors = []
    error_ports = []
    true_errors = []
    other_slot = 0
    true_other_slot = 0
    before_epoch = 0
    locked_checked = 0
    start_positions = []
    start_states = []
    for index in range(len(seen) - 1):
        if (seen[index] >> 60 == CODE_FRAME and not (seen[index] >> 59) & 1 and
                seen[index + 1] >> 60 == CODE_FRAME and (seen[index + 1] >> 59) & 1):
            start_positions.append(index)
            start_states.append((seen[index + 1] >> 56) & 7)
    # A case that loses lock in a dropout runs from the first COAST frame start to the next
    # LOCKED one in COAST and PULL_IN, where records are flagged and off the tracked grid
    lost = []
    restarts = []
    # A lock loss into PULL_IN (a rebase) starts a lost span too in the second pilot's cases
    losing = (STATE_IDLE, STATE_COAST, STATE_PULL_IN) if "grid_pilot" in meta else (STATE_COAST,)
    if "pilot_steps" in meta:
        # A step of the pilot's path loses lock by LOCK_N bad pilots, straight into PULL_IN
        losing = (STATE_COAST, STATE_PULL_IN)
    if "lose_lock" in meta and lock_cycle is not None:
        begin = None
        for position, state in zip(start_positions, start_states):
            later_rows = [row for row, (at, _) in pairs if at > position]
            settled = later_rows and later_rows[0]["port"] >= lock_cycle + LOCK_SETTLE_CYCLES
            if begin is None and state in losing and settled:
                begin = position
            elif begin is not None and state == STATE_LOCKED:
                lost.append((begin, position))
                begin = None
        if begin is not None:
            lost.append((begin, len(seen)))
        # A rebase restarts the epochs at the slot map without a frame start, so the span
        # takes in the uncovered records just before its first frame start
        for number, (first, last) in enumerate(lost):
            while first > 0 and seen[first - 1] >> 60 < CODE_DROP:
                word = fields(seen[first - 1])
                if not (word["unlocked"] and word["phase"] == 0 and word["slot"] == length - 1):
                    break
                first -= 1
            lost[number] = (first, last)
        # A RESTART drops lock before the first frame start of PULL_IN, so its lost span
        # starts at the first record that may reach the slot map after it
        for text in meta.get("restart_window", []):
            low, high = (int(v) for v in text.split())
            first = next((at for row, (at, _) in pairs if row["port"] >= low - LATENCY_MAX),
                         None)
            if first is None or lock_cycle is None or low < lock_cycle:
                continue
            following = [span for span in lost if span[1] >= first]
            if following:
                lost[lost.index(following[0])] = (min(first, following[0][0]), following[0][1])
            else:
                lost.append((first, len(seen)))
            later_starts = [position for position in start_positions if position > first]
            restarts.append((high, later_starts[0] if later_starts else len(seen)))
        lost.sort()
        figures.append("lock_lost_spans %s" % " ".join("%d..%d" % span for span in lost))
        if not lost:
            failures.append("the case loses lock, but no frame start shows COAST after lock")

    def in_lost(index):
        return any(first <= index <= last for first, last in lost)

    # Frame sync moves the numbering at each realignment frame start: a lock by a multiple
    # of 256 slots and a slip by one or two, so the grid is aligned again after each
    frame_sync = "frame_sync" in meta
    realigns = [position for position in start_positions if (seen[position] >> 58) & 1]
    realigns_passed = 0
    shifts = []
    # The grid the epochs follow: the acquired pilot's, and after each lost span the grid of
    # the pilot that recovered the lock, which the frame start ending the span names
    grid_pilot = int(meta.get("grid_pilot", ["8"])[0])
    grids = [(-1, grid_pilot)]
    for first, last in lost:
        if last < len(seen) - 1:
            grids.append((last, 9 if (seen[last] >> 57) & 1 else 8))

    def grid_at(index):
        chosen = grid_pilot
        for begin, pilot in grids:
            if index > begin:
                chosen = pilot
        return chosen

    # Records from which the photon-aided correction has settled, and the light's grid
    settle_cycle = None
    light = 0.0
    if "photon_settle" in meta:
        settle, light = meta["photon_settle"][0].split()
        settle_cycle, light = int(settle), float(light)
    elif "light_settle" in meta:
        settle, light = meta["light_settle"][0].split()
        light = float(light)
        settle_cycle = lock_cycle + int(settle) if lock_cycle is not None else None
        figures.append("light_grid_slots %.5f, held from cycle %s" % (light, settle_cycle))
    run_errors = {}

    pre_lock = {STATE_OPEN_LOOP: 0, STATE_PULL_IN: 0}
    trace = []
    flag_failures = []
    for row, (seen_index, word) in pairs:
        seen_fields = fields(word)
        where = "seen word %d (input %d, cycle %d)" % (seen_index, row["input"], row["port"])
        if seen_fields["afterpulse"] != row["afterpulse"]:
            flag_failures.append("%s: afterpulse flag %d, the model has %d" %
                                 (where, seen_fields["afterpulse"], row["afterpulse"]))
        if seen_fields["gate"] != int(in_gate(seen_fields["phase"], gate_start, gate_end)):
            flag_failures.append("%s: in-gate flag %d with phase %d" %
                                 (where, seen_fields["gate"], seen_fields["phase"]))
        if seen_fields["marker"] != int(seen_fields["slot"] < marker_len):
            flag_failures.append("%s: in-marker flag %d with slot %d" %
                                 (where, seen_fields["marker"], seen_fields["slot"]))
        if first_pilot_time is not None and row["time"] + row["spread"] < first_pilot_time:
            before_epoch += 1
            wanted = {"unlocked": 1, "phase": 0, "slot": length - 1, "frame": 0}
            for key, value in wanted.items():
                if seen_fields[key] != value:
                    flag_failures.append("%s: before the first pilot %s is %d, expected %d" %
                                         (where, key, seen_fields[key], value))
            continue
        if lock_cycle is None or row["port"] < lock_cycle + LOCK_SETTLE_CYCLES:
            # Before lock: between two frame starts of one state the flag follows that state
            slot = bisect.bisect_left(start_positions, seen_index)
            if 0 < slot < len(start_positions):
                before, after = start_states[slot - 1], start_states[slot]
                if before == after and before in (STATE_OPEN_LOOP, STATE_PULL_IN):
                    wanted = int(before == STATE_PULL_IN)
                    pre_lock[before] += 1
                    if seen_fields["unlocked"] != wanted:
                        flag_failures.append("%s: unlocked flag %d inside a frame of servo "
                                             "state %d" % (where, seen_fields["unlocked"], before))
            continue

        relocked = (relock_cycle is not None and locked_runs and
                    row["port"] >= relock_cycle + LOCK_SETTLE_CYCLES and
                    not seen_fields["unlocked"])
        if in_lost(seen_index) and not relocked:
            alignment = None
            # After a RESTART and before the next frame start a record is uncovered or mapped
            # in PULL_IN, flagged either way
            for high, next_start in restarts:
                if row["port"] > high and seen_index < next_start and \
                        not seen_fields["unlocked"]:
                    flag_failures.append("%s: no unlocked flag after the RESTART" % where)
            # Between two frame starts of COAST or PULL_IN every record is flagged
            slot = bisect.bisect_left(start_positions, seen_index)
            if 0 < slot < len(start_positions):
                before, after = start_states[slot - 1], start_states[slot]
                if before == after and before in (STATE_COAST, STATE_PULL_IN) and \
                        not seen_fields["unlocked"]:
                    flag_failures.append("%s: no unlocked flag in a frame of servo state %d" %
                                         (where, before))
            continue

        # Position on the grid, aligned once to whole pilot periods per locked run
        mapped = seen_fields["frame"] * length + seen_fields["slot"]
        position = mapped + seen_fields["phase"] / 4096.0
        ideal = row["ideal"]
        if grid_at(seen_index) == 9:
            if row["ideal_b"] is None:
                failures.append("the grid is pilot B's, but the model has no pilot B")
                break
            ideal = row["ideal_b"]
        if "photon_settle" in meta or "light_settle" in meta:
            # The photon-aided correction centres the light on the gate centre, so the grid
            # is the light's once it has settled
            if settle_cycle is None or row["port"] < settle_cycle:
                continue
            ideal -= light
        if any(low <= row["port"] < high for low, high in step_spans):
            continue
        passed = bisect.bisect_left(realigns, seen_index)
        if frame_sync and alignment is not None and passed != realigns_passed:
            # A lock moves the grid by whole pilot periods and a slip by one or two slots
            moved = round(position - ideal) - alignment
            shifts.append(moved)
            if moved % 256 not in (0, 1, 2, 254, 255):
                flag_failures.append("%s: the numbering moves by %d slots at a realignment" %
                                     (where, moved))
            alignment += moved
        realigns_passed = passed
        if alignment is None:
            alignment = 256 * round((position - ideal) / 256.0)
            figures.append("grid_alignment_slots %d (pilot %s)" %
                           (alignment, "B" if grid_at(seen_index) == 9 else "A"))
        error_ps = (position - ideal - alignment) * slot_ps
        bound = peak_bound + row["spread"] * u_ps + slot_ps / 4096
        # Records flagged unlocked lie outside the figures of a locked run
        held = not (locked_runs and seen_fields["unlocked"])
        if held:
            errors.append(error_ps)
            error_ports.append(row["port"])
            true_errors.append((position - row["true"] - alignment) * slot_ps)
            if locked_runs:
                run = sum(1 for first, _ in lost if first <= seen_index)
                run_errors.setdefault(run, []).append(error_ps)
        trace.append("%d %d %.2f %d\n" % (row["port"], math.floor(row["ideal"] / 256.0), error_ps,
                                          seen_fields["unlocked"]))
        if math.floor(ideal + alignment) != mapped:
            other_slot += 1
        if math.floor(row["true"] + alignment) != mapped:
            true_other_slot += 1
        if held and abs(error_ps) > bound:
            flag_failures.append("%s: slot %d phase %d frame %d is %.1f ps from the grid "
                                 "position of its timestamp (bound %.1f ps)" %
                                 (where, seen_fields["slot"], seen_fields["phase"],
                                  seen_fields["frame"], error_ps, bound))

        # Unlocked flag: only near missing pilots, and always inside a long dropout
        locked_checked += 1
        period = math.floor(row["ideal"] / 256.0)
        may = any(first - MISS_BEFORE <= period <= last + MISS_AFTER for first, last in gaps)
        must = any(first + MISS_AFTER + 1 <= period <= last for first, last in gaps)
        if seen_fields["unlocked"] and not may:
            flag_failures.append("%s: unlocked flag in pilot period %d, no pilot missing near it"
                                 % (where, period))
        if must and not seen_fields["unlocked"]:
            flag_failures.append("%s: no unlocked flag in pilot period %d, inside a dropout" %
                                 (where, period))
    # Error of every record after lock, for plots: port cycle, pilot period, ps, unlocked
    with open(os.path.join(out_dir, "phase_errors.txt"), "w") as handle:
        handle.writelines(trace)
    failures.extend(flag_failures[:20])
    if len(flag_failures) > 20:
        failures.append("%d more record failures" % (len(flag_failures) - 20))

    if lock_cycle is not None and not errors:
        failures.append("no record after lock to check against the grid")
    if errors:
        values = np.array(errors)
        rms = float(np.sqrt(np.mean(values ** 2)))
        peak = float(np.max(np.abs(values)))
        figures.append("records_after_lock %d" % len(errors))
        figures.append("phase_error_rms_ps %.2f" % rms)
        figures.append("phase_error_peak_ps %.2f" % peak)
        figures.append("phase_error_mean_ps %.2f" % float(values.mean()))
        figures.append("records_in_neighbour_slot %d (all within the bound of a slot edge)" %
                       other_slot)
        true_values = np.array(true_errors)
        figures.append("true_edge_error_rms_ps %.2f" % float(np.sqrt(np.mean(true_values ** 2))))
        figures.append("true_edge_error_peak_ps %.2f" % float(np.max(np.abs(true_values))))
        figures.append("records_off_true_edge_slot %d" % true_other_slot)
        if rms > rms_bound:
            failures.append("phase error %.2f ps RMS after lock, the bound is %.1f ps" %
                            (rms, rms_bound))
        failures.extend(switch_windows(meta, values, np.array(error_ports), peak_bound,
                                       rms_bound, figures))
    for run, values in sorted(run_errors.items()):
        values = np.array(values)
        rms = float(np.sqrt(np.mean(values ** 2)))
        figures.append("locked_run %d records %d rms_ps %.2f peak_ps %.2f mean_ps %.2f" % (
            run, values.size, rms, float(np.max(np.abs(values))), float(values.mean())))
        if rms > rms_bound:
            failures.append("locked run %d: phase error %.2f ps RMS, the bound is %.1f ps" %
                            (run, rms, rms_bound))
    if locked_runs and relock_cycle is not None and len(run_errors) < 2:
        failures.append("no record of the relocked run to check against the grid")
    if before_epoch:
        figures.append("records_before_first_pilot %d" % before_epoch)
    if pre_lock[STATE_OPEN_LOOP] or pre_lock[STATE_PULL_IN]:
        figures.append("records_before_lock open_loop %d pull_in %d" %
                       (pre_lock[STATE_OPEN_LOOP], pre_lock[STATE_PULL_IN]))

    # Frame starts after lock: state, flag, pilot, steering word and phase error
    dco_expect, dco_tolerance = (float(v) for v in meta["dco_expect"][0].split())
    starts = 0
    pilot_failures = []
    for index in range(len(seen) - 1):
        first, second = seen[index], seen[index + 1]
        if not (first >> 60 == CODE_FRAME and not (first >> 59) & 1 and
                second >> 60 == CODE_FRAME and (second >> 59) & 1):
            continue
        state = (second >> 56) & 7
        unlocked = (first >> 56) & 1
        following = [row for row, (position, _) in pairs if position > index]
        if "pilot_active" in meta and following:
            wanted = active_pilot(meta, following[0]["port"])
            if wanted is not None and (first >> 57) & 1 != int(wanted == 9):
                pilot_failures.append("seen word %d: frame start names pilot %s, the model has "
                                      "%s (cycle %d)" % (index, "B" if (first >> 57) & 1 else "A",
                                                         "B" if wanted == 9 else "A",
                                                         following[0]["port"]))
        if (first >> 58) & 1 and not frame_sync:
            failures.append("seen word %d: realign flag without a new offset" % index)
        if unlocked != int(state not in (STATE_OPEN_LOOP, STATE_LOCKED)):
            failures.append("seen word %d: unlocked flag %d with servo state %d" %
                            (index, unlocked, state))
        later = [row for row, (position, _) in pairs if position > index]
        if lock_cycle is None or not later or later[0]["port"] < lock_cycle + LOCK_SETTLE_CYCLES:
            continue
        starts += 1
        if in_lost(index + 1) and state in (STATE_IDLE, STATE_COAST, STATE_PULL_IN):
            continue
        if state not in (STATE_LOCKED, STATE_HOLDOVER):
            failures.append("seen word %d: servo state %d after lock" % (index + 1, state))
        dco = (second >> 32) & 0xFFFFFF
        dco -= (1 << 24) if dco >> 23 else 0
        # The photon-aided correction moves the frequency with the grid until it settles, and
        # after a step of the pilot's path the frequency comes back at the loop's own pace,
        # which only the word at the end of the run is held to
        settling = (settle_cycle is not None and later[0]["port"] < settle_cycle) or \
            any(later[0]["port"] >= low for low, _ in step_spans)
        if abs(dco - dco_expect) > dco_tolerance and not settling:
            failures.append("seen word %d: DCO word %d, the pilot offset gives %.1f" %
                            (index + 1, dco, dco_expect))
        error = second & 0xFFFFFFFF
        error -= (1 << 32) if error >> 31 else 0
        if state == STATE_LOCKED and abs(error) > lock_window:
            failures.append("seen word %d: phase error %d u outside LOCK_WIN while locked" %
                            (index + 1, error))
    figures.append("frame_starts_after_lock %d" % starts)
    if frame_sync:
        figures.append("realignments %d, numbering moved by %s slots" % (
            len(realigns), " ".join(str(s) for s in shifts) or "nothing"))
    failures.extend(pilot_failures[:10])
    if len(pilot_failures) > 10:
        failures.append("%d more frame starts with the wrong pilot" % (len(pilot_failures) - 10))
    if "pilot_active" in meta:
        failures.extend(check_switches(meta, seen, regs, figures))

    # Steering word at the plant and the frequency read back
    strobes = [e.split() for e in events if e.split()[0] == "dco" and len(e.split()) >= 3]
    if lock_cycle is not None:
        after = [int(f[2]) for f in strobes if int(f[1]) >= lock_cycle]
        if after:
            figures.append("dco_word_last %d (pilot offset gives %.1f)" % (after[-1], dco_expect))
            if abs(after[-1] - dco_expect) > dco_tolerance:
                failures.append("DCO word %d at the end, the pilot offset gives %.1f" %
                                (after[-1], dco_expect))
    if "lock_freq" in regs:
        value = regs["lock_freq"]
        value -= (1 << 32) if value >> 31 else 0
        wanted, tolerance = (float(v) for v in meta["freq_ppb_expect"][0].split())
        figures.append("freq_ppb %d (pilot offset gives %.0f)" % (value, wanted))
        if abs(value - wanted) > tolerance:
            failures.append("LOCK_FREQ reads %d ppb, the pilot offset gives %.0f" %
                            (value, wanted))
    if "acq_freq" in regs:
        value = regs["acq_freq"]
        value -= (1 << 32) if value >> 31 else 0
        wanted, tolerance = (float(v) for v in meta["acq_freq_expect"][0].split())
        if abs(value - wanted) > tolerance:
            failures.append("ACQ_FREQ reads %d ppb, the pilot offset gives %.0f" %
                            (value, wanted))
    for name in ("acq_stat", "acq_freq", "lock_stat", "lock_loss", "pilot_miss", "pilot_outlier"):
        if name in regs:
            value = regs[name]
            value -= (1 << 32) if name == "acq_freq" and value >> 31 else 0
            figures.append("register %s %s" % (name, value if name == "acq_freq" else
                                               "0x%08x" % value))
    for rule in meta.get("reg_expect", []):
        name, value, mask = rule.split()
        if name not in regs:
            failures.append("register %s was not logged" % name)
        elif regs[name] & int(mask, 16) != int(value, 16) & int(mask, 16):
            failures.append("register %s reads %08x, expected %s under mask %s" %
                            (name, regs[name], value, mask))
    for rule in meta.get("reg_near", []):
        name, value, tolerance = rule.split()
        if name not in regs:
            failures.append("register %s was not logged" % name)
            continue
        signed = regs[name] - (1 << 32) if regs[name] >> 31 else regs[name]
        figures.append("register %s %d, truth %.0f (+/- %.0f)" % (name, signed, float(value),
                                                                float(tolerance)))
        if abs(signed - float(value)) > float(tolerance):
            failures.append("register %s reads %d, the truth is %.0f within %.0f" %
                            (name, signed, float(value), float(tolerance)))

    print("summary: expected %d records, seen %d records, %d frame starts, %d drop markers" %
          (len(rows), len(records), sum(1 for w in seen if w >> 60 == CODE_FRAME) // 2,
           len(markers)))
    for figure in figures:
        print("figure " + figure)
    for failure in failures:
        print("FAIL: " + failure)
    if failures:
        print("CHECK FAILED")
        return False
    print("CHECK PASSED")
    return True
