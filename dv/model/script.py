"""Testbench program and the cycles in which each step can take effect."""

import re

from registers import RESET_VALUES, encode

# Cycles one APB access may take, with and without the host's accesses competing for the bus
ACCESS_MIN = 2
ACCESS_MAX = 40
TABLE_ACCESS_MAX = 80
ACCESS_MAX_ALONE = 12
TABLE_ACCESS_MAX_ALONE = 24
# A write takes effect at most this many cycles after its access ends
REG_SLACK = 16
# Cycles of one of the testbench's back-to-back reads of the decoy result
DECOY_READ_ACCESS_MAX = 8

LINEAR_TABLE = [((2 * a + 1) * 2731) >> 8 for a in range(192)]

PLACEHOLDER = re.compile(r"^\$(\w+)$")

LATE_REGISTERS = {"RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "RING_RD", "WB_ADDR_LO",
                  "WB_ADDR_HI", "IRQ_COUNT", "IRQ_TIMEOUT"}


def linear_table():
    return list(LINEAR_TABLE)


class Event:
    """One timed effect of the script on the block."""

    def __init__(self, kind, lo, hi, **fields):
        self.kind = kind
        self.lo = lo
        self.hi = hi
        self.__dict__.update(fields)

    def __repr__(self):
        return "Event(%s, %d..%d, %s)" % (self.kind, self.lo, self.hi, {
            k: v for k, v in self.__dict__.items() if k not in ("kind", "lo", "hi")})


class Script:
    """Compiled program: the lines for the testbench and the timed events for the model."""

    def __init__(self, regmap, steps, tables_for, skew_for, ring=None):
        self.regmap = regmap
        self.skew_for = skew_for
        self.ring = ring or {}
        self.lines = []
        self.events = []
        self.end_cycle = None
        self.current = dict(RESET_VALUES)
        self.lo = 0
        self.hi = 0
        self.host_enabled = False
        self.tables_for = tables_for
        for step in steps:
            self.step(step)
        if self.end_cycle is None:
            raise ValueError("the script has no end step")

    # Timing
    def access(self, table=False):
        if self.host_enabled:
            maximum = TABLE_ACCESS_MAX if table else ACCESS_MAX
        else:
            maximum = TABLE_ACCESS_MAX_ALONE if table else ACCESS_MAX_ALONE
        start = self.lo
        self.lo += ACCESS_MIN
        self.hi += maximum
        return start + 1, self.hi + REG_SLACK

    def step(self, step):
        kind = step[0]
        handler = getattr(self, "step_" + kind, None)
        if handler is None:
            raise ValueError("unknown script step %r" % (step,))
        handler(*step[1:])

    # Register accesses
    def write(self, name, value, expect_error=False):
        name = self.regmap.canonical(name)
        address = self.regmap.lookup(name)
        kind = "wr_err" if expect_error else "wr"
        lo, hi = self.access(name == "TBL_DATA")
        if isinstance(value, str) and PLACEHOLDER.match(value):
            # Known only once the stream is built, so only for registers the record path
            # never reads
            if name not in LATE_REGISTERS:
                raise ValueError("%s cannot take a value computed later" % name)
            self.lines.append([kind, address, value])
            self.events.append(Event("write", lo, hi, name=name, value=0, error=expect_error,
                                     late=True))
            return None
        word = encode(name, value, self.current.get(name, 0))
        self.lines.append("%s %04x %08x" % (kind, address, word))
        if not expect_error:
            self.current[name] = word
        self.events.append(Event("write", lo, hi, name=name, value=word, error=expect_error))
        return word

    def step_wr(self, name, value):
        self.write(name, value)

    def step_wr_err(self, name, value):
        self.write(name, value, expect_error=True)

    def step_burst(self, label, *accesses):
        """Transfers back to back with the bus held, each ["wr", name, value] or ["rd", name].
        The testbench logs how each ended and the model judges it. Writes of registers other
        than the table windows must be served and go into the timelines."""
        parts = ["burst", str(label)]
        for access in accesses:
            name = self.regmap.canonical(access[1])
            address = self.regmap.lookup(name)
            table = name in ("TBL_DATA", "DECOY_TBL_DATA")
            lo, hi = self.access(table)
            if access[0] == "wr":
                word = encode(name, access[2], self.current.get(name, 0))
                parts += ["w", "%04x" % address, "%08x" % word]
                if table:
                    self.events.append(Event("burst_write", lo, hi, name=name, value=word,
                                             label=str(label)))
                else:
                    self.current[name] = word
                    self.events.append(Event("write", lo, hi, name=name, value=word,
                                             error=False))
            elif access[0] == "rd":
                parts += ["r", "%04x" % address, "00000000"]
                self.events.append(Event("burst_read", lo, hi, name=name, label=str(label)))
            else:
                raise ValueError("a burst access is wr or rd, not %r" % (access[0],))
        self.lines.append(" ".join(parts))

    def step_rd(self, name, expect, mask="0xFFFFFFFF"):
        address = self.regmap.lookup(name)
        canonical = self.regmap.canonical(name)
        lo, hi = self.access(canonical == "TBL_DATA")
        if canonical == "TBL_DATA":
            # A read steps the window's address like a write
            self.events.append(Event("table_read", lo, hi))
        elif canonical == "DECOY_TBL_DATA":
            self.events.append(Event("decoy_read", lo, hi, error=False))
        self.lines.append(["rd", address, expect, mask])

    def step_rd_err(self, name):
        """A read that must get PSLVERR."""
        address = self.regmap.lookup(name)
        lo, hi = self.access(self.regmap.canonical(name) == "TBL_DATA")
        if self.regmap.canonical(name) == "DECOY_TBL_DATA":
            self.events.append(Event("decoy_read", lo, hi, error=True))
        self.lines.append("rd_err %04x" % address)

    def step_rd_log(self, name, label=None):
        address = self.regmap.lookup(name)
        self.access()
        label = label or self.regmap.canonical(name).lower()
        self.lines.append("rd_log %04x %s" % (address, label))

    def step_poll(self, name, mask, value, timeout):
        address = self.regmap.lookup(name)
        self.access()
        self.hi += int(timeout)
        self.lines.append("poll %04x %08x %08x %d" % (address, _number(mask), _number(value),
                                                       int(timeout)))

    def step_poll_until(self, name, mask, value, cycle, label):
        """Poll until the field matches, which must happen by the given cycle, then wait for
        that cycle, so the steps after it start from a known cycle again."""
        address = self.regmap.lookup(name)
        self.access()
        cycle = int(cycle)
        self.lo = max(self.lo, cycle)
        self.hi = max(self.hi, cycle + (ACCESS_MAX if self.host_enabled else ACCESS_MAX_ALONE))
        self.lines.append("poll_until %04x %08x %08x %d %s" % (address, _number(mask),
                                                                _number(value), cycle, label))

    def step_watch(self, name, cycles, label):
        """Read one register back to back for some cycles and log every value."""
        address = self.regmap.lookup(name)
        self.lo += int(cycles)
        self.hi += int(cycles) + (ACCESS_MAX if self.host_enabled else ACCESS_MAX_ALONE)
        self.lines.append("watch %04x %d %s" % (address, int(cycles), label))

    def step_mark(self, label):
        self.lines.append("mark %s" % label)

    # Time
    def step_wait(self, cycles):
        self.lo += int(cycles)
        self.hi += int(cycles)
        self.lines.append("wait %d" % int(cycles))

    def step_wait_cycle(self, cycle):
        cycle = int(cycle)
        self.lo = max(self.lo, cycle)
        self.hi = max(self.hi, cycle)
        self.lines.append("wait_cycle %d" % cycle)

    def step_wait_irq(self, timeout):
        self.hi += int(timeout)
        self.lines.append("wait_irq %d" % int(timeout))

    def step_reset(self, cycles):
        cycles = int(cycles)
        self.events.append(Event("reset", self.lo, self.hi, cycles=cycles))
        self.lo += cycles
        self.hi += cycles
        self.current = dict(RESET_VALUES)
        self.lines.append("reset %d" % cycles)

    def step_end(self, cycle):
        cycle = int(cycle)
        if cycle < self.hi:
            raise ValueError("end at %d comes before the script can reach it (%d)" %
                             (cycle, self.hi))
        self.end_cycle = cycle
        self.lines.append("end %d" % cycle)

    # Testbench models
    def step_axi(self, key, value):
        self.lines.append(["axi", key, value])

    def step_host(self, key, value):
        if key == "enable":
            self.host_enabled = self.host_enabled or bool(int(value))
        self.lines.append(["host", key, value])

    def step_decoy(self, key, value):
        """Setting of the testbench's reader of decoy results, kept with its cycles."""
        lo, hi = self.lo, self.hi
        if key == "read":
            # DECOY_STAT, the result registers and the release, back to back except for a
            # transfer of the host between two of them
            self.lo += 22 * ACCESS_MIN
            self.hi += 22 * DECOY_READ_ACCESS_MAX + REG_SLACK
        elif key == "sweep":
            self.hi += 1000 * int(value)
        self.events.append(Event("decoy", lo, self.hi, key=str(key), value=int(value)))
        self.lines.append(["decoy", key, value])

    def step_comment(self, text):
        self.lines.append("# " + text)

    # Helpers
    def step_ring(self, settings=None):
        settings = dict(self.ring, **(settings or {}))
        base = _number(settings["base"])
        size = settings["size"]
        if not (isinstance(size, str) and PLACEHOLDER.match(size)):
            size = _number(size)
        self.step_host("base", base)
        self.step_host("size", size)
        self.step_host("consume_delay", int(settings.get("consume_delay", 0)))
        self.write("RING_BASE_LO", base & 0xFFFFFF00)
        self.write("RING_BASE_HI", (base >> 32) & 0xFF)
        self.write("RING_SIZE", size)
        self.write("RING_RD", 0)
        self.step_host("enable", 1)

    def step_skew_ideal(self, input_id):
        """SKEW that removes this input's own D_0."""
        self.write("SKEW%d" % int(input_id), self.skew_for(int(input_id)) & 0x3FFF)

    def step_load_table(self, input_id, bank, content):
        """Write one whole table through the window, starting at address 0."""
        values = self.tables_for(input_id, content)
        self.write("TBL_ADDR", {"ADDR": 0, "BANK": bank, "INPUT": input_id})
        for value in values:
            self.write("TBL_DATA", int(value))

    def step_rd_table(self, input_id, bank, address, content, count=1):
        """Read entries back through the window; each read steps the address."""
        values = self.tables_for(input_id, content)
        self.write("TBL_ADDR", {"ADDR": address, "BANK": bank, "INPUT": input_id})
        for step in range(int(count)):
            self.step_rd("TBL_DATA", values[(address + step) % 192], 0x1FFF)

    # Output
    def resolve(self, values):
        """Script text with every $name replaced from values."""
        text = []
        for line in self.lines:
            if isinstance(line, str):
                text.append(line)
                continue
            parts = []
            for part in line:
                if isinstance(part, str) and PLACEHOLDER.match(part):
                    key = PLACEHOLDER.match(part).group(1)
                    if key not in values:
                        raise ValueError("no value for $%s" % key)
                    part = values[key]
                parts.append(part)
            if parts[0] == "rd":
                text.append("rd %04x %08x %08x" % (parts[1], _number(parts[2]),
                                                   _number(parts[3])))
            elif parts[0] in ("wr", "wr_err"):
                text.append("%s %04x %08x" % (parts[0], parts[1], _number(parts[2])))
            else:
                text.append(" ".join(str(p) for p in parts))
        return "\n".join(text) + "\n"


def _number(value):
    if isinstance(value, int):
        return value
    return int(str(value), 0)
