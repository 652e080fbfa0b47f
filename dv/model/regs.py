"""Host-visible register behaviour of one node.

`RegisterModel` holds the RW registers and the interrupt status and enable.
It predicts what a read returns for registers that do not depend on time or
on the flood state, and applies the same-cycle rule of the specification
that a W1C loses to a set of the same bit. The block has no event counters;
events set interrupt bits (regmap.EVENTS).
"""

from .regmap import FIELDS, IRQ, REGISTERS, field, mapped


class RegisterValues(dict):
    """Register values by name; a field name reads that field of its register."""

    def __missing__(self, name):
        if name in FIELDS:
            return field(self[FIELDS[name][0]], name)
        raise KeyError(name)


class RegisterModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.values = RegisterValues({name: reg.reset for name, reg in REGISTERS.items()})
        self.irq_status = 0

    # Access rules
    def write(self, name, value):
        """Apply a host write; returns the events a write raises (stamp pop, relock, preset)."""
        reg = REGISTERS[name]
        side = {}
        if name == "CMP_CTRL":
            self.values[name] = arm_after_write(self.values[name], value)
        elif reg.access == "RW":
            self.values[name] = value & reg.writable
            if value & reg.write_only:
                side["relock"] = bool(name == "CTRL" and value >> FIELDS["RELOCK"][1] & 1)
        elif reg.access == "W1C":
            self.irq_status &= ~value & reg.writable
        elif name == "STAMP_POP":
            side["pop"] = True
        elif name == "PRESET_HI":
            side["preset"] = (value & reg.write_only) << 32 | self.values["PRESET_LO"]
        return side

    def read(self, name):
        """Predicted value of a register that the model fully knows, else None."""
        reg = REGISTERS[name]
        if name == "IRQ_STATUS":
            return self.irq_status
        if reg.access == "WO":
            return 0
        if reg.access == "RW":
            return self.values[name]
        if name == "ID":
            return reg.reset
        return None

    # Events
    def raise_irq(self, name):
        self.irq_status |= 1 << IRQ[name]

    def irq_line(self):
        return bool(self.irq_status & self.values["IRQ_ENABLE"])


def arm_after_write(armed, value):
    """ARM bits after a CMP_CTRL write of value to channels whose ARM bits were armed.

    A write with neither SELECT bit set writes both ARM bits, and otherwise
    only the ARM bits of the selected channels.
    """
    select = (field(value, "SELECT0") | field(value, "SELECT1") << 1) or 0x3
    return (armed & ~select | value & select) & REGISTERS["CMP_CTRL"].writable


def unmapped(offset):
    """True if a byte address gives PSLVERR."""
    return not mapped(offset)
