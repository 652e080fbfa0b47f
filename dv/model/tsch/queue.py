"""TX descriptors, neighbors, backoff, TSU frames and the cell choice of Clarity-TSCH."""

from dataclasses import dataclass, field

from dv.model.tsch.regs import CCA_FAIL, DONE, FREE, LOCKED, NO_ACK, OK, QUEUED
from dv.model.tsch.schedule import NBR_ANY

LFSR_RESET = 0xACE1
LFSR_TAPS = 0xB400
FRAME_MAX = 125
NUM_DESC = 4

# Outcomes
SENT, ACK_OK, OUT_NO_ACK, CCA_BUSY, NOT_SENT = "SENT", "ACK_OK", "NO_ACK", "CCA_BUSY", "NOT_SENT"


class Lfsr:
    """16-bit Galois LFSR, x^16 + x^14 + x^13 + x^11 + 1, stepped once per draw."""

    def __init__(self, state=LFSR_RESET):
        self.state = state

    def draw(self, exponent):
        out = self.state & 1
        self.state >>= 1
        if out:
            self.state ^= LFSR_TAPS
        return self.state & ((1 << min(exponent, 7)) - 1)


@dataclass
class Descriptor:
    state: int = FREE
    length: int = 0
    asn_offset: int = 0
    neighbor: int = 0
    result: int = OK
    retries: int = 0
    correction: int = 0
    order: int = 0

    def status_word(self):
        return (self.state | self.result << 2 | self.retries << 4
                | (self.correction & 0xFFF) << 16)


@dataclass
class Neighbor:
    key: int = 0
    valid: bool = False
    be: int = 1
    window: int = 0
    record_valid: bool = False
    record: int = 0

    def word(self):
        return (self.key | self.valid << 16 | (self.be & 0xF) << 17 | (self.window & 0x7F) << 21
                | self.record_valid << 28)


@dataclass
class Csma:
    min_be: int = 1
    max_be: int = 7
    max_retries: int = 3
    sync_be: int = 2
    sync_hold_max: int = 64

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xF, word >> 4 & 0xF, word >> 8 & 0xF, word >> 12 & 0xF, word >> 16 & 0xFF)


@dataclass
class TxQueue:
    csma: Csma = field(default_factory=Csma)
    lfsr: Lfsr = field(default_factory=Lfsr)
    descriptors: list = field(default_factory=lambda: [Descriptor() for _ in range(NUM_DESC)])
    neighbors: dict = field(default_factory=lambda: {n: Neighbor() for n in list(range(8)) + [NBR_ANY]})
    next_order: int = 0
    refused: int = 0
    done_events: int = 0

    # Host commands
    def queue(self, index, length, neighbor, asn_offset=0):
        desc = self.descriptors[index]
        ok = (desc.state == FREE and 1 <= length <= FRAME_MAX and (neighbor < 8 or neighbor == NBR_ANY)
              and (asn_offset == 0 or asn_offset <= length - 5))
        if not ok:
            self.refused += 1
            return False
        self.descriptors[index] = Descriptor(QUEUED, length, asn_offset, neighbor, order=self.next_order)
        self.next_order += 1
        return True

    def free(self, index):
        desc = self.descriptors[index]
        if desc.state == LOCKED:
            self.refused += 1
            return False
        if desc.state in (QUEUED, DONE):
            desc.state = FREE
        return True

    def write_neighbor(self, index, key, valid):
        self.neighbors[index] = Neighbor(key & 0xFFFF, bool(valid), min(self.csma.min_be, 7), 0)

    # Queue order
    def head(self, neighbor):
        """Index of the oldest QUEUED or LOCKED descriptor of a neighbor index, or None."""
        members = [i for i, d in enumerate(self.descriptors)
                   if d.state in (QUEUED, LOCKED) and d.neighbor == neighbor]
        return min(members, key=lambda i: self.descriptors[i].order) if members else None

    def offers(self, neighbor):
        head = self.head(neighbor)
        return head if head is not None and self.descriptors[head].state == QUEUED else None

    def served(self, link_neighbor):
        return list(range(8)) + [NBR_ANY] if link_neighbor == NBR_ANY else [link_neighbor]

    def frame_for(self, link):
        """Descriptor index that a TX link would carry, or None."""
        eligible = []
        for neighbor in self.served(link.neighbor):
            head = self.offers(neighbor)
            if head is None:
                continue
            if link.shared and self.neighbors[neighbor].window != 0:
                continue
            eligible.append(head)
        return min(eligible, key=lambda i: self.descriptors[i].order) if eligible else None

    def countdown(self, link):
        """Window countdown of a TX SHARED cell at its prefetch."""
        if not (link.tx and link.shared):
            return
        for neighbor in self.served(link.neighbor):
            has_queued = any(d.state == QUEUED and d.neighbor == neighbor for d in self.descriptors)
            entry = self.neighbors[neighbor]
            if has_queued and entry.window:
                entry.window -= 1

    def lock(self, index):
        self.descriptors[index].state = LOCKED

    # Outcomes
    def outcome(self, index, kind, shared=False, correction=0):
        desc = self.descriptors[index]
        assert desc.state == LOCKED, f"outcome {kind} for descriptor {index} in state {desc.state}"
        entry = self.neighbors[desc.neighbor]
        if kind == NOT_SENT:
            desc.state = QUEUED
            return
        if kind in (SENT, ACK_OK):
            desc.state, desc.result = DONE, OK
            desc.correction = correction if kind == ACK_OK else 0
            entry.be, entry.window = min(self.csma.min_be, 7), 0
            self.done_events += 1
            return
        failed_before = desc.retries
        desc.retries = min(desc.retries + 1, 15)
        if failed_before >= self.csma.max_retries:
            desc.state = DONE
            desc.result = NO_ACK if kind == OUT_NO_ACK else CCA_FAIL
            self.done_events += 1
        else:
            desc.state = QUEUED
        if shared:
            entry.be = min(entry.be + 1, min(self.csma.max_be, 7))
            entry.window = self.lfsr.draw(entry.be)


@dataclass
class TsuFrame:
    """A waiting TSU frame: its window and hold count."""

    window: int
    hold: int = 0
    granted: bool = False
    refused: bool = False

    @classmethod
    def offer(cls, lfsr, sync_be):
        return cls(lfsr.draw(sync_be))

    def prefetch(self, sync_tx_cell, hold_max):
        """Apply one prefetch; returns "grant", "refuse" or None."""
        if sync_tx_cell and self.window == 0:
            self.granted = True
            return "grant"
        self.hold += 1
        if sync_tx_cell:
            self.window -= 1
        if self.hold >= hold_max:
            self.refused = True
            return "refuse"
        return None


@dataclass
class Plan:
    kind: str                      # "tx", "rx" or "idle"
    handle: int | None = None
    link: object = None
    channel: int | None = None
    descriptor: int | None = None
    tsu: bool = False


def choose_cell(candidates, queue, tsu=None):
    """Plan of a slot from its candidates [(handle, link, channel)], in the state at the prefetch.

    Only chooses; locking, countdown and the TSU hold are applied by the caller.
    """
    ranked = []
    for order, (handle, link, channel) in enumerate(candidates):
        has_tsu = bool(tsu is not None and not tsu.granted and link.tx and link.sync and tsu.window == 0)
        descriptor = queue.frame_for(link) if link.tx else None
        if link.tx and (has_tsu or descriptor is not None):
            rank = 0
        elif link.rx:
            rank = 1
        else:
            rank = 2
        ranked.append((rank, handle, order, link, channel, has_tsu, descriptor))
    if not ranked:
        return Plan("idle")
    rank, handle, _, link, channel, has_tsu, descriptor = min(ranked, key=lambda r: r[:3])
    if rank == 0:
        return Plan("tx", handle, link, channel, None if has_tsu else descriptor, tsu=has_tsu)
    if rank == 1:
        return Plan("rx", handle, link, channel)
    return Plan("idle", handle, link, channel)


def prefetch(candidates, queue, tsu=None):
    """Make the plan at P and apply its lock, countdowns and TSU step; returns (plan, tsu event)."""
    plan = choose_cell(candidates, queue, tsu)
    cell = plan.link
    if cell is not None:
        queue.countdown(cell)
    if plan.kind == "tx" and plan.descriptor is not None:
        queue.lock(plan.descriptor)
    event = None
    if tsu is not None and not tsu.granted and not tsu.refused:
        sync_tx = cell is not None and cell.tx and cell.sync
        event = tsu.prefetch(sync_tx, queue.csma.sync_hold_max)
    return plan, event
