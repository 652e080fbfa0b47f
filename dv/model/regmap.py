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

TIMER_UNIT_TICKS = 256
TIMER_MAX_UNITS = (1 << 24) - 1

# Word index decode: PADDR[7:2] selects the word, PADDR[11:8] must be zero
WORD_SPACE = 0x100
ADDRESS_SPACE = 0x1000


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    writable: int = 0
    write_only: int = 0


# access: RO, RW, W1C, WO; write_only bits of an RW register read zero
REGISTERS = {
    reg.name: reg
    for reg in [
        Register("ID", 0x000, "RO", 0x43540200),
        Register("CTRL", 0x004, "RW", 0, 0xFFFF0003, 0x4),
        Register("STATUS", 0x008, "RO", 0),
        Register("IRQ_STATUS", 0x00C, "W1C", 0, 0xFFFF),
        Register("IRQ_ENABLE", 0x010, "RW", 0, 0xFFFF),
        Register("NT_LO", 0x014, "RO", 0),
        Register("NT_HI", 0x018, "RO", 0),
        Register("LOCAL_LO", 0x01C, "RO", 0),
        Register("LOCAL_HI", 0x020, "RO", 0),
        Register("PRESET_LO", 0x024, "RW", 0, 0xFFFFFFFF),
        Register("PRESET_HI", 0x028, "WO", 0, 0, 0xFFFF),
        Register("RATE", 0x02C, "RO", 0),
        Register("PHASE_ERR", 0x030, "RO", 0),
        Register("TX_LATENCY", 0x034, "RW", 0, 0xFFFFFF),
        Register("RX_LATENCY", 0x038, "RW", 0, 0xFFFFFF),
        Register("HOP_COMP", 0x03C, "RW", 0, 0xFFFF),
        Register("SYNC_PERIOD", 0x040, "RW", 312_500, 0xFFFFFF),
        Register("ROOT_TIMEOUT", 0x044, "RW", 1_562_500, 0xFFFFFF),
        Register("BACKOFF", 0x048, "RW", 0x08340050, 0xFFFFFFFF),
        Register("AGE_LIMIT", 0x04C, "RW", 0x1DCD6, 0xFFFFF),
        Register("LIMITS", 0x050, "RW", 0x00500200, 0xFFFFFFFF),
        Register("SLEW", 0x054, "RW", 0xFFFF000C, 0xFFFF001F),
        Register("TMPL0", 0x058, "RW", 0, 0xFFFFFFFF),
        Register("TMPL1", 0x05C, "RW", 0, 0xFFFFFFFF),
        Register("TMPL2", 0x060, "RW", 0, 0xFFFFFFFF),
        Register("TMPL3", 0x064, "RW", 0, 0xFFFFFFFF),
        Register("TMPL_CFG", 0x068, "RW", 0, 0x0F1FFFFF),
        Register("STAMP_LO", 0x06C, "RO", 0),
        Register("STAMP_HI", 0x070, "RO", 0),
        Register("STAMP_POP", 0x074, "WO", 0),
        Register("CMP0_LO", 0x078, "RW", 0, 0xFFFFFFFF),
        Register("CMP0_HI", 0x07C, "RW", 0, 0xFFFF),
        Register("CMP0_PERIOD", 0x080, "RW", 0, 0xFFFFFFFF),
        Register("CMP1_LO", 0x084, "RW", 0, 0xFFFFFFFF),
        Register("CMP1_HI", 0x088, "RW", 0, 0xFFFF),
        Register("CMP1_PERIOD", 0x08C, "RW", 0, 0xFFFFFFFF),
        Register("CMP_CTRL", 0x090, "RW", 0, 0x3, 0xC),
        Register("PULSE_WIDTH", 0x094, "RW", 0, 0xFFFF),
        Register("LAST_HOP", 0x098, "RO", 0),
        Register("LAST_CORR", 0x09C, "RO", 0),
    ]
}

BY_OFFSET = {reg.offset: reg for reg in REGISTERS.values()}

# name: (register, low bit, width)
FIELDS = {
    "DEVICE": ("ID", 16, 16),
    "MAJOR": ("ID", 8, 8),
    "MINOR": ("ID", 0, 8),
    "ENABLE": ("CTRL", 0, 1),
    "ROOT_ELIGIBLE": ("CTRL", 1, 1),
    "RELOCK": ("CTRL", 2, 1),
    "NODE_ID": ("CTRL", 16, 16),
    "LOCKED": ("STATUS", 0, 1),
    "IN_SYNC": ("STATUS", 1, 1),
    "ROLE": ("STATUS", 2, 2),
    "TABLE_POINTS": ("STATUS", 4, 4),
    "HOP": ("STATUS", 8, 8),
    "ROOT_ID": ("STATUS", 16, 16),
    "BACKOFF_UNIT": ("BACKOFF", 0, 16),
    "BACKOFF_EXP": ("BACKOFF", 16, 4),
    "MAX_RETRIES": ("BACKOFF", 20, 4),
    "HOP_LIMIT": ("BACKOFF", 24, 8),
    "OUTLIER_LIMIT": ("LIMITS", 0, 16),
    "PHASE_ALARM": ("LIMITS", 16, 16),
    "SLEW_SHIFT": ("SLEW", 0, 5),
    "SLEW_MAX": ("SLEW", 16, 16),
    "TMPL_MASK": ("TMPL_CFG", 0, 16),
    "TMPL_LEN": ("TMPL_CFG", 16, 5),
    "SRC_OFFSET": ("TMPL_CFG", 24, 4),
    "STAMP_HI_BITS": ("STAMP_HI", 0, 22),
    "STAMP_TAG": ("STAMP_HI", 24, 4),
    "STAMP_TX": ("STAMP_HI", 28, 1),
    "STAMP_VALID": ("STAMP_HI", 31, 1),
    "ARM0": ("CMP_CTRL", 0, 1),
    "ARM1": ("CMP_CTRL", 1, 1),
    "SELECT0": ("CMP_CTRL", 2, 1),
    "SELECT1": ("CMP_CTRL", 3, 1),
}

# field names where the header's name is not the field name less its register prefix
HEADER_FIELD_NAMES = {
    "STAMP_HI_BITS": "STAMP",
    "STAMP_TAG": "TAG",
    "STAMP_TX": "TX",
    "STAMP_VALID": "VALID",
    "TMPL_MASK": "MASK",
    "TMPL_LEN": "LEN",
}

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
    "FCS_ERROR": 11,
    "TX_DONE": 12,
    "CCA_ABORT": 13,
    "SYNC_DROP": 14,
    "RADIO_ERROR": 15,
}

# interrupt bits of the events that software counts
EVENTS = ("SYNC_ACCEPT", "SYNC_DROP", "FIT_DROP", "FCS_ERROR", "TX_DONE", "CCA_ABORT", "RADIO_ERROR")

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


def timer_units(ticks):
    """SYNC_PERIOD or ROOT_TIMEOUT field for a time in ticks, rounded up to whole 256-tick units.

    Rounding up keeps every timer at least as long as asked, so a timeout
    that meets the flood timing rule in ticks still meets it. Pass a
    multiple of 256 where the exact time matters.
    """
    units = -(-int(ticks) // TIMER_UNIT_TICKS)
    if not 0 <= units <= TIMER_MAX_UNITS:
        raise ValueError(f"{ticks} ticks do not fit the 24-bit timer field")
    return units


def timer_ticks(units):
    """Nominal time in ticks of a SYNC_PERIOD or ROOT_TIMEOUT field value."""
    return units * TIMER_UNIT_TICKS


def mapped(address):
    """True if a byte address selects a listed word."""
    return address < WORD_SPACE and (address & ~3) in BY_OFFSET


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


def header_field_name(name):
    register = FIELDS[name][0]
    short = HEADER_FIELD_NAMES.get(name)
    if short is None:
        short = name[len(register) + 1:] if name.startswith(register + "_") else name
    return f"CTY_TSU_{register}_{short}"


def check_header(path=HEADER):
    """List of disagreements between the header and the specification.

    Offsets, reset values, field positions and interrupt bits are compared.
    """
    defines = load_header(path)
    if not defines:
        return [f"{path} not found"]
    problems = []
    offsets = header_offsets(defines)
    for name, offset in offsets.items():
        if offset != REGISTERS[name].offset:
            problems.append(f"{name}: header 0x{offset:03X}, specification 0x{REGISTERS[name].offset:03X}")
        reset = defines.get(f"CTY_TSU_{name}_RESET")
        if reset is not None and reset != REGISTERS[name].reset:
            problems.append(f"{name}: header reset {reset:#x}, specification {REGISTERS[name].reset:#x}")
    for name, (_, low, width) in FIELDS.items():
        base = header_field_name(name)
        shift, mask = defines.get(base + "_SHIFT"), defines.get(base + "_MASK")
        if shift is None or mask is None:
            problems.append(f"field {name}: {base}_SHIFT or _MASK not in the header")
        elif shift != low or mask != ((1 << width) - 1) << low:
            problems.append(f"field {name}: header shift {shift} mask {mask:#x}, specification bits "
                            f"{low + width - 1}:{low}")
    for name, bit in IRQ.items():
        value = defines.get("CTY_TSU_IRQ_" + name)
        if value is None:
            problems.append(f"IRQ {name}: not in the header")
        elif value != 1 << bit:
            problems.append(f"IRQ {name}: header {value:#x}, specification bit {bit}")
    missing = sorted(set(REGISTERS) - set(offsets))
    if missing:
        problems.append("not in the header: " + ", ".join(missing))
    unit = defines.get("CTY_TSU_TIMER_UNIT_TICKS")
    if unit is not None and unit != TIMER_UNIT_TICKS:
        problems.append(f"timer unit: header {unit}, specification {TIMER_UNIT_TICKS}")
    return problems
