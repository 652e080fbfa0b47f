"""Register map of Clarity-TSCH.

Offsets, resets and access follow the interface specification's register
tables. `check_header` compares them with include/cty_tsch_regs.h; the
specification's values are the ones used to check the design.
"""

import re
from dataclasses import dataclass
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "include" / "cty_tsch_regs.h"

RAM_BASE = 0x800
RAM_WORDS = 512
START_LEAD = 1024
SYNC_FRAME_DELAY = 2


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    reset: int
    writable: int = 0
    w1c: int = 0
    command: bool = False


def _registers():
    regs = [
        Register("CTRL", 0x000, 0, 0xF, command=True),
        Register("STATUS", 0x004, 0),
        Register("IRQ_STATUS", 0x008, 0, w1c=0xFFF),
        Register("IRQ_ENABLE", 0x00C, 0, 0xFFF),
        Register("START_ASN_LO", 0x010, 0, 0xFFFFFFFF),
        Register("START_ASN_HI", 0x014, 0, 0xFF),
        Register("START_TIME_LO", 0x018, 0, 0xFFFFFFFF),
        Register("START_TIME_HI", 0x01C, 0, 0xFFFF),
        Register("ASN_LO", 0x020, 0),
        Register("ASN_HI", 0x024, 0),
        Register("PAN_ID", 0x028, 0, 0xFFFF),
        Register("SHORT_ADDR", 0x02C, 0xFFFE, 0xFFFF),
        Register("EXT_ADDR_LO", 0x030, 0, 0xFFFFFFFF),
        Register("EXT_ADDR_HI", 0x034, 0, 0xFFFFFFFF),
        Register("SCAN_CHANNEL", 0x038, 0, 0xF),
        Register("HOP_LEN", 0x03C, 1, 0x1F, command=True),
        Register("HOP_LIST_LO", 0x040, 0, 0xFFFFFFFF),
        Register("HOP_LIST_HI", 0x044, 0, 0xFFFFFFFF),
        Register("CSMA", 0x048, 0x00402371, 0x00FFFFFF),
        Register("US_TICKS", 0x04C, 80, 0xFF),
        Register("BYTE_TICKS", 0x050, 2560, 0xFFF),
        Register("TX_LEAD", 0x054, 0, 0xFFFF),
        Register("TX_LEAD_CCA", 0x058, 0, 0xFFFF),
        Register("RX_LATENCY", 0x05C, 0, 0xFFF),
        Register("PREFETCH", 0x060, 200, 0xFFFF),
    ]
    template = [("TS_CCA_OFFSET", 1800), ("TS_CCA", 128), ("TS_TX_OFFSET", 2120),
                ("TS_RX_OFFSET", 1020), ("TS_RX_ACK_DELAY", 800), ("TS_TX_ACK_DELAY", 1000),
                ("TS_RX_WAIT", 2200), ("TS_ACK_WAIT", 400), ("TS_RX_TX", 192),
                ("TS_MAX_ACK", 2400), ("TS_MAX_TX", 4256), ("TS_LENGTH", 10000)]
    for index, (name, reset) in enumerate(template):
        regs.append(Register(name, 0x064 + 4 * index, reset, 0xFFFF))
    for f in range(2):
        base = 0x0A0 + 0x10 * f
        regs += [
            Register(f"SF{f}_SIZE", base, 1, 0xFFFF, command=True),
            Register(f"SF{f}_CTRL", base + 4, 0, 0x1, command=True),
            Register(f"SF{f}_LINKS", base + 8, 0, 0x003F3F3F),
        ]
    for d in range(4):
        regs += [
            Register(f"DESC{d}_QUEUE", 0x100 + 8 * d, 0, 0x000F7F7F, command=True),
            Register(f"DESC{d}_STATUS", 0x104 + 8 * d, 0, command=True),
        ]
    for n in range(8):
        regs.append(Register(f"NBR{n}", 0x140 + 4 * n, 0x00020000, 0x0001FFFF, command=True))
    regs += [
        Register("NBR_ANY", 0x160, 0x00020000),
        Register("RX_FULL", 0x164, 0, w1c=0x7F),
        Register("LFSR_SEED", 0x168, 0xACE1, 0xFFFF, command=True),
    ]
    return {reg.name: reg for reg in regs}


REGISTERS = _registers()
BY_OFFSET = {reg.offset: reg for reg in REGISTERS.values()}

# Fields as (register, low bit, width)
FIELDS = {
    "RUN": ("CTRL", 0, 1),
    "SCAN": ("CTRL", 1, 1),
    "PROMISCUOUS": ("CTRL", 2, 1),
    "CCA_EN": ("CTRL", 3, 1),
    "RUNNING": ("STATUS", 0, 1),
    "PENDING": ("STATUS", 1, 1),
    "SYNC": ("STATUS", 2, 1),
    "SF_ACTIVE": ("STATUS", 3, 2),
    "BANK": ("STATUS", 5, 2),
    "SWAP_PENDING": ("STATUS", 7, 2),
    "MIN_BE": ("CSMA", 0, 4),
    "MAX_BE": ("CSMA", 4, 4),
    "MAX_RETRIES": ("CSMA", 8, 4),
    "SYNC_BE": ("CSMA", 12, 4),
    "SYNC_HOLD_MAX": ("CSMA", 16, 8),
}

IRQ = {
    "TX_DONE": 0, "RX_READY": 1, "SCHED_ERROR": 2, "START_LATE": 3, "RUN_REFUSED": 4,
    "TIME_LOST": 5, "SYNC_LOST": 6, "RX_OVERFLOW": 7, "RX_DROP": 8, "SLOT_CUT": 9,
    "STARTED": 10, "DESC_REFUSED": 11,
}

# Descriptor states and results
FREE, QUEUED, LOCKED, DONE = range(4)
OK, NO_ACK, CCA_FAIL = range(3)


def irq_mask(*names):
    mask = 0
    for name in names:
        mask |= 1 << IRQ[name]
    return mask


def listed(offset):
    """True when a register sits at this byte offset (bits 1:0 ignored)."""
    offset &= 0xFFC
    return offset >= RAM_BASE or offset in BY_OFFSET


def csma_word(min_be=1, max_be=7, max_retries=3, sync_be=2, sync_hold_max=64):
    return min_be | max_be << 4 | max_retries << 8 | sync_be << 12 | sync_hold_max << 16


def hop_words(channels):
    """HOP_LIST_LO and HOP_LIST_HI for a list of up to 16 channel indices."""
    words = [0, 0]
    for index, channel in enumerate(channels):
        words[index // 8] |= (channel & 0xF) << 4 * (index % 8)
    return words


def links_word(count0=0, count1=0, start_index=0):
    return count0 | count1 << 8 | start_index << 16


def queue_word(length, neighbor, asn_offset=0):
    return length | asn_offset << 8 | neighbor << 16


def nbr_word(key, valid=True):
    return (key & 0xFFFF) | int(valid) << 16


def load_header(path=HEADER):
    """Plain `#define NAME VALUE` lines of the header, as integers."""
    values = {}
    for line in Path(path).read_text().splitlines():
        match = re.match(r"#define\s+(CTY_TSCH_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values


def check_header(path=HEADER):
    """List of disagreements between the header and this map."""
    header = load_header(path)
    problems = []
    names = {
        "SF0_SIZE": "SF_SIZE", "SF0_CTRL": "SF_CTRL", "SF0_LINKS": "SF_LINKS",
        "DESC0_QUEUE": "DESC_QUEUE", "DESC0_STATUS": "DESC_STATUS", "NBR0": "NBR",
    }
    for reg in REGISTERS.values():
        if re.match(r"(SF1_|DESC[1-3]_|NBR[1-7]$)", reg.name):
            continue
        base = names.get(reg.name, reg.name)
        offset = header.get(f"CTY_TSCH_{base}_REG" if base.startswith("TS_") else f"CTY_TSCH_{base}_OFFSET")
        reset = header.get(f"CTY_TSCH_{base}_RESET")
        if base in names.values():
            offset = reg.offset if offset is None else offset
        if offset is not None and offset != reg.offset:
            problems.append(f"{reg.name}: offset {offset:#x} in the header, {reg.offset:#x} here")
        if reset is not None and reset != reg.reset:
            problems.append(f"{reg.name}: reset {reset:#x} in the header, {reg.reset:#x} here")
        if base not in names.values() and offset is None:
            problems.append(f"{reg.name}: no offset in the header")
    for name, bit in IRQ.items():
        if header.get(f"CTY_TSCH_IRQ_{name}") != 1 << bit:
            problems.append(f"IRQ {name}: header disagrees")
    if header.get("CTY_TSCH_START_LEAD") != START_LEAD:
        problems.append("START_LEAD: header disagrees")
    return problems
