"""Delay lines, detector and pilot sources, and the hits the testbench drives."""

import numpy as np

NUM_INPUTS = 10
NUM_DATA_INPUTS = 8
PILOT_INPUT = 8
PILOT_B_INPUT = 9
PILOT_INPUTS = (PILOT_INPUT, PILOT_B_INPUT)
TAPS = 192

# One tick is 1/65536 of a fine unit, so a clock period is 2^28 ticks
TICKS_PER_CYCLE = 1 << 28
TICKS_PER_U = 1 << 16
CLOCK_HZ = 384e6
PERIOD_PS = 1e12 / CLOCK_HZ
TICKS_PER_PS = TICKS_PER_CYCLE / PERIOD_PS
SLOT_PS = 400.0
SLOTS_PER_PILOT = 256


def make_taps(rng, spread, span_min, span_max, pilot_b_rng):
    """Cumulative tap delays D_k in ticks, one row per input. Pilot B's line comes from a
    generator of its own, so the other inputs' lines and hits stay as they were."""
    delays = np.zeros((NUM_INPUTS, TAPS), dtype=np.int64)
    for index in range(NUM_INPUTS):
        source = pilot_b_rng if index == PILOT_B_INPUT else rng
        widths = 1.0 + source.uniform(-spread, spread, TAPS)
        span = source.uniform(span_min, span_max) * TICKS_PER_CYCLE
        ends = np.round(np.cumsum(widths) / widths.sum() * span).astype(np.int64)
        # Rounding never merges two taps, because a tap is some 10^6 ticks wide
        assert np.all(np.diff(ends) > 0)
        delays[index] = ends
    return delays


def case_taps(rng, case):
    """The case's delay lines, from its seed's first numbers and pilot B's own generator."""
    taps_cfg = case.get("taps", {})
    pilot_b_rng = np.random.default_rng([int(case["seed"]), PILOT_B_INPUT, 0])
    return make_taps(rng, taps_cfg.get("spread", 0.4), taps_cfg.get("span_min", 1.1),
                     taps_cfg.get("span_max", 1.4), pilot_b_rng)


def apply_dead_time(times, dead_ticks):
    """Non-paralyzable dead time on a sorted list of times."""
    kept = []
    last = None
    for value in times.tolist():
        if last is None or value - last >= dead_ticks:
            kept.append(value)
            last = value
    return np.array(kept, dtype=np.int64)


def detector_times(rng, source, t_start, t_stop):
    """Detections of one SNSPD input: Poisson light and dark counts behind a dead time,
    plus afterpulses at an exponential delay beyond the dead time."""
    dead_ticks = int(round(source.get("dead_ns", 20.0) * 1000 * TICKS_PER_PS))
    rate = source.get("rate_mcps", 1.0) * 1e6
    dark = source.get("dark_cps", 0.0)
    if rate * dead_ticks / TICKS_PER_PS * 1e-12 >= 1.0:
        raise ValueError("detection rate not reachable behind this dead time")
    # Incident rate giving the requested detection rate behind the dead time
    dead_s = dead_ticks / TICKS_PER_PS * 1e-12
    incident = rate / (1.0 - rate * dead_s) + dark
    if incident <= 0 or t_stop <= t_start:
        return np.zeros(0, dtype=np.int64)
    mean_gap = TICKS_PER_PS * 1e12 / incident
    span = t_stop - t_start
    expected = span / (mean_gap + dead_ticks)
    count = int(expected * 1.2 + 10 * np.sqrt(expected) + 20)
    gaps = dead_ticks + rng.exponential(mean_gap, count)
    times = t_start + rng.exponential(mean_gap) + np.cumsum(gaps) - gaps[0]
    while times[-1] < t_stop:
        more = dead_ticks + rng.exponential(mean_gap, count)
        times = np.concatenate([times, times[-1] + np.cumsum(more)])
    times = np.round(times[times < t_stop]).astype(np.int64)

    fraction = source.get("afterpulse_fraction", 0.0)
    if fraction > 0 and times.size:
        chosen = times[rng.random(times.size) < fraction]
        mean_ap = source.get("afterpulse_mean_ns", 50.0) * 1000 * TICKS_PER_PS
        delays = dead_ticks + 1 + rng.exponential(mean_ap, chosen.size)
        after = np.round(chosen + delays).astype(np.int64)
        times = np.sort(np.concatenate([times, after[after < t_stop]]))
        times = apply_dead_time(times, dead_ticks)
    return times


def pilot_times(rng, pilot):
    """Pilot pulses, one per 256 slots, with offset, path steps, jitter and dropouts."""
    start = pilot["start_cycle"] * TICKS_PER_CYCLE + pilot.get("phase_ps", 0.0) * TICKS_PER_PS
    stop = pilot["stop_cycle"] * TICKS_PER_CYCLE
    period = SLOTS_PER_PILOT * SLOT_PS * (1 + pilot.get("offset_ppm", 0.0) * 1e-6) * TICKS_PER_PS
    count = int((stop - start) / period) + 1
    nominal = start + np.arange(count) * period
    times = nominal + pilot_path_ticks(pilot, nominal)
    jitter = pilot.get("jitter_ps", 0.0)
    if jitter > 0:
        times = times + rng.normal(0.0, jitter * TICKS_PER_PS, count)
    keep = nominal < stop
    for first, last in pilot.get("dropouts", []):
        keep &= ~((nominal >= first * TICKS_PER_CYCLE) & (nominal < last * TICKS_PER_CYCLE))
    missing = pilot.get("missing_fraction", 0.0)
    if missing > 0:
        lost = rng.random(count) < missing
        for first, last in pilot.get("none_missing", []):
            lost &= (nominal < first * TICKS_PER_CYCLE) | (nominal >= last * TICKS_PER_CYCLE)
        keep &= ~lost
    return np.round(times[keep]).astype(np.int64)


def pilot_path_ticks(pilot, times):
    """Delay that steps of pilot A's path add to its edges at the given times; the
    transmitter's grid and the light stay where they were."""
    value = np.zeros(np.shape(times), dtype=np.float64)
    for cycle, step_ns in pilot.get("path_steps", []):
        value = value + np.where(np.asarray(times) >= cycle * TICKS_PER_CYCLE,
                                 step_ns * 1000 * TICKS_PER_PS, 0.0)
    return value


def pilot_b_offset_ticks(pilot, pilot_b, times):
    """Path offset of pilot B over pilot A at the given times: a fixed part, a drift that
    runs linearly from the start to the stop of pilot B, and steps at given cycles."""
    offset = pilot_b.get("offset_ns", 0.0) * 1000 * TICKS_PER_PS
    drift = pilot_b.get("drift_ns", 0.0) * 1000 * TICKS_PER_PS
    first = pilot_b.get("start_cycle", pilot["start_cycle"]) * TICKS_PER_CYCLE
    last = pilot_b.get("stop_cycle", pilot["stop_cycle"]) * TICKS_PER_CYCLE
    times = np.asarray(times, dtype=np.float64)
    share = np.clip((times - first) / max(last - first, 1), 0, 1)
    value = offset + drift * share
    for cycle, step_ns in pilot_b.get("offset_steps", []):
        value = value + np.where(times >= cycle * TICKS_PER_CYCLE,
                                 step_ns * 1000 * TICKS_PER_PS, 0.0)
    return value


def pilot_b_times(rng, pilot, pilot_b):
    """Pulses of pilot B: the transmitter's pilot grid (pilot A's) moved by the path offset,
    with jitter, missing pulses and dropouts of its own."""
    origin, period = pilot_grid(pilot)
    start = pilot_b.get("start_cycle", pilot["start_cycle"]) * TICKS_PER_CYCLE
    stop = pilot_b.get("stop_cycle", pilot["stop_cycle"]) * TICKS_PER_CYCLE
    first = int(np.floor((start - origin) / period)) - 1
    count = int((stop - start) / period) + 3
    nominal = origin + (first + np.arange(count)) * period
    nominal = nominal + pilot_b_offset_ticks(pilot, pilot_b, nominal)
    keep = (nominal >= start) & (nominal < stop)
    times = nominal
    jitter = pilot_b.get("jitter_ps", 0.0)
    if jitter > 0:
        times = nominal + rng.normal(0.0, jitter * TICKS_PER_PS, count)
    for low, high in pilot_b.get("dropouts", []):
        keep &= ~((nominal >= low * TICKS_PER_CYCLE) & (nominal < high * TICKS_PER_CYCLE))
    missing = pilot_b.get("missing_fraction", 0.0)
    if missing > 0:
        keep &= rng.random(count) >= missing
    return np.round(times[keep]).astype(np.int64)


def pilot_grid(pilot):
    """Undisturbed pilot edges: the time of slot 0 of pilot period 0 and the pilot period,
    both in ticks, so pilot period k starts at origin + k x period."""
    origin = pilot["start_cycle"] * TICKS_PER_CYCLE + pilot.get("phase_ps", 0.0) * TICKS_PER_PS
    period = SLOTS_PER_PILOT * SLOT_PS * (1 + pilot.get("offset_ppm", 0.0) * 1e-6) * TICKS_PER_PS
    return origin, period


def slotted(rng, times, source, pilot):
    """Photons sent in the transmitter's slots: each detection moves to the nearest slot of the
    pilot's grid, at the given phase, with the detector's jitter, behind the dead time again."""
    origin, period = pilot_grid(pilot)
    slot = period / SLOTS_PER_PILOT
    offset = origin + source["slot_phase"] * slot
    moved = offset + np.round((times - offset) / slot) * slot
    jitter = source.get("jitter_ps", 0.0)
    if jitter > 0:
        moved = moved + rng.normal(0.0, jitter * TICKS_PER_PS, moved.size)
    moved = np.sort(np.round(moved).astype(np.int64))
    dead_ticks = int(round(source.get("dead_ns", 20.0) * 1000 * TICKS_PER_PS))
    return apply_dead_time(moved, dead_ticks)


def port_cycles(times, first_tap):
    """First edge T = cycle x P with T - t > D_0, and the elapsed time at that edge."""
    cycles = ((times + first_tap) >> 28) + 1
    elapsed = cycles * TICKS_PER_CYCLE - times
    return cycles, elapsed


def two_cycle_floor(cycles):
    """Keep mask for one input: a hit within two cycles of the last kept one cannot be
    resolved by the latches, so the stimulus never offers it."""
    keep = np.ones(cycles.size, dtype=bool)
    last = None
    for index, cycle in enumerate(cycles.tolist()):
        if last is not None and cycle - last < 2:
            keep[index] = False
        else:
            last = cycle
    return keep


def bubbles(rng, codes, probability):
    """Up to two flipped snapshot bits next to the transition, -1 for none."""
    flip_a = np.full(codes.size, -1, dtype=np.int64)
    flip_b = np.full(codes.size, -1, dtype=np.int64)
    if probability <= 0:
        return flip_a, flip_b
    first = rng.random(codes.size) < probability
    second = first & (rng.random(codes.size) < probability)
    side_a = rng.integers(0, 2, codes.size)
    side_b = rng.integers(0, 2, codes.size)
    # A clear bit just above the edge or a set bit just below it
    candidate_a = np.where(side_a == 1, codes, codes - 1)
    candidate_b = np.where(side_b == 1, codes + 1, codes - 2)
    valid_a = first & (candidate_a >= 1) & (candidate_a <= TAPS - 2)
    valid_b = second & valid_a & (candidate_b >= 1) & (candidate_b <= TAPS - 2)
    flip_a[valid_a] = candidate_a[valid_a]
    flip_b[valid_b] = candidate_b[valid_b]
    return flip_a, flip_b


def code_of(delays, elapsed, flip_a, flip_b):
    """Ones count of the snapshot after the bubble flips."""
    codes = np.searchsorted(delays, elapsed, side="left").astype(np.int64)
    result = codes.copy()
    for flips in (flip_a, flip_b):
        hit = flips >= 0
        result[hit] += np.where(flips[hit] < codes[hit], -1, 1)
    return result


def placed_elapsed(rng, delays, how):
    """Elapsed time of a placed hit: a given code, the window's ends, or anywhere."""
    first = int(delays[0])
    if "code" in how:
        code = int(how["code"])
        low = int(delays[code - 1]) if code > 0 else 0
        high = min(int(delays[code]), first + TICKS_PER_CYCLE)
        low = max(low, first)
        if high <= low:
            raise ValueError("code %d cannot be placed on this line" % code)
        return (low + high + 1) // 2
    if how.get("elapsed") == "max":
        return first + TICKS_PER_CYCLE
    if how.get("elapsed") == "min":
        return first + 1
    return first + int(rng.integers(1, TICKS_PER_CYCLE + 1))


class Hits:
    """All hits of a case as parallel arrays, sorted by cycle then input."""

    def __init__(self, cycle, input_id, elapsed, flip_a, flip_b):
        order = np.lexsort((input_id, cycle))
        self.cycle = cycle[order]
        self.input_id = input_id[order]
        self.elapsed = elapsed[order]
        self.flip_a = flip_a[order]
        self.flip_b = flip_b[order]

    def __len__(self):
        return self.cycle.size

    def select(self, keep):
        return Hits(self.cycle[keep], self.input_id[keep], self.elapsed[keep], self.flip_a[keep],
                    self.flip_b[keep])


def generate_hits(rng, case, delays, removal):
    """Hits of every source, minus those inside the removal windows of each input."""
    taps_cfg = case.get("taps", {})
    bubble_probability = taps_cfg.get("bubble_prob", 0.0)
    parts = []
    pilot = case.get("pilot")
    for source in case.get("sources", []):
        for index in source["inputs"]:
            times = detector_times(rng, source, source["start_cycle"] * TICKS_PER_CYCLE,
                                   source["stop_cycle"] * TICKS_PER_CYCLE)
            if "slot_phase" in source:
                times = slotted(rng, times, source, pilot)
            parts.append((index, times))
    if pilot and pilot.get("enable", True):
        parts.append((PILOT_INPUT, pilot_times(rng, pilot)))
    if pilot and "pilot_b" in case:
        pilot_b_rng = np.random.default_rng([int(case["seed"]), PILOT_B_INPUT, 1])
        parts.append((PILOT_B_INPUT, pilot_b_times(pilot_b_rng, pilot, case["pilot_b"])))
    placed = {}
    for entry in case.get("extra_hits", []):
        cycle, index = int(entry[0]), int(entry[1])
        elapsed = placed_elapsed(rng, delays[index], entry[2] if len(entry) > 2 else {})
        time = cycle * TICKS_PER_CYCLE - elapsed
        parts.append((index, np.array([time], dtype=np.int64)))
        placed.setdefault(index, set()).add(time)

    by_input = {}
    for index, times in parts:
        by_input.setdefault(index, []).append(times)

    columns = []
    for index, chunks in sorted(by_input.items()):
        times = np.sort(np.concatenate(chunks))
        cycles, elapsed = port_cycles(times, int(delays[index][0]))
        chosen = np.isin(times, np.array(sorted(placed.get(index, ())), dtype=np.int64))
        keep = np.ones(cycles.size, dtype=bool)
        for first, last in removal.get(index, []):
            keep &= ~((cycles >= first) & (cycles <= last)) | chosen
        # Placed hits win over source hits too close to them
        for cycle in cycles[chosen].tolist():
            keep &= chosen | (np.abs(cycles - cycle) >= 2)
        cycles, elapsed = cycles[keep], elapsed[keep]
        floor = two_cycle_floor(cycles)
        cycles, elapsed = cycles[floor], elapsed[floor]
        ideal = np.searchsorted(delays[index], elapsed, side="left").astype(np.int64)
        flip_a, flip_b = bubbles(rng, ideal, bubble_probability)
        # Placed hits keep their exact code
        exact = np.isin(cycles * TICKS_PER_CYCLE - elapsed,
                        np.array(sorted(placed.get(index, ())), dtype=np.int64))
        flip_a[exact] = -1
        flip_b[exact] = -1
        columns.append((cycles, np.full(cycles.size, index, dtype=np.int64), elapsed, flip_a,
                        flip_b))
    if not columns:
        empty = np.zeros(0, dtype=np.int64)
        return Hits(empty, empty, empty, empty, empty)
    return Hits(*[np.concatenate([column[k] for column in columns]) for k in range(5)])


def write_taps(path, delays):
    with open(path, "w") as handle:
        for index in range(NUM_INPUTS):
            handle.write("taps %d %s\n" % (index, " ".join(str(int(v)) for v in delays[index])))


def write_hits(path, hits):
    with open(path, "w") as handle:
        lines = ["hit %d %d %d %d %d\n" % row for row in zip(
            hits.cycle.tolist(), hits.input_id.tolist(), hits.elapsed.tolist(),
            hits.flip_a.tolist(), hits.flip_b.tolist())]
        handle.writelines(lines)
