"""TSCH time port of one node: the values the four outputs carry in each cycle.

Cycles are named by the local time that the local counter reads in them.
The rules are those of the interface specification, section "TSCH time
port":

- the network time output is the whole ticks of the network-time register
  of the same cycle;
- the step strobe is high in the first cycle of a stepped value, A + 1 for
  a fit applied while unlocked in cycle A;
- the sync output is STATUS.IN_SYNC or a root ROLE of the cycle before;
- the sync-frame strobe is high in the second cycle after the last byte of
  a frame whose verdict is a sync frame at the parser (good FCS, sync
  length, matching header, any hop), with enable set in the cycle of the
  last byte and the next.

`TimePort` drives a `FloodNode` for roles, lock and phase alarm. Its
network time follows a rate of zero with no slew (SLEW_MAX 0), so every fit
is the line local + T - x of its newest point, and it accepts only fits
whose points of one table lie on one offset.
"""

from fractions import Fraction

from .flood import APPLY_LATENCY, Role, SyncFrame, classify_cycle
from .timing import AIR_FRAC_BITS, LOCAL_MASK, rx_stamp, signed

SYNC_FRAME_DELAY = 2
STEP_DELAY = 1
SYNC_DELAY = 1
STATUS_DELAY = 1
OFFSET_JUMP = 1 << 42


def reports_sync_frame(verdict):
    """The port reports parser sync frames, including those at or above the hop limit."""
    return verdict.kind in ("sync", "hop_limit")


def whole_ticks(local, offset):
    """Whole ticks of local + offset, with offset in 2^-16 tick."""
    return (((local << AIR_FRAC_BITS) + offset) >> AIR_FRAC_BITS) & LOCAL_MASK


class TimePort:
    """Expected time-port outputs of one node from the first cycle after a reset (local time 0)."""

    def __init__(self, flood, rx_latency):
        self.flood = flood
        self.rx_latency = rx_latency
        self.lines = [(0, 0)]
        self.steps = set()
        self.sync_frames = set()
        self.levels = [(0, False)]
        self.enables = [(0, False)]
        self.table = []
        self.table_epoch = flood.epoch
        self.fit_offset = None

    # Inputs
    def set_enable(self, first, enable):
        """CTRL.ENABLE from cycle `first` on, the cycle after the write's access phase."""
        self.enables.append((first, enable))
        self.advance(first)
        if enable:
            self.flood.enable(first)
        else:
            self.flood.disable(first)
        self._status(first)

    def relock(self, access):
        """A CTRL write with RELOCK whose access phase is in cycle `access`."""
        self.advance(access)
        self.flood.relock()
        self._status(access)

    def set_root_eligible(self, eligible):
        self.flood.cfg.root_eligible = eligible

    def frame(self, sfd, phase, last_byte, verdict):
        """A frame whose SFD came in cycle `sfd` with `phase` and whose last byte came in `last_byte`."""
        if not (self.enabled(last_byte) and self.enabled(last_byte + 1)):
            return None
        if reports_sync_frame(verdict):
            self.sync_frames.add(last_byte + SYNC_FRAME_DELAY)
        if not verdict.is_sync:
            return None
        now = classify_cycle(last_byte)
        self.advance(now)
        fields = verdict.fields
        decision = self.flood.receive_frame(last_byte, SyncFrame(
            src=fields.src, root=fields.root, seq=fields.seq, hop=fields.hop, time=fields.time,
            corr=fields.corr))
        if decision is not None and decision.point:
            x = rx_stamp(sfd, phase, self.rx_latency)
            self._point(signed(fields.time - x * 1024, 64))
        self._status(now)
        return decision

    def advance(self, now):
        """Apply a due fit and run the flood timers up to cycle `now`."""
        fit = self.flood.fit
        if fit is not None and fit["apply_at"] <= now:
            at = fit["apply_at"]
            self.flood.fit = None
            self._timers(at - 1)
            was_locked = self.flood.timebase.locked

            # Count a step as a zero phase error, as the in-sync test does
            error = Fraction(self.fit_offset - self._offset(at), 1 << AIR_FRAC_BITS) if was_locked else 0
            self.flood.fit_applied(at, error, min(len(self.table), 8), fit["point"])
            if not was_locked:
                self.lines.append((at + STEP_DELAY, self.fit_offset))
                self.steps.add(at + STEP_DELAY)
            self._status(at)
        self._timers(now)

    # Outputs
    def enabled(self, cycle):
        return [enable for first, enable in self.enables if first <= cycle][-1]

    def network_time(self, cycle):
        return whole_ticks(cycle, self._offset(cycle))

    def step(self, cycle):
        return cycle in self.steps

    def sync(self, cycle):
        earlier = [level for first, level in self.levels if first <= cycle - SYNC_DELAY]
        return earlier[-1] if earlier else False

    def sync_frame(self, cycle):
        return cycle in self.sync_frames

    # Internals
    def _offset(self, cycle):
        return [offset for first, offset in self.lines if first <= cycle][-1]

    def _point(self, offset):
        """Keep the offsets of the table; an offset jump flushes it, as an epoch does."""
        if self.flood.epoch != self.table_epoch:
            self.table, self.table_epoch = [], self.flood.epoch
        if self.table and abs(offset - self.table[-1]) >= OFFSET_JUMP:
            self.table = []
        self.table = (self.table + [offset])[-8:]
        if len(set(self.table)) != 1:
            raise NotImplementedError("the port model fits only points on one offset")
        self.fit_offset = offset

    def _timers(self, now):
        seen = len(self.flood.transitions)
        self.flood.advance(now)
        for at, _, _, _ in self.flood.transitions[seen:]:
            self._status(at)

    def _status(self, cycle):
        """Record the level that the flood and timebase state decided in `cycle` leaves."""
        level = self.flood.timebase.in_sync or self.flood.role == Role.ROOT
        if level != self.levels[-1][1]:
            self.levels.append((cycle + STATUS_DELAY, level))


__all__ = ["APPLY_LATENCY", "TimePort", "reports_sync_frame", "whole_ticks"]
