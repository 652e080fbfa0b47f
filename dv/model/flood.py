# Flood protocol and timebase model

from dataclasses import dataclass
from enum import Enum, IntEnum

from .timing import (  # noqa: F401
    CLASSIFY_DELAY,
    LOCAL_BITS,
    RELEASE_TO_VALID,
    ROOT_SYNC_TO_VALID,
    classify_cycle,
    first_valid,
    modular_diff,
)

LOCAL_MOD = 1 << LOCAL_BITS
SEQ_MOD = 1 << 16
NT_FRAC_BITS = 40
APPLY_LATENCY = 4003
POINTS_TO_PROMOTE = 8
REFUSALS_TO_CLEAR = 4
TABLE_DEPTH = 8
UNIT_SHIFT = 8
UNIT_TICKS = 1 << UNIT_SHIFT
TIMER_MAX = (1 << 24) - 1
START_UP_STEPS = 34


class Role(IntEnum):
    UNSYNCED = 0
    FOLLOWER = 1
    ROOT = 2


class Row(Enum):
    NON_SYNC = "non_sync"
    OWN_ROOT = "own_root"
    ADOPT = "adopt"
    HIGHER_ROOT = "higher_root"
    ACCEPT = "accept"
    OTHER_SENDER = "other_sender"
    SAME_SEQUENCE = "same_sequence"
    OLDER_SEQUENCE = "older_sequence"


def seq_newer(new, current):
    return 1 <= (new - current) % SEQ_MOD <= 32767


def local_diff(later, earlier):
    """Signed modular difference of two local times, in ticks."""
    return modular_diff(later, earlier)


class Lfsr:
    """16-bit LFSR, x^16 + x^14 + x^13 + x^11 + 1, shifting left.

    Loaded with the node ID in the cycle in which enable is set, it steps once
    in each of the next 34 cycles, and the last of those steps is the first
    stagger draw. Every later draw steps first and then uses the new state.
    """

    def __init__(self, node_id):
        self.state = node_id & 0xFFFF or 1

    def step(self):
        state = self.state
        bit = ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1
        self.state = ((state << 1) | bit) & 0xFFFF

    def draw(self, exp):
        self.step()
        return self.state & ((1 << exp) - 1)

    def start_up(self, exp):
        """Run the start-up and return the first stagger draw."""
        for _ in range(START_UP_STEPS - 1):
            self.step()
        return self.draw(exp)


def draw_sequence(node_id, exp, count):
    """The first stagger and the draws after it, in slots, from enable on."""
    lfsr = Lfsr(node_id)
    return [lfsr.start_up(exp)] + [lfsr.draw(exp) for _ in range(count - 1)]


def timer_expiry(start, units, origin=0):
    """Cycle in which a flood timer started in cycle start expires after units boundaries.

    origin is a local time at which the prescaler reads zero; a cycle whose
    prescaler reads 255 is a unit boundary, and expiry is the cycle after
    the last counted boundary.
    """
    if units == 0:
        return start + 1
    prescaler = (start + 1 - origin) % UNIT_TICKS
    first = start + 1 + (UNIT_TICKS - 1 - prescaler)
    return first + UNIT_TICKS * (units - 1) + 1


def late_copy_bound(timeout_units):
    """Ticks by which a copy may end after the end of the first copy, ROOT_TIMEOUT - 1 units."""
    return max(0, timeout_units - 1) * UNIT_TICKS


def frame_ticks(template_length, tx_latency=0):
    """Cycles a sync frame occupies when the radio takes one byte per cycle."""
    return 1 + template_length + 19 + tx_latency // 64 + 1


@dataclass
class FloodConfig:
    node_id: int
    root_eligible: bool = False
    sync_period: int = 80_000_000
    root_timeout: int = 400_000_000
    backoff_unit: int = 0x50
    backoff_exp: int = 4
    max_retries: int = 3
    hop_limit: int = 8
    hop_comp: int = 0
    phase_alarm: int = 80

    def unit(self):
        return max(1, self.backoff_unit)

    def backoff_window(self):
        """Largest backoff or stagger in ticks."""
        return ((1 << self.backoff_exp) - 1) * self.unit()

    def sync_units(self):
        return self.sync_period >> UNIT_SHIFT

    def timeout_units(self):
        return self.root_timeout >> UNIT_SHIFT

    def timers_whole(self):
        """Both timers are whole units, as the registers hold them."""
        return not (self.sync_period | self.root_timeout) & (UNIT_TICKS - 1)

    def stale_units(self):
        """Unit boundaries after which the parent is stale, None while it never is."""
        units = 2 * self.sync_units()
        return units if units <= TIMER_MAX else None

    def stale_after(self):
        """Longest time in ticks from an accepted sync until the parent is stale."""
        return 2 * self.sync_period + UNIT_TICKS

    def copy_spread(self, frame_duration, stages=2):
        """Latest end of a copy after the first copy, for copies at most stages relays apart."""
        window = (1 << self.backoff_exp) * self.unit()
        stage = APPLY_LATENCY + RELEASE_TO_VALID + (self.max_retries + 1) * (window + frame_duration)
        return stages * stage

    def copy_rule_holds(self, frame_duration, stages=2):
        """Every copy of a sync ends within ROOT_TIMEOUT - 1 units of the first copy."""
        return self.copy_spread(frame_duration, stages) <= late_copy_bound(self.timeout_units())


@dataclass
class SyncFrame:
    src: int
    root: int
    seq: int
    hop: int
    time: int = 0
    corr: int = 0


@dataclass
class Decision:
    row: Row
    counted: bool = False
    accepted: bool = False
    point: bool = False
    relay_hop: int = None
    new_parent: bool = False
    new_epoch: bool = False
    demoted: bool = False


@dataclass
class Relay:
    root: int
    seq: int
    hop: int
    corr: int
    epoch: int
    point: int
    backoff_until: int | None = None
    backoff: int = 0
    fit_applied: bool = False
    committed: bool = False
    attempts: int = 0
    is_root_sync: bool = False
    apply_at: int = 0


@dataclass
class Counters:
    sync_accept: int = 0
    sync_drop: int = 0
    tx_done: int = 0
    cca_abort: int = 0
    fit_drop: int = 0


class TimebaseModel:
    """Lock, step, slew and alarm rules of the timebase."""

    def __init__(self, phase_alarm=80):
        self.phase_alarm = phase_alarm
        self.locked = False
        self.last_error = 0
        self.rate = 0
        self.pending = None
        self.armed = [False, False]
        self.steps = 0
        self.irq = set()

    @property
    def in_sync(self):
        return self.locked and abs(self.last_error) <= self.phase_alarm

    def post_fit(self, epoch, points, rate, apply_at, point_id):
        self.pending = dict(epoch=epoch, points=points, rate=rate, apply_at=apply_at,
                            point=point_id)

    def drop_stale(self, epoch):
        if self.pending and self.pending["epoch"] != epoch:
            self.pending = None

    def apply(self, error_ticks, points=None, rate=None):
        """Apply a fit whose phase error is error_ticks; returns 'step' or 'slew'."""
        if points is None:
            points = self.pending["points"] if self.pending else 2
        if rate is not None:
            self.rate = rate
        self.pending = None
        self.last_error = error_ticks
        if not self.locked:
            self.steps += 1
            self.armed = [False, False]
            self.irq.add("TIME_STEP")
            if points >= 2:
                self.locked = True
                self.irq.add("LOCK")
            return "step"
        if abs(error_ticks) > self.phase_alarm:
            self.irq.add("PHASE_ALARM")
        return "slew"

    def relock(self):
        self.locked = False

    def become_root(self):
        if not self.locked:
            self.locked = True
            self.last_error = 0
            self.irq.add("LOCK")


def compare_fires(nt_frac40, compare_ticks):
    """True when NT + 1/2 tick has reached C over the 48-bit modular test."""
    mod = LOCAL_MOD << NT_FRAC_BITS
    diff = (nt_frac40 + (1 << (NT_FRAC_BITS - 1)) - (compare_ticks << NT_FRAC_BITS)) % mod
    return diff < mod // 2


class FloodNode:
    """One node's roles, acceptance, epochs, relays and timers in local ticks.

    Times are cycles named by the local counter. prescaler_origin is a local
    time at which the prescaler reads zero, which is 0 until the first preset.
    """

    def __init__(self, config, prescaler_origin=0):
        self.cfg = config
        self.origin = prescaler_origin
        self.timebase = TimebaseModel(config.phase_alarm)
        self.counters = Counters()
        self.irq = self.timebase.irq
        self.enabled = False
        self.role = Role.UNSYNCED
        self.root = None
        self.seq = None
        self.parent = None
        self.parent_hop = None
        self.epoch = 0
        self.last_accept = None
        self.timer_start = None
        self.start_up_end = None
        self.stagger = 0
        self.points_from_root = 0
        self.table_points = 0
        self.point_id = 0
        self.relay = None
        self.queued_relay = None
        self.fit = None
        self.fit_events = []
        self.next_sync_at = None
        self.root_seq = None
        self.accepted_seq = None
        self.last_committed = None
        self.refusals = 0
        self.memory_clears = []
        self.lfsr = Lfsr(config.node_id)
        self.transitions = []
        self.decisions = []
        self.sent = []
        self.backoffs = []
        self.sync_requests = []

    # Derived state
    @property
    def hop(self):
        if self.role == Role.ROOT:
            return 0
        if self.role == Role.FOLLOWER:
            return self.parent_hop + 1
        return 0

    def expiry(self, start, units):
        return timer_expiry(start, units, self.origin)

    def parent_stale(self, now):
        if self.timer_start is None:
            return True
        units = self.cfg.stale_units()
        if units is None:
            return False
        return local_diff(now, self.expiry(self.timer_start, units)) >= 0

    # Role changes
    def _set_role(self, now, role, reason):
        if role != self.role:
            self.transitions.append((now, self.role, role, reason))
        self.role = role

    def _new_epoch(self):
        self.epoch = (self.epoch + 1) & 0xFF
        self.refusals = 0
        self.table_points = 0
        self.points_from_root = 0
        self.timebase.drop_stale(self.epoch)
        self.fit = None
        self.queued_relay = None
        if self.relay and not self.relay.committed:
            self.relay = None
        self.irq.add("ROOT_CHANGE")

    def enable(self, now):
        """Enable set in cycle now; the start-up runs to now + 34."""
        self.enabled = True
        self.lfsr = Lfsr(self.cfg.node_id)
        self.role = Role.UNSYNCED
        self.start_up_end = now + START_UP_STEPS
        self.stagger = self.lfsr.start_up(self.cfg.backoff_exp) * self.cfg.unit()
        self.timer_start = self.start_up_end

    def in_start_up(self, now):
        return self.start_up_end is not None and local_diff(now, self.start_up_end) <= 0

    def disable(self, now):
        self.enabled = False
        if self.role != Role.UNSYNCED:
            self._set_role(now, Role.UNSYNCED, "disable")
        self._new_epoch()
        self.relay = None
        self.next_sync_at = None

    def _draw(self):
        return self.lfsr.draw(self.cfg.backoff_exp) * self.cfg.unit()

    def _become_unsynced(self, now, reason):
        self._set_role(now, Role.UNSYNCED, reason)
        self._new_epoch()
        self.seq = None
        self.parent = None
        self.next_sync_at = None
        self.timer_start = now
        self.stagger = self._draw()

    def _become_root(self, now, reason):
        self._set_role(now, Role.ROOT, reason)
        self._new_epoch()
        self.root = self.cfg.node_id
        self.parent = None
        self.parent_hop = None
        self.timebase.become_root()
        base = self.accepted_seq or 0
        if self.root_seq is not None and seq_newer(self.root_seq, base):
            base = self.root_seq
        self.root_seq = (base + 1) % SEQ_MOD
        self.seq = self.root_seq
        self.timer_start = now
        self.next_sync_at = now
        self.sync_requests.append((now, self.root_seq))
        self.relay = None

    def root_sync(self, now):
        """The periodic sync requested at now, which starts the timer again."""
        self.root_seq = (self.root_seq + 1) % SEQ_MOD
        self.seq = self.root_seq
        self.timer_start = now
        self.next_sync_at = now
        self.sync_requests.append((now, self.root_seq))
        return self.root_seq

    # Timers
    def deadline(self):
        """Cycle of the next timer-driven role change, or None."""
        if not self.enabled or self.timer_start is None:
            return None
        if self.role == Role.FOLLOWER:
            return self.expiry(self.timer_start, self.cfg.timeout_units())
        if self.role == Role.UNSYNCED and self.cfg.root_eligible:
            return self.expiry(self.timer_start, self.cfg.timeout_units()) + self.stagger
        return None

    def next_root_sync(self):
        """Cycle of the next periodic sync request of a root, or None."""
        if not self.enabled or self.role != Role.ROOT:
            return None
        return self.expiry(self.timer_start, self.cfg.sync_units())

    def advance(self, now, error_ticks=0):
        """Run the pending fit and the timers up to local time now."""
        fit = self.fit
        if fit is not None and local_diff(now, fit["apply_at"]) >= 0:
            self.fit = None
            self.fit_applied(fit["apply_at"], error_ticks, fit["points"], fit["point"])
        while True:
            due = self.deadline()
            if due is None or local_diff(now, due) < 0:
                break
            if self.role == Role.FOLLOWER:
                if self.cfg.root_eligible:
                    self._become_root(due, "timeout")
                else:
                    self._become_unsynced(due, "timeout")
            else:
                self._become_root(due, "election")
        while True:
            due = self.next_root_sync()
            if due is None or local_diff(now, due) < 0:
                break
            self.root_sync(due)
        self._check_promotion(now)

    def _check_promotion(self, now):
        if (self.role == Role.FOLLOWER and self.cfg.root_eligible
                and self.cfg.node_id < self.root and self.timebase.in_sync
                and self.points_from_root >= POINTS_TO_PROMOTE):
            self._become_root(now, "promotion")

    # Acceptance table
    def classify(self, now, frame):
        if frame.hop >= self.cfg.hop_limit:
            return Row.NON_SYNC
        if frame.root == self.cfg.node_id:
            return Row.OWN_ROOT
        if self.role == Role.UNSYNCED or frame.root < self.root:
            return Row.ADOPT
        if frame.root > self.root:
            return Row.HIGHER_ROOT
        if seq_newer(frame.seq, self.seq):
            if (frame.src == self.parent or frame.hop <= self.parent_hop
                    or self.parent_stale(now)):
                return Row.ACCEPT
            return Row.OTHER_SENDER
        if frame.seq == self.seq:
            return Row.SAME_SEQUENCE
        return Row.OLDER_SEQUENCE

    def receive_frame(self, last_byte, frame):
        """Decide one good sync frame whose last PSDU byte came at local time last_byte."""
        return self.receive(classify_cycle(last_byte), frame, last_byte=last_byte)

    def receive(self, now, frame, last_byte=None):
        """Decide one good sync frame; now is the local time of the decision."""
        if not self.enabled or self.in_start_up(now):
            return None
        self.advance(now)
        row = self.classify(now, frame)
        decision = Decision(row)
        if row in (Row.OWN_ROOT, Row.HIGHER_ROOT, Row.OLDER_SEQUENCE):
            decision.counted = True
            self.counters.sync_drop += 1
        elif row == Row.SAME_SEQUENCE:
            if self.role == Role.FOLLOWER and frame.hop < self.parent_hop:
                self.parent = frame.src
                self.parent_hop = frame.hop
                decision.new_parent = True
        elif row in (Row.ADOPT, Row.ACCEPT):
            if row == Row.ADOPT:
                decision.demoted = self.role == Role.ROOT
                decision.new_epoch = True
                self._set_role(now, Role.FOLLOWER, "demotion" if decision.demoted else "adopt")
                self._new_epoch()
                self.root = frame.root
                self.next_sync_at = None
            decision.accepted = True
            decision.point = True
            decision.new_parent = self.parent != frame.src or row == Row.ADOPT
            self.parent = frame.src
            self.parent_hop = frame.hop
            self.seq = frame.seq
            self.accepted_seq = frame.seq
            self.last_accept = now
            self.timer_start = now
            self.counters.sync_accept += 1
            self.irq.add("SYNC_ACCEPT")
            self.points_from_root += 1
            self.table_points = min(TABLE_DEPTH, self.table_points + 1)
            self.point_id = (self.point_id + 1) & 0xFF
            apply_base = now if last_byte is None else last_byte
            self.fit = dict(apply_at=apply_base + APPLY_LATENCY, points=self.table_points,
                            epoch=self.epoch, point=self.point_id)
            if self.relay and not self.relay.committed:
                self.relay = None
            self.queued_relay = None
            allowed = self.judge_relay(now, frame)
            if frame.hop + 1 < self.cfg.hop_limit and allowed:
                decision.relay_hop = frame.hop + 1
                relay = Relay(frame.root, frame.seq, frame.hop + 1,
                              (frame.corr + (self.cfg.hop_comp << 10)) % (1 << 32),
                              self.epoch, self.point_id)
                relay.apply_at = apply_base + APPLY_LATENCY

                # Take the draw here although the backoff only starts at the fit, as before
                relay.backoff = self._draw()
                if self.relay and self.relay.committed:
                    self.queued_relay = relay
                else:
                    self.relay = relay
        self.decisions.append((now, frame, decision))
        return decision

    def relay_allowed(self, frame):
        """A sync of the remembered root is relayed only with a newer sequence."""
        if self.last_committed is None:
            return True
        root, seq = self.last_committed
        return frame.root != root or seq_newer(frame.seq, seq)

    def judge_relay(self, now, frame):
        """Judge an accepted sync by the relay memory, counting the refusals in a row.

        The fourth refusal in a row within one epoch clears the memory,
        because a root that restarted from reset sends sequences older than
        the remembered one. Every epoch starts the count again, and the
        refusal of the sync that adopts a root is the first of its epoch.
        The memory judges every accepted sync, whether or not the hop limit
        leaves it a relay.
        """
        if self.relay_allowed(frame):
            self.refusals = 0
            return True
        self.refusals += 1
        if self.refusals >= REFUSALS_TO_CLEAR:
            self.memory_clears.append((now, self.last_committed))
            self.last_committed = None
            self.refusals = 0
        return False

    # Fit outcomes
    def fit_applied(self, now, error_ticks, points, point_id=None):
        was_locked = self.timebase.locked
        outcome = self.timebase.apply(error_ticks, points)
        self.fit_events.append((now, outcome, was_locked, self.timebase.locked))
        for relay in (self.relay, self.queued_relay):
            if relay is None or relay.is_root_sync or relay.committed:
                continue
            if point_id not in (None, relay.point):
                continue

            # Drop a relay whose fit left the node out of sync, since nothing would release it
            if not self.timebase.in_sync:
                if relay is self.relay:
                    self.relay = None
                else:
                    self.queued_relay = None
                continue
            relay.fit_applied = True
            relay.backoff_until = now + relay.backoff
            self.backoffs.append((relay.seq, now, relay.backoff_until))
        self._check_promotion(now)

    def commit(self, frame):
        """The node offered the first byte of a frame; only a relay is remembered."""
        if not getattr(frame, "is_root_sync", False):
            self.last_committed = (frame.root, frame.seq)
            self.refusals = 0
        if self.relay:
            self.relay.committed = True

    def relock(self):
        self.timebase.relock()

        # A root sets lock again in the next cycle
        if self.role == Role.ROOT:
            self.timebase.become_root()

    def fit_dropped(self, now):
        self.counters.fit_drop += 1
        self.irq.add("FIT_DROP")
        if self.relay and not self.relay.committed:
            self.relay = None

    def relay_ready(self, now):
        """True when the pending relay's request may be released at now."""
        relay = self.relay
        if relay is None or relay.committed or relay.backoff_until is None:
            return False
        if local_diff(now, relay.backoff_until) < 0:
            return False
        return relay.is_root_sync or self.timebase.in_sync

    def earliest_relay(self):
        """Local time at which the pending relay's backoff ends, or None before its fit."""
        if self.relay is None:
            return None
        return self.relay.backoff_until

    # Transmit outcomes
    def tx_done(self, now, frame):
        self.counters.tx_done += 1
        self.sent.append((now, frame))
        if self.relay and self.relay.seq == frame.seq:
            self.relay = None
        if self.relay is None and self.queued_relay is not None:
            self.relay, self.queued_relay = self.queued_relay, None

    def cca_abort(self, now):
        self.counters.cca_abort += 1
        if self.relay is None:
            return "none"

        # Retire a committed relay that a newer sequence has replaced, without a retry
        if self.queued_relay is not None:
            self.relay, self.queued_relay = self.queued_relay, None
            return "replaced"
        self.relay.attempts += 1
        self.relay.committed = False
        if self.relay.attempts > self.cfg.max_retries:
            self.relay = None
            self.irq.add("TX_FAIL")
            return "fail"
        self.relay.backoff_until = now + self._draw()
        self.backoffs.append((self.relay.seq, now, self.relay.backoff_until))
        return "retry"

    def start_root_sync(self, now, seq):
        """A root sync request, released at once."""
        self.relay = Relay(self.cfg.node_id, seq, 0, (self.cfg.hop_comp << 10) % (1 << 32),
                           self.epoch, None, backoff_until=now, is_root_sync=True)
        return self.relay

    def expected_status(self):
        return dict(role=int(self.role), root=self.root or 0, hop=self.hop,
                    table_points=self.table_points, locked=int(self.timebase.locked))


class NetworkModel:
    """Nodes and a connectivity matrix for predicting steady-state outcomes."""

    def __init__(self, configs, links):
        self.nodes = [FloodNode(cfg) for cfg in configs]
        self.links = links

    def hops_from(self, root_index):
        """Hop count of every node in the shortest-path tree from the root."""
        hops = {root_index: 0}
        frontier = [root_index]
        while frontier:
            nxt = []
            for i in frontier:
                for j, linked in enumerate(self.links[i]):
                    if linked and j not in hops:
                        hops[j] = hops[i] + 1
                        nxt.append(j)
            frontier = nxt
        return hops

    def expected_root(self, eligible_indices):
        """The eligible node with the lowest ID wins."""
        return min(eligible_indices, key=lambda i: self.nodes[i].cfg.node_id)

    def reached(self, root_index):
        """Nodes that a root's sync reaches through relays under the hop limit."""
        hop_limit = self.nodes[root_index].cfg.hop_limit
        return {i: h for i, h in self.hops_from(root_index).items() if h <= hop_limit}
