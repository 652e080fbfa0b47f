"""RX buffers, the duplicate test and the ACK decision of Clarity-TSCH."""

from dataclasses import dataclass

NUM_RX_BUF = 7


class RxBuffers:
    """Seven RX buffers and their FULL bits; a PHR takes the lowest free one."""

    def __init__(self):
        self.full = [False] * NUM_RX_BUF

    def reserve(self):
        """Buffer reserved at a PHR, or None when all hold frames."""
        for index in range(NUM_RX_BUF):
            if not self.full[index]:
                return index
        return None

    def deliver(self, index):
        self.full[index] = True

    def release(self, mask):
        for index in range(NUM_RX_BUF):
            if mask >> index & 1:
                self.full[index] = False

    @property
    def full_word(self):
        return sum(1 << i for i, full in enumerate(self.full) if full)


@dataclass
class RxResult:
    deliver: bool
    ack: bool
    nack: bool = False
    overflow: bool = False
    drop: bool = False
    record: tuple | None = None       # (neighbor index, DSN) written


def known_sender(neighbors, key):
    """Lowest neighbor index with VALID and KEY equal to key, or None."""
    for index in range(8):
        entry = neighbors[index]
        if entry.valid and entry.key == key:
            return index
    return None


def decide(verdict, buffer, neighbors, gets_ack, tsu_sync_frame=False):
    """Outcome of a received frame.

    verdict: frames.Verdict. buffer: the buffer reserved at its PHR or None.
    gets_ack: False takes the frame as one that needs no ACK whatever its
    header says. The decision does not depend on the cell, the schedule or
    the sync flag: those only decide whether the ACK goes on air, which is
    not modelled here. The caller applies the record to the neighbor table.
    """
    if not verdict.fcs_good:
        return RxResult(False, False, drop=True)
    ack = gets_ack and verdict.needs_ack
    if tsu_sync_frame:
        return RxResult(False, ack)
    if not ack:
        if not verdict.kept:
            return RxResult(False, False, drop=True)
        if buffer is None:
            return RxResult(False, False, overflow=True)
        return RxResult(True, False)
    sender = known_sender(neighbors, verdict.header.key())
    dsn = verdict.header.dsn
    if sender is not None and neighbors[sender].record_valid and neighbors[sender].record == dsn:
        return RxResult(False, True)
    if buffer is None:
        return RxResult(False, True, nack=True, overflow=True)
    return RxResult(True, True, record=None if sender is None else (sender, dsn))


def apply_record(neighbors, result):
    if result.record is not None:
        index, dsn = result.record
        neighbors[index].record_valid, neighbors[index].record = True, dsn
