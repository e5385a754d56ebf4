"""Register map, field layout and reset values, as the specification gives them."""

import os
import re

import sifting

PKG_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg",
                        "abq_pkg.sv")

# Field layout: register -> field -> (lsb, width)
FIELDS = {
    "RUN": {"RUN": (0, 1)},
    "IRQ_CAUSE": {"CAUSE": (0, 20)},
    "IRQ_MASK": {"MASK": (0, 20)},
    "CH_EN": {"CH_EN": (0, 10)},
    "DEAD_TIME": {"CYCLES": (0, 8)},
    "PRELOAD_LO": {"VALUE": (0, 32)},
    "PRELOAD_HI": {"VALUE": (0, 16)},
    "TB_CTRL": {"LOAD": (0, 1)},
    "CNT_CTRL": {"CLEAR": (0, 1)},
    "CAL_CTRL": {"START": (0, 1), "SWAP": (1, 1), "AUTO_SWAP": (2, 1), "BG_EN": (3, 1),
                 "CH_MASK": (4, 9), "HITS_LOG2": (16, 5)},
    "TBL_ADDR": {"ADDR": (0, 8), "BANK": (8, 1), "INPUT": (12, 4)},
    "TBL_DATA": {"VALUE": (0, 13)},
    "PILOT_CFG": {"PERIOD_SLOTS": (0, 10), "SPAN_PPM": (16, 8), "DWELL_US": (24, 8)},
    "ACQ_CTRL": {"START": (0, 1), "ABORT": (1, 1)},
    "ACQ_TEST": {"RATIO": (0, 8), "MIN_PEAK": (16, 16)},
    "SERVO_CFG": {"BW_HZ": (0, 16), "HOLDOVER_PILOTS": (16, 16)},
    "SERVO_CTRL": {"CLOSED_LOOP": (0, 1), "RESTART": (1, 1), "DCO_SHIFT": (8, 5)},
    "SLOT_PERIOD": {"VALUE": (0, 32)},
    "LOCK_CFG": {"LOCK_N": (0, 8), "SETTLE_LIMIT": (8, 8), "LOCK_WIN": (16, 16)},
    "PHOTON_CFG": {"PHOTON_COUNT": (0, 16), "PHOTON_SHIFT": (16, 8)},
    "PILOT_SEL": {"SELECT": (0, 1), "PROTECT": (1, 1), "AUTO": (2, 1), "SWITCH": (3, 1)},
    "PILOT_SWITCH_CFG": {"SWITCH_MISSES": (0, 8), "QUALIFY_N": (8, 16), "AVG_LOG2": (24, 4)},
    "PILOT_STAT": {"ACTIVE": (0, 1), "STANDBY": (1, 2), "SWITCH_REFUSED": (4, 1)},
    "FRAME_CFG": {"LEN_PILOTS_M1": (0, 8), "MARKER_LEN": (8, 11), "FRAMES": (24, 8)},
    "GATE_CFG": {"GATE_START": (0, 12), "GATE_END": (16, 12)},
    "AP_WINDOW": {"CYCLES": (0, 16)},
    "OFFSET_ARM": {"OFFSET": (0, 16)},
    "FS_CTRL": {"ENABLE": (0, 1), "ALL_OFFSETS": (1, 1), "ACCUMULATE": (8, 8)},
    "FS_TEST": {"MIN_PEAK": (0, 16), "RATIO": (16, 8)},
    "FS_TRACK": {"WINDOW": (0, 8), "BAD": (8, 8)},
    "RING_BASE_LO": {"VALUE": (0, 32)},
    "RING_BASE_HI": {"VALUE": (0, 8)},
    "RING_SIZE": {"VALUE": (0, 32)},
    "RING_RD": {"VALUE": (0, 32)},
    "WB_ADDR_LO": {"VALUE": (0, 32)},
    "WB_ADDR_HI": {"VALUE": (0, 8)},
    "DMA_CTRL": {"WB_EN": (0, 1)},
    "IRQ_COUNT": {"WORDS": (0, 16)},
    "IRQ_TIMEOUT": {"CYCLES": (0, 24)},
    "DMA_ERR": {"ERROR": (0, 1), "RESP": (1, 2)},
    "DMA_STAT": {"IDLE": (0, 1), "ERROR": (1, 1), "BURSTS_OUTSTANDING": (4, 5)},
    "STATUS": {"TABLES_READY": (0, 1), "DMA_IDLE": (1, 1), "DMA_ERROR": (2, 1),
               "PILOT_LOCK": (3, 1), "FRAME_LOCK": (4, 1), "CAL_BUSY": (5, 1),
               "ACQ_BUSY": (6, 1), "OFFSET_PENDING": (7, 1), "BURSTS_OUTSTANDING": (8, 5)},
    "CAL_STAT": {"DONE": (0, 1), "BUSY": (1, 1), "TABLES_READY": (2, 1),
                 "ACTIVE_BANK": (16, 10)},
    "LOCK_STAT": {"PILOT_LOCK": (0, 1), "STATE": (1, 3)},
    "SIFT_STAT": {"ACTIVE": (0, 1), "BUSY": (1, 1)},
    "DECOY_CTRL": {"ENABLE": (0, 1), "QUALIFY": (1, 1)},
    "DECOY_CFG": {"FRAMES": (0, 16)},
    "DECOY_STAT": {"HELD": (0, 1), "OPEN": (1, 1), "COUNTING": (2, 1)},
    "DECOY_RELEASE": {"RELEASE": (0, 1)},
    "DECOY_TBL_ADDR": {"ADDR": (0, 12)},
}
FIELDS.update(sifting.FIELDS)

# Self-clearing command bits, which a read-modify-write must not repeat
COMMAND_BITS = {
    "TB_CTRL": 0x1,
    "CNT_CTRL": 0x1,
    "CAL_CTRL": 0x3,
    "ACQ_CTRL": 0x3,
    "SERVO_CTRL": 0x2,
    "DMA_ERR": 0x1,
    "IRQ_CAUSE": 0xFFFFF,
    "PILOT_SEL": 0x8,
    "PILOT_STAT": 0x10,
    "DECOY_RELEASE": 0x1,
}

RESET_VALUES = {
    "RUN": 0,
    "IRQ_MASK": 0,
    "CH_EN": 0x1FF,
    "DEAD_TIME": 8,
    "PRELOAD_LO": 0,
    "PRELOAD_HI": 0,
    "CAL_CTRL": (0x1FF << 4) | (20 << 16),
    "TBL_ADDR": 0,
    "PILOT_CFG": 256 | (25 << 16) | (100 << 24),
    "ACQ_TEST": 0x30 | (16 << 16),
    "SERVO_CFG": 1000 | (4096 << 16),
    "SERVO_CTRL": 8 << 8,
    "SLOT_PERIOD": 0x9D495183,
    "LOCK_CFG": 64 | (12 << 8) | (236 << 16),
    "PHOTON_CFG": 1024 | (10 << 16),
    "PILOT_SEL": 0x4,
    "PILOT_SWITCH_CFG": 4 | (256 << 8) | (8 << 24),
    "FRAME_CFG": 0xFF | (1024 << 8) | (64 << 24),
    "GATE_CFG": 0,
    "AP_WINDOW": 0,
    "OFFSET_ARM": 0,
    "FS_CTRL": 8 << 8,
    "FS_TEST": 8 | (0x20 << 16),
    "FS_TRACK": 32 | (9 << 8),
    "RING_BASE_LO": 0,
    "RING_BASE_HI": 0,
    "RING_SIZE": 0,
    "RING_RD": 0,
    "WB_ADDR_LO": 0,
    "WB_ADDR_HI": 0,
    "DMA_CTRL": 0,
    "IRQ_COUNT": 64,
    "IRQ_TIMEOUT": 3840,
    "DECOY_CTRL": 0x2,
    "DECOY_CFG": 1,
    "DECOY_TBL_ADDR": 0,
}
RESET_VALUES.update(sifting.RESET_VALUES)
for _i in range(10):
    RESET_VALUES["SKEW%d" % _i] = 0
for _i, _word in enumerate((0xF4F4F4F4, 0x2004F4F4, 0xF4042040, 0xF4F4F4F4)):
    RESET_VALUES["TEMPLATE%d" % _i] = _word

# Registers repeated per input or per word, as (base register, count)
INDEXED = {
    "SKEW": ("SKEW0", 10),
    "OVF_COUNT": ("OVF_COUNT0", 10),
    "DT_DROP": ("DT_DROP0", 10),
    "SPAN_TAPS": ("SPAN_TAPS0", 10),
    "STATS_PILOT": ("STATS_PILOT0", 2),
    "TEMPLATE": ("TEMPLATE0", 4),
    "MARKER": ("MARKER0", 32),
    "SIFT_COUNT": ("SIFT_COUNT0", sifting.NUM_COUNTS),
    "DECOY_COUNT": ("DECOY_COUNT0", 17),
    "STATS_COUNT": ("STATS_COUNT0", 8),
    "STATS_GATED": ("STATS_GATED0", 8),
}


class RegisterMap:
    """Addresses and cause bits read from the shared package."""

    def __init__(self, pkg_path=PKG_PATH):
        with open(pkg_path) as handle:
            text = handle.read()
        self.address = {}
        for name, value in re.findall(
                r"localparam\s+logic\s*\[APB_ADDR_W-1:0\]\s+REG_(\w+)\s*=\s*16'h([0-9A-Fa-f_]+)",
                text):
            self.address[name] = int(value.replace("_", ""), 16)
        self.irq = {}
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+IRQ_(\w+)\s*=\s*(\d+)",
                                      text):
            if name != "W":
                self.irq[name] = int(value)
        if "RUN" not in self.address or "RING" not in self.irq:
            raise RuntimeError("register map not found in the package")
        for prefix, (base, count) in INDEXED.items():
            for index in range(1, count):
                self.address["%s%d" % (prefix, index)] = self.address[base] + 4 * index
        self.name_of = {address: name for name, address in self.address.items()}

    def lookup(self, name):
        """Address of a register given by name or as a number."""
        if isinstance(name, int):
            return name
        if name.upper() in self.address:
            return self.address[name.upper()]
        return int(name, 0)

    def canonical(self, name):
        return self.name_of.get(self.lookup(name), "0x%04X" % self.lookup(name))


def field_base(name):
    """Field table of a register, indexed registers sharing their base's."""
    if name in FIELDS:
        return FIELDS[name]
    stripped = name.rstrip("0123456789")
    if stripped == "SKEW":
        return {"SKEW": (0, 14)}
    return {}


def encode(name, value, current):
    """Register value from an int, a numeric string or a dict of fields merged into current."""
    if isinstance(value, int):
        return value & 0xFFFFFFFF
    if isinstance(value, str):
        return int(value, 0) & 0xFFFFFFFF
    fields = field_base(name)
    word = current & ~COMMAND_BITS.get(name, 0) & 0xFFFFFFFF
    for field, field_value in value.items():
        if field not in fields:
            raise ValueError("register %s has no field %s" % (name, field))
        lsb, width = fields[field]
        mask = ((1 << width) - 1) << lsb
        word = (word & ~mask) | ((int(field_value) << lsb) & mask)
    return word & 0xFFFFFFFF


def field(name, word, field_name):
    lsb, width = field_base(name)[field_name]
    return (word >> lsb) & ((1 << width) - 1)
