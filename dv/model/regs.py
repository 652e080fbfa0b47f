"""Host-visible register behaviour of one node.

`RegisterModel` holds the RW registers, the interrupt status and enable and
the seven counters. It predicts what a read returns for registers that do
not depend on time or on the flood state, and applies the same-cycle rules
of the specification: a W1C loses to a set of the same bit, and a counter
write loses the increment of that cycle.
"""

from .regmap import COUNTERS, IRQ, REGISTERS

COUNTER_MAX = 0xFFFF


class RegisterModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.values = {name: reg.reset for name, reg in REGISTERS.items()}
        self.counters = {name: 0 for name in COUNTERS}
        self.irq_status = 0

    # Access rules
    def write(self, name, value):
        """Apply a host write; returns the events a write raises (stamp pop, relock)."""
        reg = REGISTERS[name]
        side = {}
        if reg.access == "RW":
            self.values[name] = value & reg.writable
            if name == "CTRL" and (value >> 2) & 1:
                side["relock"] = True
        elif reg.access == "W1C":
            self.irq_status &= ~value & reg.writable
        elif reg.access == "RC":
            for counter, (register, _, _) in COUNTERS.items():
                if register == name:
                    self.counters[counter] = 0
        elif name == "STAMP_POP":
            side["pop"] = True
        return side

    def read(self, name):
        """Predicted value of a register that the model fully knows, else None."""
        reg = REGISTERS[name]
        if name == "IRQ_STATUS":
            return self.irq_status
        if reg.access == "RC":
            value = 0
            for counter, (register, low, _) in COUNTERS.items():
                if register == name:
                    value |= self.counters[counter] << low
            return value
        if reg.access == "WO":
            return 0
        if reg.access == "RW":
            return self.values[name]
        if name in ("ID", "VERSION"):
            return reg.reset
        return None

    # Events
    def count(self, name, amount=1):
        self.counters[name] = min(COUNTER_MAX, self.counters[name] + amount)

    def raise_irq(self, name):
        self.irq_status |= 1 << IRQ[name]

    def irq_line(self):
        return bool(self.irq_status & self.values["IRQ_ENABLE"])


def unmapped(offset):
    """True if a word address is not in the map."""
    from .regmap import BY_OFFSET

    return (offset & ~3) not in BY_OFFSET
