"""The second pilot: which pilot the loop follows when, and the truth of the standby's offset."""

import numpy as np

from datapath import FINE, FRONT_END_SLACK, CaseError, Timeline, sign_extend
from registers import RESET_VALUES, field
from stimulus import (PILOT_B_INPUT, PILOT_INPUT, TICKS_PER_CYCLE, TICKS_PER_U,
                      pilot_b_offset_ticks, pilot_grid)

SWITCH_MISSES_FLOOR = 4
AVG_LOG2_MAX = 12
# Cycles from W passing the decision time to the switch, and the slack around it
DECISION_SLACK_LO = 40
DECISION_SLACK_HI = 400
# Measured standby periods beyond QUALIFY_N that a case leaves before it relies on QUALIFIED
QUALIFY_MARGIN = 64


def presence(hits, input_id, origin, period, first, last, segment):
    """One flag per pilot period first..last: a pulse of this input reached the ports while
    its CH_EN bit was set."""
    mine = np.nonzero(hits.input_id == input_id)[0]
    enable = Timeline("CH_EN[%d]" % input_id, (RESET_VALUES["CH_EN"] >> input_id) & 1,
                      [(lo, hi + FRONT_END_SLACK, (value >> input_id) & 1)
                       for lo, hi, value in segment.register("CH_EN")])
    enabled, unsure = enable.at(hits.cycle[mine])
    if unsure.any():
        raise CaseError("pilot input %d hit at cycle %d while CH_EN changes" %
                        (input_id, hits.cycle[mine][unsure][0]))
    mine = mine[enabled == 1]
    times = hits.cycle[mine] * TICKS_PER_CYCLE - hits.elapsed[mine]
    index = np.round((times - origin) / period).astype(np.int64) - first
    flags = np.zeros(last - first + 1, dtype=bool)
    inside = (index >= 0) & (index < flags.size)
    flags[index[inside]] = True
    return flags


def switch_config(segment, cycle):
    """SWITCH_MISSES, the effective QUALIFY_N and AVG_LOG2 in force at a cycle."""
    word = segment.timeline("PILOT_SWITCH_CFG").value(cycle, cycle, " (PILOT_SWITCH_CFG)")
    misses = max(SWITCH_MISSES_FLOOR, field("PILOT_SWITCH_CFG", word, "SWITCH_MISSES"))
    avg_log2 = min(AVG_LOG2_MAX, max(1, field("PILOT_SWITCH_CFG", word, "AVG_LOG2")))
    qualify = max(1 << avg_log2, field("PILOT_SWITCH_CFG", word, "QUALIFY_N"))
    return misses, qualify, avg_log2


def settled(line, cycle):
    """A field's value at a decision; while a write may still be landing it counts as 0, which
    the qualification margin covers."""
    values, unsure = line.over(cycle - DECISION_SLACK_HI, cycle + DECISION_SLACK_HI)
    return int(values[0]) if not unsure[0] else 0


def lock_cycle_bound(case):
    """The cycle by which the script's lock poll must have seen PILOT_LOCK."""
    for step in case["script"]:
        if step[0] == "poll_until" and step[-1] == "lock":
            return int(step[4])
    return None


class Pilots:
    """Active pilot over the run as the specification's switching rules give it, for a case
    that locks by its lock poll and keeps the loop LOCKED or HOLDOVER afterwards (except in the
    spans the case names as lost). Periods whose outcome the rules leave open raise CaseError,
    so a case must place its events clear of them."""

    def __init__(self, case, hits, segment):
        pilot = case["pilot"]
        self.origin, self.period = pilot_grid(pilot)
        self.period_cycles = self.period / TICKS_PER_CYCLE
        self.first = 0
        self.last = int((segment.end * TICKS_PER_CYCLE - self.origin) / self.period) + 1
        self.present = {
            PILOT_INPUT: presence(hits, PILOT_INPUT, self.origin, self.period, self.first,
                                  self.last, segment),
            PILOT_B_INPUT: presence(hits, PILOT_B_INPUT, self.origin, self.period, self.first,
                                    self.last, segment)}
        self.switches = []
        self.refusals = []
        self.intervals = []
        self.standby_state = []
        self.standby_misses = []
        selects = segment.timeline("PILOT_SEL", lambda w: w & 1)
        acquired = [e for e in segment.writes if e.name == "ACQ_CTRL" and e.value & 1]
        start_cycle = acquired[0].hi if acquired else segment.start
        self.initial = PILOT_B_INPUT if selects.value(start_cycle, start_cycle, " (SELECT)") \
            else PILOT_INPUT
        self.run(case, segment)

    def period_of(self, cycle):
        return int(np.floor((cycle * TICKS_PER_CYCLE - self.origin) / self.period))

    def next_decision(self, cycle):
        """Period whose decision is the first one after the cycle."""
        return int(np.ceil((cycle * TICKS_PER_CYCLE - self.origin) / self.period - 0.5))

    def decision_cycle(self, k):
        return (self.origin + (k + 0.5) * self.period) / TICKS_PER_CYCLE

    def missed(self, pilot, k):
        return not self.present[pilot][k - self.first]

    def run(self, case, segment):
        lock = lock_cycle_bound(case)
        active = self.initial
        since = self.first
        if lock is None:
            self.intervals.append((segment.start, segment.end, active))
            return
        lost = [tuple(span) for span in case.get("pilot_switch", {}).get("lost", [])]
        protect = segment.timeline("PILOT_SEL", lambda w: (w >> 1) & 1)
        auto = segment.timeline("PILOT_SEL", lambda w: (w >> 2) & 1)
        requests = [(e.lo, e.hi) for e in segment.writes
                    if e.name == "PILOT_SEL" and (e.value >> 3) & 1]
        end_period = self.period_of(segment.end) - 1
        # Standby: None (ABSENT), or [seed period, measurements, consecutive misses]
        standby = None
        active_run = 0
        k = self.period_of(lock) + 1
        while k <= end_period:
            cycle = self.decision_cycle(k)
            inside = [span for span in lost if span[0] <= cycle <= span[1]]
            if inside:
                # Lock is lost here; the pilot that recovers it is the case's to name
                standby = None
                active_run = 0
                if len(inside[0]) > 2 and inside[0][2] != active:
                    self.intervals.append((self.decision_cycle(since), inside[0][0], active))
                    active = inside[0][2]
                    since = self.next_decision(inside[0][1])
                k += 1
                continue
            misses, qualify, _ = switch_config(segment, int(cycle))
            on = settled(protect, int(cycle))
            other = PILOT_B_INPUT if active == PILOT_INPUT else PILOT_INPUT
            # Standby detector
            if not on:
                standby = None
            elif standby is None:
                if not self.missed(other, k):
                    standby = [k, 0, 0]
            else:
                if self.missed(other, k):
                    self.standby_misses.append(cycle)
                    standby[2] += 1
                    if standby[2] >= misses:
                        standby = None
                else:
                    standby[1] += 1
                    standby[2] = 0
            self.standby_state.append((cycle, 0 if standby is None else
                                       2 if standby[1] >= qualify else 1))
            qualified = standby is not None and standby[1] >= qualify
            sure = standby is None or standby[1] >= qualify + QUALIFY_MARGIN or \
                standby[1] + QUALIFY_MARGIN < qualify
            active_run = active_run + 1 if self.missed(active, k) else 0
            switch = None
            if on and settled(auto, int(cycle)) and \
                    active_run >= misses and qualified:
                if not sure:
                    raise CaseError("standby qualification at period %d is too close to call"
                                    % k)
                switch = "automatic"
            first_judged = None
            for low, high in requests:
                # Judged at the first decision after the servo sees the write, which may be
                # any decision from the one after the window opens to the one after it closes
                earliest = self.next_decision(low)
                if earliest <= k <= self.next_decision(high + 2):
                    if not sure:
                        raise CaseError("manual switch at period %d is too close to call" % k)
                    if k == self.next_decision(high + 2):
                        if qualified:
                            switch = switch or "manual"
                            first_judged = earliest
                        else:
                            self.refusals.append((low, high))
            if switch:
                opened = k if first_judged is None else first_judged
                self.intervals.append((self.decision_cycle(since), self.decision_cycle(opened - 1),
                                       active))
                self.switches.append({"period": k, "kind": switch, "to": other,
                                      "lo": int(self.decision_cycle(opened)) - DECISION_SLACK_LO,
                                      "hi": int(cycle) + DECISION_SLACK_HI})
                active = other
                since = k + 1
                standby = None
                active_run = 0
            k += 1
        self.intervals.append((self.decision_cycle(since), segment.end, active))

    def standby_at(self, cycle):
        """Standby state at a cycle, or None if it changes within the read's reach."""
        states = {state for at, state in self.standby_state
                  if cycle - 2 * self.period_cycles <= at <= cycle + 2 * self.period_cycles}
        return states.pop() if len(states) == 1 else None

    def misses_before(self, cycle):
        return sum(1 for at in self.standby_misses if at < cycle)

    def active_at(self, k):
        cycle = self.decision_cycle(k)
        for low, high, pilot in self.intervals:
            if low <= cycle <= high:
                return pilot
        return self.intervals[-1][2]

    def gaps(self):
        """Runs of pilot periods in which the active pilot has no pulse, as (first, last)."""
        runs = []
        for k in range(self.first, self.last + 1):
            if self.missed(self.active_at(k), k):
                if runs and runs[-1][1] == k - 1:
                    runs[-1][1] = k
                else:
                    runs.append([k, k])
        # Leading and trailing periods without any pilot are not gaps
        present_any = self.present[PILOT_INPUT] | self.present[PILOT_B_INPUT]
        used = np.nonzero(present_any)[0]
        if used.size == 0:
            return []
        low, high = int(used[0]) + self.first, int(used[-1]) + self.first
        return [(max(a, low), min(b, high)) for a, b in runs if b >= low and a <= high]


def offset_truth_u(case, delays, segment, times_u, grid_u):
    """D_B in fine units at the given timestamps, wrapped into [-T_p/2, T_p/2): the path offset
    plus pilot B's front end (D_0 and SKEW9) against pilot A's timestamp grid."""
    pilot = case["pilot"]
    origin, period = pilot_grid(pilot)
    skew_a = int(segment.timeline("SKEW%d" % PILOT_INPUT,
                                  lambda w: sign_extend(w, 14)).values[-1])
    skew_b = int(segment.timeline("SKEW%d" % PILOT_B_INPUT,
                                  lambda w: sign_extend(w, 14)).values[-1])
    front = (int(delays[PILOT_B_INPUT][0]) - int(delays[PILOT_INPUT][0])) / TICKS_PER_U + \
        skew_b - skew_a
    ticks = (np.asarray(times_u, dtype=np.float64) - grid_u) * TICKS_PER_U + origin
    path = pilot_b_offset_ticks(pilot, case["pilot_b"], ticks) / TICKS_PER_U
    loop_period = period / TICKS_PER_U
    value = path + front
    return (value + loop_period / 2) % loop_period - loop_period / 2


__all__ = ["Pilots", "offset_truth_u", "FINE"]
