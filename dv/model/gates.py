"""Gate generator: the gates on the ports cycle by cycle and the GATES, HELD and LATE counts."""

import bisect

TIME_MASK = (1 << 60) - 1
COUNT_MASK = (1 << 48) - 1
FRACTION_BITS = 22
GATE_LEAD = 8
GATE_LOOK = 4
EPOCH_DELAY = 16
HIT_LATENCY = 6
GAP_FLOOR = 2048
SEEN_DELAY = 8
HOLDOFF_DELAY = 2
HANDLED_PER_CYCLE = 3
REACH = 1024
DATA_INPUTS = 8

REG_CH_EN = 0x018
REG_TB_CTRL = 0x028
REG_SERVO_CTRL = 0x304
REG_STATS_CTRL = 0x600
REG_IRQ_CAUSE = 0x010
REG_GATE_CTRL = 0x800
REG_GATE_HOLDOFF = 0x808
REG_GATE_MIN_GAP = 0x80C
REG_GATE_DELAY0 = 0x820
REG_GATE_WIDTH0 = 0x840

GATE_RESET = {REG_GATE_CTRL: (4 << 4) | (0xFF << 16), REG_CH_EN: 0x1FF}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def count_difference(a, b):
    """a - b for two 48-bit counts, as a signed number."""
    return signed(a - b, 48)


class Log:
    """The testbench's gate log: ports, epochs, strobes, writes, count jumps and resets."""

    def __init__(self, path):
        self.writes = []
        self.publishes = []
        self.restarts = []
        self.hits = []
        self.gates = []
        self.widths = []
        self.counts = []
        self.resets = []
        self.problems = []
        self.last_cycle = 0
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                words = line.split()
                if not words:
                    continue
                try:
                    self.parse(words)
                except (ValueError, IndexError):
                    self.problems.append("gates.txt:%d: cannot parse %r" % (number, line.strip()))

    def parse(self, words):
        kind = words[0]
        cycle = int(words[1])
        self.last_cycle = max(self.last_cycle, cycle)
        if kind == "write":
            self.writes.append((cycle, int(words[2], 16), int(words[3], 16), int(words[4], 16),
                                int(words[5])))
        elif kind == "publish":
            self.publishes.append({"cycle": cycle, "count": int(words[2]),
                                   "epoch": int(words[3], 16), "fraction": int(words[4], 16),
                                   "index": int(words[5]), "period": int(words[6], 16),
                                   "recip": int(words[7], 16), "state": int(words[8])})
        elif kind == "restart":
            self.restarts.append(cycle)
        elif kind == "hit":
            self.hits.append((cycle, int(words[2], 16)))
        elif kind == "gate":
            valid = words[4]
            if len(valid) != 2 or any(c not in "01" for c in valid):
                raise ValueError(valid)
            self.gates.append((cycle, int(words[2]), int(words[3]), int(valid[1]),
                               int(valid[0]), int(words[5]), int(words[6]), int(words[7])))
        elif kind == "width":
            self.widths.append((cycle, int(words[2]), int(words[3])))
        elif kind == "count":
            self.counts.append((cycle, int(words[2])))
        elif kind == "reset":
            self.resets.append(cycle)
        else:
            raise ValueError(kind)


class CountMap:
    """Count in each cycle from the logged jumps; cycles in reset read 0."""

    def __init__(self, log):
        self.pieces = sorted(log.counts)
        self.resets = set(log.resets)

    def __call__(self, cycle):
        base_cycle, base = 0, 0
        for start, value in self.pieces:
            if start > cycle:
                break
            base_cycle, base = start, value
        if cycle in self.resets:
            return 0
        return (base + cycle - base_cycle) & COUNT_MASK


class Settings:
    """Shadowed gate settings of one input as seen in one cycle."""

    def __init__(self, registers, index):
        control = registers[REG_GATE_CTRL]
        self.pitch_log2 = min(8, max(2, (control >> 4) & 0xF))
        self.pitch = 1 << self.pitch_log2
        self.offset = ((control >> 8) & 0xFF) % self.pitch
        self.masked = not (control >> (16 + index)) & 1
        self.gap = max(GAP_FLOOR, registers[REG_GATE_MIN_GAP] & 0xFFFF)
        self.delay = signed(registers[REG_GATE_DELAY0 + 4 * index], 18)
        self.width = registers[REG_GATE_WIDTH0 + 4 * index] & 0xFFFF

    def key(self):
        return (self.pitch_log2, self.offset, self.masked, self.gap, self.delay, self.width)

    def slot(self, j):
        return self.offset + j * self.pitch

    def gates(self):
        return 256 // self.pitch


class Registers:
    """Register values by write setup cycle, and the value seen SEEN_DELAY cycles later."""

    def __init__(self, log):
        self.writes = [(c, a, d) for c, a, d, strobe, error in log.writes
                       if not error and strobe == 0xF and
                       (REG_GATE_CTRL <= a < REG_GATE_WIDTH0 + 4 * DATA_INPUTS)]
        self.resets = sorted(log.resets)

    def value(self, address, cycle):
        """Value written by the last write with its setup phase at or before cycle, since
        the last reset before that cycle."""
        reset = max([r for r in self.resets if r <= cycle], default=-1)
        value = GATE_RESET.get(address, 0)
        for setup, where, data in self.writes:
            if setup > cycle:
                break
            if where == address and setup > reset:
                value = data
        return value

    def seen(self, cycle):
        registers = {}
        for address in [REG_GATE_CTRL, REG_GATE_HOLDOFF, REG_GATE_MIN_GAP] + [
                REG_GATE_DELAY0 + 4 * i for i in range(DATA_INPUTS)] + [
                REG_GATE_WIDTH0 + 4 * i for i in range(DATA_INPUTS)]:
            registers[address] = self.value(address, cycle - SEEN_DELAY)
        return registers


class Input:
    def __init__(self, index):
        self.index = index
        self.k = None
        self.j = 0
        self.fixed = None
        self.committed = None
        self.boundary = None
        self.skipping = False
        self.taken_since_switch = False
        self.waited = False
        self.previous = None
        self.pending = []
        self.holds = []
        self.width = 0


def gate_time(epoch, k, r, slot, period, delay):
    fixed = (epoch["epoch"] << FRACTION_BITS) | epoch["fraction"]
    value = fixed + (256 * (k - r) + slot) * period + (delay << FRACTION_BITS)
    return (value >> FRACTION_BITS) & TIME_MASK


class Model:
    """Cycle-by-cycle model over the logged run. Results: emitted gates, counts per cycle."""

    def __init__(self, log):
        self.log = log
        self.count = CountMap(log)
        self.registers = Registers(log)
        self.emitted = []
        self.dropped = []
        self.notes = []
        self.counts = {"gates": {}, "held": {}, "late": {}, "skipped": {}}
        self.width_changes = []
        self.switches = []
        self.skips = []
        self.first_gates = []
        self.reach_stops = []

    def add(self, kind, cycle, index):
        self.counts[kind].setdefault(cycle, [0] * DATA_INPUTS)[index] += 1

    # Settings seen in a cycle, cached while no write lands
    def settings(self, cycle, index):
        key = self.seen_key(cycle)
        if key != self._seen_key:
            self._seen_key = key
            self._seen = self.registers.seen(cycle)
            self._settings = [Settings(self._seen, i) for i in range(DATA_INPUTS)]
        return self._settings[index]

    def seen_key(self, cycle):
        position = bisect.bisect_right(self._setups, cycle - SEEN_DELAY)
        reset = bisect.bisect_right(self._resets, cycle - SEEN_DELAY)
        return position, reset

    def seen_changes(self):
        """Cycles in which the set seen by each input changes, from the logged writes."""
        changes = {index: [] for index in range(DATA_INPUTS)}
        for setup in sorted({w[0] for w in self.registers.writes}):
            seen = setup + SEEN_DELAY
            before = self.registers.seen(seen - 1)
            after = self.registers.seen(seen)
            for index in range(DATA_INPUTS):
                if Settings(before, index).key() != Settings(after, index).key():
                    changes[index].append(seen)
        return changes

    def run(self):
        log = self.log
        self.changes = self.seen_changes()
        self._seen_key = None
        self._setups = [w[0] for w in self.registers.writes]
        self._resets = sorted(log.resets)
        last = log.last_cycle
        resets = set(log.resets)
        publishes = {p["cycle"]: p for p in log.publishes}
        restarts = set(log.restarts)
        loads = set()
        previous = None
        for start, _ in sorted(log.counts):
            if previous is None or start - 1 not in resets:
                if previous is not None:
                    loads.add(start)
            previous = start
        enable_writes = {}
        for setup, address, data, strobe, error in log.writes:
            if address == REG_GATE_CTRL and not error and strobe == 0xF:
                enable_writes[setup] = data & 1
        ch_en_writes = [(c, d) for c, a, d, s, e in log.writes
                        if a == REG_CH_EN and not e and s == 0xF]
        hits = {}
        last_taken = [-10] * DATA_INPUTS
        reset_list = sorted(log.resets)
        for cycle, mask in log.hits:
            # A CH_EN write applies to strobes from its own setup cycle on
            since = reset_list[bisect.bisect_right(reset_list, cycle) - 1] \
                if reset_list and reset_list[0] <= cycle else -1
            ch_en = 0x1FF
            for setup, value in ch_en_writes:
                if since < setup <= cycle:
                    ch_en = value
            for index in range(DATA_INPUTS):
                if (mask >> index) & 1 and (ch_en >> index) & 1 and \
                        cycle - last_taken[index] >= 2:
                    last_taken[index] = cycle
                    hits.setdefault(cycle + HIT_LATENCY, []).append((index, cycle))

        inputs = [Input(i) for i in range(DATA_INPUTS)]
        enabled = 0
        enable_cycle = None
        start_after = None
        need_restart = False
        run_epochs = []
        started = False
        scanned, ready = None, 0
        first_cycle = min([c for c, _ in log.counts], default=0)
        for cycle in range(first_cycle, last + 1):
            if cycle in resets:
                enabled = 0
                start_after = None
                need_restart = False
                run_epochs = []
                started = False
                inputs = [Input(i) for i in range(DATA_INPUTS)]
                for item in inputs:
                    self.set_width(cycle, item, 0)
                continue
            count = self.count(cycle)

            # Enable and disable
            setup = cycle
            if setup in enable_writes:
                value = enable_writes[setup]
                if value and not enabled:
                    enabled = 1
                    enable_cycle = setup
                    start_after = setup + 3
                    run_epochs = []
                    started = False
                elif not value and enabled:
                    enabled = 0
                    self.stop(inputs, setup + 4, "disable")
                    started = False
                    run_epochs = []
                    for item in inputs:
                        item.k = None

            # Restart and load
            if cycle in loads:
                self.stop(inputs, cycle, "load")
                need_restart = True
                started = False
                run_epochs = []
                for item in inputs:
                    item.k = None
            if cycle in restarts:
                self.stop(inputs, cycle + 1, "restart")
                need_restart = False
                start_after = cycle + 1
                started = False
                run_epochs = []
                for item in inputs:
                    item.k = None
            if cycle in publishes and enabled and not need_restart and \
                    start_after is not None and cycle >= start_after:
                run_epochs.append(publishes[cycle])

            # Hold-off windows from hits reaching the unit
            # GATE_HOLDOFF is not shadowed: a hit takes the register as it is in its arrival
            # cycle, and a write changes the register at the edge that ends its access
            for index, port in hits.get(cycle, []):
                holdoff = self.registers.value(REG_GATE_HOLDOFF, cycle - HOLDOFF_DELAY) & 0xFFFF
                inputs[index].holds.append((cycle, (self.count(port) + holdoff) & COUNT_MASK))

            # Emission
            for item in inputs:
                self.emit(cycle, count, item)

            if not enabled or not run_epochs:
                continue

            # Epochs come in cycle order, so the number in use only grows until the list is
            # replaced. Scanning the whole list every cycle made long runs quadratic.
            if run_epochs is not scanned:
                scanned, ready = run_epochs, 0
            while ready < len(run_epochs) and \
                    run_epochs[ready]["cycle"] + EPOCH_DELAY <= cycle:
                ready += 1
            if not ready:
                continue
            in_use = ready - 1

            # An epoch out of reach stops the gates, sets the cause and counts nothing
            if not self.in_reach(run_epochs[in_use], count):
                self.stop(inputs, cycle + 1, "reach")
                self.reach_stops.append(cycle)
                started = False
                start_after = cycle + 1
                run_epochs = []
                for item in inputs:
                    item.k = None
                continue
            if not started:
                started = True
                for item in inputs:
                    self.start(cycle, count, item, run_epochs, in_use)
            for item in inputs:
                self.handle(cycle, count, item, run_epochs, in_use)
        return self

    def set_width(self, cycle, item, width):
        if width != item.width:
            item.width = width
            self.width_changes.append((cycle, item.index, width))

    def stop(self, inputs, first, reason):
        for item in inputs:
            for gate in item.pending:
                if gate["cycle"] >= first:
                    self.dropped.append(dict(gate, reason=reason))
            item.pending = [g for g in item.pending if g["cycle"] < first]

    def in_reach(self, epoch, count):
        return -REACH <= count_difference(epoch["epoch"] >> 12, count) < REACH

    def emission(self, count, time):
        """Cycle offset of a gate's emission from the current cycle, in cycles."""
        return count_difference(((time >> 12) - GATE_LEAD) & COUNT_MASK, count)

    def candidate(self, cycle, count, item, epochs, in_use, settings=None):
        if item.fixed is None:
            if settings is None:
                settings = self.settings(cycle, item.index)
            r = in_use
            if item.k - r > 2:
                item.waited = True
                return None
        else:
            r, settings, _ = item.fixed
        epoch = epochs[r]
        time = gate_time(epoch, item.k, r, settings.slot(item.j), epoch["period"],
                         settings.delay)
        return {"time": time, "offset": self.emission(count, time), "r": r,
                "settings": settings}

    def advance(self, item, gate, cycle):
        if item.fixed is None:
            item.fixed = (gate["r"], gate["settings"], cycle)
        item.j += 1
        if item.j >= gate["settings"].gates():
            item.k += 1
            item.j = 0
            item.fixed = None
            item.waited = False

    def start(self, cycle, count, item, epochs, in_use):
        """First gate whose emission cycle is at or after this cycle + GATE_LOOK."""
        item.k = in_use - 1
        item.j = 0
        item.fixed = None
        item.waited = False
        item.skipping = False
        item.taken_since_switch = False
        item.previous = None
        item.boundary = cycle
        item.committed = self.settings(cycle, item.index)
        while True:
            gate = self.candidate(cycle, count, item, epochs, in_use)
            if gate is None or gate["offset"] >= GATE_LOOK:
                return
            self.advance(item, gate, cycle)

    def handle(self, cycle, count, item, epochs, in_use):
        for _ in range(HANDLED_PER_CYCLE):
            first = item.fixed is None
            gate = self.candidate(cycle, count, item, epochs, in_use)
            if gate is None or gate["offset"] > GATE_LOOK:
                # Waiting after a gate taken ends the skipping
                if item.taken_since_switch:
                    item.skipping = False
                return
            settings = gate["settings"]
            identity = (item.k, item.j)

            # Every period runs under the set seen when its first gate is handled. A boundary
            # is a switch when the seen set changed after the boundary before, up to this
            # cycle, even if it changed back.
            if first:
                mine = self.changes[item.index]
                switch = bisect.bisect_right(mine, cycle) > bisect.bisect_right(mine,
                                                                               item.boundary)
                item.boundary = cycle
                if switch:
                    item.skipping = True
                    item.taken_since_switch = False
                    self.switches.append({"cycle": cycle, "input": item.index, "k": item.k,
                                          "settings": settings.key(),
                                          "before": item.committed.key()})
                item.committed = settings
                self.first_gates.append({"cycle": cycle, "input": item.index, "k": item.k,
                                         "offset": gate["offset"], "waited": item.waited,
                                         "epoch": epochs[gate["r"]], "k_minus_r": item.k -
                                         gate["r"], "time": gate["time"],
                                         "masked": settings.masked, "switch": switch})
            set_cycle = cycle if first else item.fixed[2]
            self.advance(item, gate, cycle)
            if settings.masked:
                continue
            time = gate["time"]
            if gate["offset"] < GATE_LOOK or (
                    item.previous is not None and
                    signed(time - item.previous, 60) < settings.gap):
                cause = "passed" if gate["offset"] < GATE_LOOK else "gap"
                kind = "skipped" if item.skipping else "late"
                self.add(kind, cycle, item.index)
                record = {"cycle": cycle + gate["offset"], "input": item.index,
                          "identity": identity, "time": time, "reason": kind,
                          "cause": cause, "handled": cycle, "set_cycle": set_cycle}
                if kind == "skipped":
                    self.skips.append(record)
                else:
                    self.dropped.append(record)
                continue
            item.taken_since_switch = True
            item.previous = time
            item.pending.append({"cycle": cycle + GATE_LOOK, "input": item.index,
                                 "identity": identity, "time": time, "width": settings.width,
                                 "code": time & 0xFFF, "delay": settings.delay,
                                 "slot": settings.slot(identity[1]), "pitch": settings.pitch,
                                 "set_cycle": set_cycle, "settings": settings.key()})

    def held(self, item, gate):
        for arrival, bound in item.holds:
            if arrival <= gate["cycle"] and \
                    count_difference(gate["time"] >> 12 & COUNT_MASK, bound) < 0:
                return True
        return False

    def emit(self, cycle, count, item):
        due = [g for g in item.pending if g["cycle"] == cycle]
        if not due:
            return
        item.pending = [g for g in item.pending if g["cycle"] != cycle]
        due.sort(key=lambda g: g["time"])
        shown = []
        for gate in due:
            if self.held(item, gate):
                self.add("held", cycle, item.index)
                self.dropped.append(dict(gate, reason="held"))
            else:
                self.add("gates", cycle, item.index)
                shown.append(gate)
        if not shown:
            return
        for slot, gate in enumerate(shown):
            self.emitted.append(dict(gate, port=slot, count=count))
        self.set_width(cycle, item, shown[-1]["width"])
        item.holds = [h for h in item.holds
                      if count_difference(h[1], count + GATE_LEAD) > 0]

    def interval_counts(self, takes):
        """GATES, HELD and LATE per input for each interval that ends at a take cycle."""
        result = []
        bounds = list(takes)
        first = -1
        for take in bounds:
            row = {}
            for kind, table in self.counts.items():
                totals = [0] * DATA_INPUTS
                for cycle, values in table.items():
                    if first <= cycle < take:
                        totals = [a + b for a, b in zip(totals, values)]
                row[kind] = totals
            result.append(row)
            first = take
        return result
