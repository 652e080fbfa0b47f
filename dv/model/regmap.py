"""Register map of the block.

`REGISTERS` gives each register's offset, access and reset value as the
interface specification states them; `FIELDS` gives named fields as
(register, low bit, width); `IRQ` gives the interrupt bit numbers. When the
register header include/cty_tsu_regs.h exists, `load_header` reads its
`#define NAME VALUE` lines and `check_header` reports where the header and
the specification disagree; the specification's values are still the ones
used to check the design.
"""

import re
from dataclasses import dataclass
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "include" / "cty_tsu_regs.h"


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    writable: int = 0


# access: RO, RW, W1C, WO, RC (read-only, a write clears)
REGISTERS = {
    reg.name: reg
    for reg in [
        Register("ID", 0x000, "RO", 0x43545355),
        Register("VERSION", 0x004, "RO", 0x00010000),
        Register("CTRL", 0x008, "RW", 0, 0x3),
        Register("NODE_ID", 0x00C, "RW", 0, 0xFFFF),
        Register("STATUS", 0x010, "RO", 0),
        Register("IRQ_STATUS", 0x014, "W1C", 0, 0x7FF),
        Register("IRQ_ENABLE", 0x018, "RW", 0, 0x7FF),
        Register("NT_LO", 0x020, "RO", 0),
        Register("NT_HI", 0x024, "RO", 0),
        Register("LOCAL_LO", 0x028, "RO", 0),
        Register("LOCAL_HI", 0x02C, "RO", 0),
        Register("PRESET_LO", 0x030, "RW", 0, 0xFFFFFFFF),
        Register("PRESET_HI", 0x034, "RW", 0, 0xFFFF),
        Register("RATE", 0x038, "RO", 0),
        Register("PHASE_ERR", 0x03C, "RO", 0),
        Register("TX_LATENCY", 0x040, "RW", 0, 0xFFFFFF),
        Register("RX_LATENCY", 0x044, "RW", 0, 0xFFFFFF),
        Register("HOP_COMP", 0x048, "RW", 0, 0xFFFF),
        Register("SYNC_PERIOD", 0x050, "RW", 80_000_000, 0xFFFFFFFF),
        Register("ROOT_TIMEOUT", 0x054, "RW", 400_000_000, 0xFFFFFFFF),
        Register("BACKOFF", 0x058, "RW", 0x03040050, 0x0F0FFFFF),
        Register("HOP_LIMIT", 0x05C, "RW", 8, 0xFF),
        Register("AGE_LIMIT", 0x060, "RW", 0x1DCD6, 0xFFFFF),
        Register("OUTLIER_LIMIT", 0x064, "RW", 512, 0xFFFF),
        Register("SLEW", 0x068, "RW", 0xFFFF000C, 0xFFFF001F),
        Register("PHASE_ALARM", 0x06C, "RW", 80, 0xFFFF),
        Register("TMPL0", 0x070, "RW", 0, 0xFFFFFFFF),
        Register("TMPL1", 0x074, "RW", 0, 0xFFFFFFFF),
        Register("TMPL2", 0x078, "RW", 0, 0xFFFFFFFF),
        Register("TMPL3", 0x07C, "RW", 0, 0xFFFFFFFF),
        Register("TMPL_MASK", 0x080, "RW", 0, 0xFFFF),
        Register("TMPL_CFG", 0x084, "RW", 0, 0xF1F),
        Register("STAMP_LO", 0x090, "RO", 0),
        Register("STAMP_HI", 0x094, "RO", 0),
        Register("STAMP_POP", 0x098, "WO", 0),
        Register("CMP0_LO", 0x0A0, "RW", 0, 0xFFFFFFFF),
        Register("CMP0_HI", 0x0A4, "RW", 0, 0xFFFF),
        Register("CMP0_PERIOD", 0x0A8, "RW", 0, 0xFFFFFFFF),
        Register("CMP1_LO", 0x0AC, "RW", 0, 0xFFFFFFFF),
        Register("CMP1_HI", 0x0B0, "RW", 0, 0xFFFF),
        Register("CMP1_PERIOD", 0x0B4, "RW", 0, 0xFFFFFFFF),
        Register("CMP_CTRL", 0x0B8, "RW", 0, 0x3),
        Register("PULSE_WIDTH", 0x0BC, "RW", 0, 0xFFFF),
        Register("LAST_HOP", 0x0C0, "RO", 0),
        Register("LAST_CORR", 0x0C4, "RO", 0),
        Register("CNT0", 0x0D0, "RC", 0),
        Register("CNT1", 0x0D4, "RC", 0),
        Register("CNT2", 0x0D8, "RC", 0),
        Register("CNT3", 0x0DC, "RC", 0),
    ]
}

BY_OFFSET = {reg.offset: reg for reg in REGISTERS.values()}

# name: (register, low bit, width)
FIELDS = {
    "ENABLE": ("CTRL", 0, 1),
    "ROOT_ELIGIBLE": ("CTRL", 1, 1),
    "RELOCK": ("CTRL", 2, 1),
    "LOCKED": ("STATUS", 0, 1),
    "IN_SYNC": ("STATUS", 1, 1),
    "ROLE": ("STATUS", 2, 2),
    "TABLE_POINTS": ("STATUS", 4, 4),
    "HOP": ("STATUS", 8, 8),
    "ROOT_ID": ("STATUS", 16, 16),
    "BACKOFF_UNIT": ("BACKOFF", 0, 16),
    "BACKOFF_EXP": ("BACKOFF", 16, 4),
    "MAX_RETRIES": ("BACKOFF", 24, 4),
    "SLEW_SHIFT": ("SLEW", 0, 5),
    "SLEW_MAX": ("SLEW", 16, 16),
    "TMPL_LEN": ("TMPL_CFG", 0, 5),
    "SRC_OFFSET": ("TMPL_CFG", 8, 4),
    "STAMP_HI_BITS": ("STAMP_HI", 0, 22),
    "STAMP_TAG": ("STAMP_HI", 24, 4),
    "STAMP_TX": ("STAMP_HI", 28, 1),
    "STAMP_VALID": ("STAMP_HI", 31, 1),
    "ARM0": ("CMP_CTRL", 0, 1),
    "ARM1": ("CMP_CTRL", 1, 1),
    "SYNC_ACCEPT": ("CNT0", 0, 16),
    "FCS_ERROR": ("CNT0", 16, 16),
    "TX_DONE": ("CNT1", 0, 16),
    "CCA_ABORT": ("CNT1", 16, 16),
    "FIT_DROP": ("CNT2", 0, 16),
    "SYNC_DROP": ("CNT2", 16, 16),
    "RADIO_ERROR": ("CNT3", 0, 16),
}

COUNTERS = {name: FIELDS[name] for name in (
    "SYNC_ACCEPT", "FCS_ERROR", "TX_DONE", "CCA_ABORT", "FIT_DROP", "SYNC_DROP", "RADIO_ERROR")}

IRQ = {
    "LOCK": 0,
    "PHASE_ALARM": 1,
    "TIME_STEP": 2,
    "CMP0": 3,
    "CMP1": 4,
    "ROOT_CHANGE": 5,
    "TX_FAIL": 6,
    "STAMP_READY": 7,
    "STAMP_OVERFLOW": 8,
    "FIT_DROP": 9,
    "SYNC_ACCEPT": 10,
}

ROLE_UNSYNCED, ROLE_FOLLOWER, ROLE_ROOT = 0, 1, 2


def field(value, name):
    """Extract a named field from its register value."""
    _, low, width = FIELDS[name]
    return (value >> low) & ((1 << width) - 1)


def place(name, value):
    """Value of a named field shifted into its register position."""
    _, low, width = FIELDS[name]
    return (value & ((1 << width) - 1)) << low


def irq_mask(*names):
    mask = 0
    for name in names:
        mask |= 1 << IRQ[name]
    return mask


def load_header(path=HEADER):
    """Return {NAME: value} of the integer #defines in the register header, or {} if absent."""
    if not Path(path).exists():
        return {}
    defines = {}
    pattern = re.compile(r"^\s*#\s*define\s+(\w+)\s+\(?\s*([0-9A-Fa-fxX]+)[uUlL]*\s*\)?")
    for line in Path(path).read_text().splitlines():
        match = pattern.match(line)
        if match:
            try:
                defines[match.group(1)] = int(match.group(2), 0)
            except ValueError:
                continue
    return defines


def header_offsets(defines):
    """Map register names of the specification to the header's offsets where a define names one."""
    found = {}
    for name in REGISTERS:
        for prefix in ("CTY_TSU_", "CTY_", ""):
            key = prefix + name + "_OFFSET"
            if key in defines:
                found.setdefault(name, defines[key])
    return found


def check_header(path=HEADER):
    """List of disagreements between the header's offsets and IRQ bits and the specification."""
    defines = load_header(path)
    problems = []
    for name, offset in header_offsets(defines).items():
        if offset != REGISTERS[name].offset:
            problems.append(f"{name}: header 0x{offset:03X}, specification 0x{REGISTERS[name].offset:03X}")
    for name, offset in header_offsets(defines).items():
        reset = defines.get(f"CTY_TSU_{name}_RESET")
        if reset is not None and reset != REGISTERS[name].reset:
            problems.append(f"{name}: header reset {reset:#x}, specification {REGISTERS[name].reset:#x}")
    for name, bit in IRQ.items():
        value = defines.get("CTY_TSU_IRQ_" + name)
        if value is None:
            problems.append(f"IRQ {name}: not in the header")
        elif value != 1 << bit:
            problems.append(f"IRQ {name}: header {value:#x}, specification bit {bit}")
    missing = sorted(set(REGISTERS) - set(header_offsets(defines)))
    if defines and missing:
        problems.append("not in the header: " + ", ".join(missing))
    if not defines:
        problems.append(f"{path} not found")
    return problems
