"""Stamp queue of four entries.

Entries are kept in allocation order. Each is pending, ready or (once
removed from the list) free. A cycle's requests are applied with
`StampQueue.cycle`, which follows the order of the specification: the pop
takes the head as it was at the start of the cycle, then entries become
ready or are freed, then the allocations are made (RX before TX).
"""

from dataclasses import dataclass

DEPTH = 4
PENDING, READY = "pending", "ready"


@dataclass
class Entry:
    is_tx: bool
    tag: int
    stamp: int
    state: str = PENDING

    def stamp_hi(self):
        """STAMP_HI value of this entry as the head."""
        return ((self.stamp >> 32) & 0x3FFFFF) | (self.tag << 24) | (int(self.is_tx) << 28) | (1 << 31)


class StampQueue:
    def __init__(self):
        self.entries = []
        self.overflows = 0
        self.ready_events = 0

    def head(self):
        """Oldest ready entry, or None."""
        for entry in self.entries:
            if entry.state == READY:
                return entry
        return None

    def head_registers(self):
        """(STAMP_LO, STAMP_HI) of the head; an empty head reads zero."""
        entry = self.head()
        if entry is None:
            return 0, 0
        return entry.stamp & 0xFFFFFFFF, entry.stamp_hi()

    def _find(self, is_tx, tag=None):
        for entry in self.entries:
            if entry.state == PENDING and entry.is_tx == is_tx and (tag is None or entry.tag == tag):
                return entry
        return None

    def _allocate(self, entry):
        overflow = False
        if len(self.entries) >= DEPTH:
            victim = self.head()
            if victim is None:
                raise AssertionError("stamp queue full of pending entries")
            self.entries.remove(victim)
            overflow = True
            self.overflows += 1
        self.entries.append(entry)
        return overflow

    def cycle(self, pop=False, ready=(), free=(), rx_alloc=None, tx_alloc=None):
        """Apply one cycle; returns a dict of the events it raised.

        ready and free list (is_tx, tag) pairs, tag None for TX; rx_alloc is
        (tag, stamp) and tx_alloc is stamp.
        """
        events = {"entry_ready": False, "overflow": False, "popped": None}
        if pop:
            head = self.head()
            if head is not None:
                self.entries.remove(head)
                events["popped"] = head
        for is_tx, tag in ready:
            entry = self._find(is_tx, tag)
            if entry is not None:
                entry.state = READY
                events["entry_ready"] = True
                self.ready_events += 1
        for is_tx, tag in free:
            entry = self._find(is_tx, tag)
            if entry is not None:
                self.entries.remove(entry)
        if rx_alloc is not None:
            tag, stamp = rx_alloc
            events["overflow"] |= self._allocate(Entry(False, tag & 0xF, stamp))
        if tx_alloc is not None:
            events["overflow"] |= self._allocate(Entry(True, 0, tx_alloc))
        return events

    def clear(self):
        self.entries.clear()

    def occupancy(self):
        return len(self.entries)
