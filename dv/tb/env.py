"""Multi-node cocotb environment for cty_tb_top.

Typical use in a cocotb test::

    env = TsuEnv(dut, ppm=[0, 40], seed=5)
    await env.start()                       # clocks, reset, watchdog
    node = env.nodes[0]
    await node.configure(node_id=3, template=Template.default(), tx_latency=200)
    await node.enable(root_eligible=True)
    frame = await env.air.wait_frame(tx=0)  # AirFrame sent by node 0
    snap = await node.snapshot()            # Snapshot(edge, time_fs, nt, local)

Objects
-------
TsuEnv(dut, nodes=None, ppm=None, seed=0, watchdog_cycles=2_000_000)
    nodes: list of Node, one per harness instance. air: Air. rng: the
    test's random.Random. start(): starts clocks at random phases, resets
    every node, starts the watchdog. reset_all(), cycles(n, node=0).

Node
    index, tick_fs (clock period in fs), first_edge_fs, ppm.
    Clock edges are numbered from 0 at first_edge_fs; edge k is at
    edge_time(k) and edge_at(t) is the index of the last edge at or before
    t. The values a node samples at edge k are the ones present in the
    cycle that ends at edge k (the specification's convention), so a strobe
    "at edge k" is driven right after edge k - 1.
    current_edge: index of the newest rising edge processed.
    model: dv.model.regs.RegisterModel that tracks every host write.
    Register access by name (offsets from dv.model.regmap): read(name),
    write(name, value), read_field(field), write_field(field, value),
    read_raw(offset, error_expected) for unmapped addresses. read and
    write also take a field name; a field write rewrites its register
    from the model's copy. read_field of an event name (regmap.EVENTS)
    returns the host's count of that interrupt bit, see count_events().
    snapshot(): reads NT_LO, NT_HI, LOCAL_LO, LOCAL_HI and returns a
    Snapshot whose edge is the one that ends the NT_LO access phase.
    configure(...) takes sync_period and root_timeout in ticks and writes
    them rounded up to 256-tick units (regmap.timer_units), so pass a
    multiple of 256 where the exact time matters. enable(root_eligible),
    disable() and relock() keep NODE_ID, which shares CTRL.
    count_events(names, period) starts an EventCounter (node.events) that
    polls IRQ_STATUS, counts and clears the event bits; event_counts()
    returns the counts. Start it before the events, and stop it
    (await node.events.stop()) before apb_direct.
    reset(cycles) drives rst_n low at a random phase and returns the index
    of the first edge after the synchronized reset is released; the
    node's first cycle out of reset ends at that edge + 1.
    local_at(edge, snap) maps an edge to local time through a snapshot.
    rx: RxDriver, radio: Radio, irq_value, pulse_value (sampled outputs).
    on_edge: list of callables f(node, edge) run after every sampled cycle.

RxDriver (node.rx)
    schedule(edge, sfd=None, phase=0, data=None, phr=False): drive inputs
    in the cycle that ends at `edge`. send_frame(first_edge, air_bytes,
    phase) puts the SFD at first_edge and the bytes on the following edges
    back to back; returns the edge of the last byte. History of driven
    cycles in `log`.

Radio (node.radio), the node's own radio on the TX side
    ready_mode "always" or "toggle" (ready_probability), start_delay
    cycles from the first valid cycle to tx_start. plan(AttemptPlan(...))
    queues the behaviour of the next attempts (CCA abort phase, no start).
    attempts: list of Attempt; frames: list of AirFrame completed.
    pulse(tx_start=, cca_abort=, edge=) drives a raw strobe in one cycle.
    true_tx_latency: air latency in 1/64 tick (default: the TX_LATENCY
    register value).

Air (env.air)
    connect(a, b, both=True), disconnect(a, b), link(a, b) -> bool.
    loss[(a, b)] and corrupt_rate[(a, b)]: probabilities per link.
    drop_next(a, b), corrupt_next(a, b, byte_index, bit): one-shot faults.
    rx_latency(node): air RX latency in 1/64 tick (default: RX_LATENCY).
    inject(rx, psdu, t_sfd_fs, ...): deliver a frame from a virtual sender
    with the SFD on air at t_sfd_fs. frames: every AirFrame sent by a node.
    wait_frame(tx=None, timeout_cycles=...) waits for the next frame sent.
    Delivery: SFD strobe at the receiver's first edge at or after
    t_detect = t_sfd + L_rx/64 tick + noise, phase p = round((t_edge -
    t_detect)/tick * 64) saturated at 63, bytes streamed as the sender's
    radio takes them, at the earliest in the cycle after the SFD.
    noise is zero unless CTY_SFD_NOISE_NS (RMS in ns) is set in the
    environment or sfd_noise(rms_ns, seed) is called: then each delivery
    draws a Gaussian from its own generator seeded by CTY_SFD_NOISE_SEED
    (default the test seed). noise_margin() is the RX latency to add so
    that an early report still follows its SFD; noise_rms_ns() and
    noise_draws report what was drawn.
    Flood timing checks, run for every sync frame a node completes and
    every injected one: each copy of a root and sequence that reaches an
    enabled node must end within ROOT_TIMEOUT - 1 units (the shortest
    ROOT_TIMEOUT can be) after the first copy that reached it, and a node
    completes at most one relay (hop > 0) per root, sequence and restart of
    that root (a reset of the node with that ID, or root_restarted(id)).
    A late copy between nodes fails the test unless the receiver already
    has a breach since the first copy; a late injected copy, and an
    enable within ROOT_TIMEOUT of a disable or reset, are recorded as
    breaches of the specification's conditions (breaches[node]). A second
    relay fails the test unless such a breach at that node lies between
    the two relays.

Time
    Snapshot(edge, time_fs, nt, local); nt is 48.16 unsigned, local 48-bit.
    interpolate_nt(snapshots, t_fs) -> Fraction of ticks (unwrapped) by
    linear interpolation between the two bracketing snapshots.

Host helpers
    PhaseAlarmHost(node).start(): answers PHASE_ALARM with CTRL.RELOCK and
    clears the bit, as the host software must. relocks counts them.
    EventCounter (node.count_events()): counts the event bits that took the
    place of the counters.
"""

import os
import random
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, Lock, ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb3Bus, ApbMaster

from dv.model.crc import fcs_ok
from dv.model.frames import PAYLOAD_BYTES, SYNC_EXTRA_BYTES, SyncFields, Template
from dv.model.regmap import EVENTS, FIELDS, IRQ, REGISTERS, TIMER_UNIT_TICKS, place, timer_units
from dv.model.regs import RegisterModel
from dv.model.timing import (
    AIR_MASK,
    LOCAL_MASK,
    NOMINAL_PERIOD_FS,
    first_edge_at_or_after,
    period_fs,
    phase_word,
)

AIR_FIELD = 1 << 16
EVENT_POLL_CYCLES = 8
SFD_NOISE_NS = "CTY_SFD_NOISE_NS"
SFD_NOISE_SEED = "CTY_SFD_NOISE_SEED"


def now_fs():
    return int(get_sim_time("step"))


@dataclass
class Snapshot:
    edge: int
    time_fs: int
    nt: int
    local: int


def sync_fields(data, template_length):
    """Payload fields of a sync frame given as PHR and PSDU, or None for any other frame."""
    length = data[0] & 0x7F if data else 0
    if length != template_length + SYNC_EXTRA_BYTES or len(data) < 1 + length or not fcs_ok(data[1:1 + length]):
        return None
    return SyncFields.from_payload(data[1 + template_length:1 + template_length + PAYLOAD_BYTES])


def interpolate_nt(snapshots, t_fs):
    """Network time in ticks (Fraction, unwrapped from the first snapshot) at t_fs."""
    snaps = sorted(snapshots, key=lambda snap: snap.time_fs)
    base = snaps[0].nt
    unwrapped = []
    previous = 0
    for snap in snaps:
        step = (snap.nt - base - previous) & AIR_MASK
        previous += step if step < (1 << 63) else step - (1 << 64)
        unwrapped.append((snap.time_fs, Fraction(base + previous, AIR_FIELD)))
    for (t0, v0), (t1, v1) in zip(unwrapped, unwrapped[1:]):
        if t0 <= t_fs <= t1:
            return v0 + (v1 - v0) * Fraction(t_fs - t0, t1 - t0)
    raise ValueError("instant outside the snapshots")


@dataclass
class RxCycle:
    sfd: bool = False
    phase: int = 0
    valid: bool = False
    phr: bool = False
    data: int = 0


class RxDriver:
    """Drives a node's RX inputs cycle by cycle from a schedule and a byte stream."""

    def __init__(self, node):
        self.node = node
        self.scheduled = {}
        self.stream = deque()
        self.stream_sfd_edge = {}
        self.log = []

    def schedule(self, edge, sfd=None, phase=0, data=None, phr=False):
        cycle = self.scheduled.setdefault(edge, RxCycle())
        if sfd:
            if cycle.sfd:
                raise AssertionError(f"node {self.node.index}: two SFDs at edge {edge}")
            cycle.sfd, cycle.phase = True, phase
        if data is not None:
            if cycle.valid:
                raise AssertionError(f"node {self.node.index}: two bytes at edge {edge}")
            cycle.valid, cycle.phr, cycle.data = True, phr, data
        if edge - 1 <= self.node.last_edge():
            raise AssertionError(f"node {self.node.index}: edge {edge} is too close to schedule")

    def send_frame(self, first_edge, air_bytes, phase=0, gap=0):
        """SFD at first_edge and air_bytes (PHR first) after it; returns the edge of the last byte."""
        self.schedule(first_edge, sfd=True, phase=phase)
        edge = first_edge
        for index, byte in enumerate(air_bytes):
            edge += 1 + gap
            self.schedule(edge, data=byte, phr=index == 0)
        return edge

    def _cycle(self, edge):
        cycle = self.scheduled.pop(edge, None) or RxCycle()
        if not cycle.valid and self.stream:
            frame_id, available_fs, byte, phr = self.stream[0]
            sfd_edge = self.stream_sfd_edge.get(frame_id)
            if sfd_edge is not None and sfd_edge < edge and available_fs <= self.node.edge_time(edge - 1):
                self.stream.popleft()
                cycle.valid, cycle.phr, cycle.data = True, phr, byte
        return cycle

    def drive(self, edge):
        cycle = self._cycle(edge)
        dut, i = self.node.dut, self.node.index
        dut.radio_tsu_sfd[i].value = int(cycle.sfd)
        dut.radio_tsu_sfd_phase[i].value = cycle.phase
        dut.radio_tsu_rx_valid[i].value = int(cycle.valid)
        dut.radio_tsu_rx_phr[i].value = int(cycle.phr)
        dut.radio_tsu_rx_data[i].value = cycle.data
        if cycle.sfd or cycle.valid:
            self.log.append((edge, cycle))


@dataclass
class AttemptPlan:
    """Behaviour of one TX attempt.

    abort: None, "with_start", "first_byte", "mid_header", "time_field",
    "capture", "after_capture", or ("edge", offset from the tx_start edge).
    start: False gives no tx_start in this attempt.
    """

    abort: object = None
    start: bool = True
    start_delay: int | None = None


@dataclass
class Attempt:
    first_edge: int
    plan: AttemptPlan
    taken: list = field(default_factory=list)
    start_edge: int | None = None
    start_time_fs: int | None = None
    abort_edge: int | None = None
    aborted: bool = False
    completed: bool = False
    end_edge: int | None = None
    frame: object = None
    stalled_at_time: bool = False

    def data(self):
        return bytes(byte for _, byte in self.taken)


@dataclass
class AirFrame:
    tx: int
    data: bytes
    start_edge: int
    sfd_fs: int
    end_edge: int | None = None
    deliveries: list = field(default_factory=list)
    attempt: Attempt | None = None


class Radio:
    """The node's own radio: takes TX bytes, gives tx_start and cca_abort."""

    def __init__(self, node):
        self.node = node
        self.ready_mode = "always"
        self.ready_probability = 0.5
        self.start_delay = 1
        self.plans = deque()
        self.attempts = []
        self.frames = []
        self.attempt = None
        self.true_tx_latency = None
        self.time_field_index = None
        self.pulses = {}
        self.rng = random.Random(node.index + 1000)
        self.driven = (0, 0, 0)
        self.previous = None
        self.abort_accepted_edge = None
        self.errors = []

    def plan(self, plan):
        self.plans.append(plan)

    def pulse(self, edge, tx_start=False, cca_abort=False):
        self.pulses[edge] = (int(tx_start), int(cca_abort))

    def tx_latency(self):
        if self.true_tx_latency is not None:
            return self.true_tx_latency
        return self.node.model.values["TX_LATENCY"]

    def _capture_edge(self, attempt):
        return attempt.start_edge + self.node.model.values["TX_LATENCY"] // 64

    def _time_index(self):
        """Index of the first time-field byte, counting the PHR as byte 0."""
        return 1 + self.node.model.values["TMPL_LEN"] + 5

    def _mid_header_index(self):
        return 1 + self.node.model.values["TMPL_LEN"] // 2

    def drive(self, edge):
        attempt = self.attempt
        ready = 1 if self.ready_mode == "always" else int(self.rng.random() < self.ready_probability)
        start = abort = 0

        # hold the PHR back so that an abort can meet the first byte
        if attempt is None and self.plans and self.plans[0].abort == "first_byte":
            ready = 0
        if attempt is not None and not attempt.aborted:
            plan = attempt.plan
            taken = len(attempt.taken)
            offered = self.previous is not None and self.previous[0]
            delay = plan.start_delay if plan.start_delay is not None else self.start_delay
            if plan.abort == "first_byte" and taken == 0 and offered:
                ready, abort = 1, 1
            elif plan.abort == "mid_header" and taken == self._mid_header_index() and offered:
                ready, abort = 1, 1
            # give no tx_start in attempts that abort in the header
            if plan.abort in ("first_byte", "mid_header"):
                pass
            elif attempt.start_edge is None and plan.start and edge - attempt.first_edge >= delay:
                start = 1
                if plan.abort == "with_start":
                    abort = 1
                else:
                    self._begin_air(attempt, edge)
            elif attempt.start_edge is not None:
                capture = self._capture_edge(attempt)
                if plan.abort == "capture" and edge == capture:
                    abort = 1
                elif plan.abort == "after_capture" and edge == capture + 1:
                    abort = 1
                elif plan.abort == "time_field" and attempt.stalled_at_time and edge < capture:
                    abort = 1
                elif isinstance(plan.abort, tuple) and edge == attempt.start_edge + plan.abort[1]:
                    abort = 1
        if edge in self.pulses:
            extra_start, extra_abort = self.pulses.pop(edge)
            start |= extra_start
            abort |= extra_abort
        dut, i = self.node.dut, self.node.index
        dut.radio_tsu_tx_ready[i].value = ready
        dut.radio_tsu_tx_start[i].value = start
        dut.radio_tsu_cca_abort[i].value = abort
        self.driven = (ready, start, abort)

    def _begin_air(self, attempt, edge):
        attempt.start_edge = edge
        attempt.start_time_fs = self.node.edge_time(edge)
        if attempt.plan.abort in (None, "after_capture"):
            frame = AirFrame(self.node.index, b"", edge, 0, attempt=attempt)
            frame.sfd_fs = attempt.start_time_fs + round(Fraction(self.tx_latency() * self.node.tick_fs, 64))
            attempt.frame = frame
            self.node.env.air.transmit(frame)

            # pass on the bytes taken before tx_start
            for index, (taken_edge, byte) in enumerate(attempt.taken):
                self.node.env.air.forward(frame, index, taken_edge, byte)

    def sample(self, edge, valid, data):
        """Cycle values that end at edge."""
        ready, start, abort = self.driven
        previous = self.previous
        node = self.node

        # check the TX handshake
        if previous is not None and previous[0] and not previous[2] and self.abort_accepted_edge != edge - 1:
            if not valid or data != previous[1]:
                self._error(f"edge {edge}: TX data changed or valid dropped while ready was low")
        if self.abort_accepted_edge == edge - 1 and valid:
            self._error(f"edge {edge}: tx_valid high in the cycle after an accepted cca_abort")

        attempt = self.attempt
        if attempt is None and valid and self.abort_accepted_edge != edge - 1:
            plan = self.plans.popleft() if self.plans else AttemptPlan()
            attempt = Attempt(first_edge=edge, plan=plan)
            self.attempt = attempt
            self.attempts.append(attempt)
            node.log.info("node %d: TX attempt %d offered at edge %d", node.index, len(self.attempts), edge)

        if attempt is not None:
            if abort and not attempt.aborted:
                window_end = self._capture_edge(attempt) if attempt.start_edge is not None else None
                if window_end is None or edge <= window_end:
                    attempt.aborted = True
                    attempt.abort_edge = edge
                    attempt.end_edge = edge
                    self.abort_accepted_edge = edge
                    self.attempt = None
                    node.log.info("node %d: cca_abort at edge %d (%s)", node.index, edge, attempt.plan.abort)
            if not attempt.aborted and valid and ready:
                attempt.taken.append((edge, data))
                if attempt.frame is not None:
                    node.env.air.forward(attempt.frame, len(attempt.taken) - 1, edge, data)
                if len(attempt.taken) == 1 + (attempt.taken[0][1] & 0x7F):
                    attempt.completed = True
                    attempt.end_edge = edge
                    self.attempt = None
                    if attempt.frame is not None:
                        attempt.frame.data = attempt.data()
                        attempt.frame.end_edge = edge
                        self.frames.append(attempt.frame)
                        node.env.air.completed(attempt.frame)
                    node.log.info("node %d: TX frame of %d bytes done at edge %d",
                                  node.index, len(attempt.taken), edge)
            if not attempt.aborted and not valid and len(attempt.taken) == self._time_index():
                attempt.stalled_at_time = True
        self.previous = (valid, data, ready)

    def _error(self, text):
        self.errors.append(text)
        raise AssertionError(f"node {self.node.index}: {text}")


class Node:
    def __init__(self, env, index, ppm, phase_fs):
        self.env = env
        self.dut = env.dut
        self.index = index
        self.ppm = ppm
        self.tick_fs = period_fs(ppm)
        self.first_edge_fs = phase_fs
        self.clk = env.dut.clk[index]
        self.current_edge = -1
        self.model = RegisterModel()
        self.rx = RxDriver(self)
        self.radio = Radio(self)
        self.irq_value = 0
        self.pulse_value = 0
        self.on_edge = []
        self.events = None
        self.was_enabled = False
        self.quiet_from = None
        self.lock = Lock()
        self.log = env.log
        self.in_reset = True
        bus = Apb3Bus(env.dut, None, optional_signals=["penable", "pslverr"], array_idx=index)
        self.apb = ApbMaster(bus, self.clk, seednum=index + 1)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    # Edges
    def edge_time(self, edge):
        return self.first_edge_fs + edge * self.tick_fs

    def edge_at(self, t_fs):
        return (t_fs - self.first_edge_fs) // self.tick_fs

    def local_at(self, edge, snap):
        return (snap.local + edge - snap.edge) & LOCAL_MASK

    def edge_of_local(self, local, snap):
        return snap.edge + ((local - snap.local + (1 << 47)) & LOCAL_MASK) - (1 << 47)

    async def _clock(self):
        self.dut.clk[self.index].value = 0
        await Timer(self.first_edge_fs - now_fs(), unit="fs")
        Clock(self.clk, self.tick_fs, unit="fs", period_high=self.tick_fs // 2).start(start_high=True)

    async def _cycle_loop(self):
        while True:
            await RisingEdge(self.clk)
            edge = self.edge_at(now_fs())
            self.current_edge = edge
            self.rx.drive(edge + 1)
            self.radio.drive(edge + 1)
            await FallingEdge(self.clk)
            await ReadOnly()
            dut, i = self.dut, self.index
            valid = int(dut.tsu_radio_tx_valid[i].value)
            data = int(dut.tsu_radio_tx_data[i].value) if valid else 0
            self.irq_value = int(dut.tsu_host_irq[i].value)
            self.pulse_value = int(dut.tsu_pin_pulse[i].value)
            if self.in_reset and (valid or self.irq_value or self.pulse_value or int(dut.pready[i].value)):
                raise AssertionError(f"node {i}: output high while in reset at edge {edge + 1}")
            self.radio.sample(edge + 1, valid, data)
            for hook in list(self.on_edge):
                hook(self, edge + 1)

    def last_edge(self):
        """Index of the newest edge at or before now."""
        return self.edge_at(now_fs())

    async def wait_edge(self, edge):
        """Return right after rising edge `edge`."""
        if self.last_edge() >= edge:
            raise AssertionError(f"node {self.index}: edge {edge} already passed")
        while self.last_edge() < edge:
            await RisingEdge(self.clk)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clk)

    # Reset
    async def reset(self, cycles=4, on_release=None):
        """Pulse rst_n; returns right after the edge at which the synchronized reset is released.

        The return value is that edge's index e; the first cycle out of reset
        ends at edge e + 1. on_release(e) is called as rst_n rises, two edges
        before e.
        """
        # let a host poll in flight finish, because pready drops in reset
        if self.events is not None:
            await self.events.pause()
        await RisingEdge(self.clk)
        await Timer(self.env.rng.randrange(1, self.tick_fs // 2), unit="fs")
        self.dut.rst_n[self.index].value = 0
        self.in_reset = True
        self.apb.clear()
        self.env.air.root_restarted(self.model.values["NODE_ID"])
        self.model.reset()
        if self.events is not None:
            self.events.reset()
        self.radio.attempt = None
        self.radio.previous = None
        await self.cycles(cycles)
        await Timer(self.tick_fs // 4, unit="fs")
        self.dut.rst_n[self.index].value = 1
        release_edge = self.edge_at(now_fs()) + 2
        if on_release is not None:
            on_release(release_edge)
        await self.wait_edge(release_edge)
        self.in_reset = False
        if self.was_enabled:
            self.quiet_from = release_edge
        if self.events is not None:
            self.events.resume()
        return release_edge

    async def apb_direct(self, offset, write=False, data=0):
        """One APB access whose setup phase is the current cycle; call right after a rising edge.

        Returns (prdata, pslverr) sampled in the access phase. The APB
        master must be idle.
        """
        if self.lock.locked():
            raise AssertionError(f"node {self.index}: direct APB access while the APB master is busy; "
                                 "stop event counting first")
        dut, i = self.dut, self.index
        dut.psel[i].value = 1
        dut.penable[i].value = 0
        dut.pwrite[i].value = int(write)
        dut.paddr[i].value = offset
        dut.pwdata[i].value = data
        await RisingEdge(self.clk)
        dut.penable[i].value = 1
        await FallingEdge(self.clk)
        await ReadOnly()
        result = (int(dut.prdata[i].value), int(dut.pslverr[i].value), int(dut.pready[i].value))
        await RisingEdge(self.clk)
        dut.psel[i].value = 0
        dut.penable[i].value = 0
        dut.pwrite[i].value = 0
        if result[2] != 1:
            raise AssertionError(f"node {i}: pready low in an access phase")
        return result[0], result[1]

    # Registers
    async def read_raw(self, offset, error_expected=False):
        async with self.lock:
            return int(await self.apb.read(offset, error_expected=error_expected))

    async def write_raw(self, offset, value, error_expected=False):
        async with self.lock:
            await self.apb.write(offset, value & 0xFFFFFFFF, error_expected=error_expected)

    async def read(self, name):
        if name not in REGISTERS:
            return await self.read_field(name)
        value = await self.read_raw(REGISTERS[name].offset)
        if name == "IRQ_STATUS" and self.events is not None:
            value |= self.events.shadow
        return value

    async def write(self, name, value):
        if name not in REGISTERS:
            await self.write_field(name, value)
            return
        if name == "CTRL":
            self._enable_change(value >> FIELDS["ENABLE"][1] & 1)
        self.model.write(name, value)
        if name == "IRQ_STATUS" and self.events is not None:
            self.events.shadow &= ~value
        await self.write_raw(REGISTERS[name].offset, value)

    async def read_field(self, name):
        if name in EVENTS:
            if self.events is None:
                raise AssertionError(f"node {self.index}: {name} is an interrupt event; "
                                     "call count_events() before the events to count")
            return (await self.events.settle())[name]
        register, low, width = FIELDS[name]
        return (await self.read(register) >> low) & ((1 << width) - 1)

    def _enable_change(self, enable):
        """Record an enable that follows a disable or reset by less than ROOT_TIMEOUT."""
        edge = self.last_edge()
        if self.model.values["ENABLE"] and not enable:
            self.quiet_from = edge
        elif enable and not self.model.values["ENABLE"] and self.quiet_from is not None:
            quiet = edge - self.quiet_from
            limit = self.model.values["ROOT_TIMEOUT"] * TIMER_UNIT_TICKS
            if quiet < limit:
                self.env.air.breach(self, edge, f"enabled {quiet} cycles after a disable or reset, "
                                                f"within ROOT_TIMEOUT ({limit} ticks)")
        if enable:
            self.was_enabled = True

    def count_events(self, names=EVENTS, period=EVENT_POLL_CYCLES):
        """Start the host's event counting on this node; returns the EventCounter."""
        if self.events is None:
            self.events = EventCounter(self, names, period).start()
        return self.events

    async def event_counts(self):
        """Counts of every counted event, after one more poll."""
        return await self.events.settle()

    async def write_field(self, name, value):
        register, low, width = FIELDS[name]
        mask = ((1 << width) - 1) << low
        await self.write(register, (self.model.values[register] & ~mask) | place(name, value))

    async def snapshot(self):
        async with self.lock:
            nt_lo = int(await self.apb.read(REGISTERS["NT_LO"].offset))
            t = now_fs()
            edge = self.edge_at(t) + 1
            if t - self.edge_time(edge - 1) != self.tick_fs // 2:
                raise AssertionError("NT_LO read did not return at the falling edge of its access phase")
            nt_hi = int(await self.apb.read(REGISTERS["NT_HI"].offset))
            local_lo = int(await self.apb.read(REGISTERS["LOCAL_LO"].offset))
            local_hi = int(await self.apb.read(REGISTERS["LOCAL_HI"].offset))
        return Snapshot(edge, self.edge_time(edge), (nt_hi << 32) | nt_lo, ((local_hi & 0xFFFF) << 32) | local_lo)

    async def configure(self, node_id=None, template=None, tx_latency=None, rx_latency=None,
                        hop_comp=None, sync_period=None, root_timeout=None, backoff=None,
                        hop_limit=None, irq_enable=None, **registers):
        """Write the given settings, each register once.

        backoff is (unit, exp, max_retries). sync_period and root_timeout are
        in ticks and are written as timer_units(ticks), that is rounded up to
        whole 256-tick units. Other keywords name a register or a field, with
        the value as the field holds it (SYNC_PERIOD=20 is 20 units).
        """
        fields = {
            "NODE_ID": node_id,
            "HOP_LIMIT": hop_limit,
        }
        values = {
            "TX_LATENCY": tx_latency,
            "RX_LATENCY": rx_latency,
            "HOP_COMP": hop_comp,
            "SYNC_PERIOD": None if sync_period is None else timer_units(sync_period),
            "ROOT_TIMEOUT": None if root_timeout is None else timer_units(root_timeout),
            "IRQ_ENABLE": irq_enable,
        }
        if backoff is not None:
            fields["BACKOFF_UNIT"], fields["BACKOFF_EXP"], fields["MAX_RETRIES"] = backoff
        if template is not None:
            values.update(template.register_words())
        for name, value in registers.items():
            if name in FIELDS:
                fields[name] = value
            else:
                values[name] = value

        # merge the fields into their registers
        words = {name: value for name, value in values.items() if value is not None}
        for name, value in fields.items():
            if value is None:
                continue
            register, low, width = FIELDS[name]
            mask = ((1 << width) - 1) << low
            word = words.get(register, self.model.values[register])
            words[register] = (word & ~mask) | place(name, value)
        for register in REGISTERS:
            if register in words:
                await self.write(register, words.pop(register))
        if words:
            raise KeyError(f"not registers or fields: {sorted(words)}")

    def template(self):
        values = self.model.values
        return Template.from_registers([values[f"TMPL{k}"] for k in range(4)], values["TMPL_CFG"])

    async def enable(self, root_eligible=False):
        control = self.model.values["CTRL"] & ~(place("ENABLE", 1) | place("ROOT_ELIGIBLE", 1))
        await self.write("CTRL", control | place("ENABLE", 1) | place("ROOT_ELIGIBLE", int(root_eligible)))

    async def disable(self):
        await self.write("CTRL", self.model.values["CTRL"] & ~1)

    async def relock(self):
        await self.write("CTRL", self.model.values["CTRL"] | 4)


class Air:
    """Connectivity, propagation and faults between the nodes' radios."""

    def __init__(self, env):
        self.env = env
        self.links = set()
        self.loss = {}
        self.corrupt_rate = {}
        self.one_shot_drop = set()
        self.one_shot_corrupt = {}
        self.frames = []
        self.injected = []
        self.rx_latency_override = {}
        self.rng = random.Random(env.seed + 7)
        self._next_id = 0

        # SFD noise from the environment, on its own generator so that loss and
        # corruption draws stay the same with and without noise
        self.sfd_noise_ns = float(os.environ.get(SFD_NOISE_NS, "0") or 0)
        self.sfd_noise_seed = int(os.environ.get(SFD_NOISE_SEED, str(env.seed)))
        self.noise_rng = random.Random(self.sfd_noise_seed)
        self.noise_draws = []

        # copies and relays of sync frames by (node, root, seq, root restarts)
        self.first_copies = {}
        self.relays = {}
        self.root_restarts = {}
        self.breaches = {}

    def sfd_noise(self, rms_ns, seed=None):
        """Perturb every received SFD by Gaussian noise of rms_ns (0 turns it off)."""
        self.sfd_noise_ns = float(rms_ns)
        if seed is not None:
            self.sfd_noise_seed = seed
            self.noise_rng = random.Random(seed)

    def noise_margin(self):
        """RX latency (1/64 tick) to add so that a report 6 sigma early still follows its SFD."""
        if not self.sfd_noise_ns:
            return 0
        return -(-int(6 * self.sfd_noise_ns * 64 * 1e6) // NOMINAL_PERIOD_FS)

    def noise_rms_ns(self):
        """RMS of the noise drawn so far, in ns."""
        if not self.noise_draws:
            return 0.0
        return (sum(draw * draw for draw in self.noise_draws) / len(self.noise_draws)) ** 0.5 / 1e6

    def _draw_noise(self):
        if not self.sfd_noise_ns:
            return 0
        draw = round(self.noise_rng.gauss(0.0, self.sfd_noise_ns * 1e6))
        self.noise_draws.append(draw)
        return draw

    def connect(self, a, b, both=True):
        self.links.add((a, b))
        if both:
            self.links.add((b, a))

    def disconnect(self, a, b, both=True):
        self.links.discard((a, b))
        if both:
            self.links.discard((b, a))

    def link(self, a, b):
        return (a, b) in self.links

    def drop_next(self, a, b):
        self.one_shot_drop.add((a, b))

    def corrupt_next(self, a, b, byte_index, bit=0):
        self.one_shot_corrupt[(a, b)] = (byte_index, bit)

    def rx_latency(self, node):
        if node.index in self.rx_latency_override:
            return self.rx_latency_override[node.index]
        return node.model.values["RX_LATENCY"]

    def _delivery(self, receiver, sfd_fs, noise_fs=0):
        """SFD edge and phase word at a receiver; noise_fs moves the reported instant."""
        detect = sfd_fs + round(Fraction(self.rx_latency(receiver) * receiver.tick_fs, 64)) + noise_fs
        edge, edge_fs = first_edge_at_or_after(detect, receiver.first_edge_fs, receiver.tick_fs)
        phase = phase_word(edge_fs, detect, receiver.tick_fs)
        if edge - 1 <= receiver.last_edge():
            raise AssertionError(
                f"node {receiver.index}: SFD due at edge {edge} cannot be driven any more; "
                "raise the TX or RX latency"
            )
        return edge, phase

    def transmit(self, frame):
        """Called by a radio when it gives tx_start of an attempt that goes on air."""
        frame.frame_id = self._new_id()
        frame.faults = {}
        for receiver in self.env.nodes:
            a, b = frame.tx, receiver.index
            if a == b or (a, b) not in self.links:
                continue
            if (a, b) in self.one_shot_drop or self.rng.random() < self.loss.get((a, b), 0.0):
                self.one_shot_drop.discard((a, b))
                continue
            fault = self.one_shot_corrupt.pop((a, b), None)
            if fault is None and self.rng.random() < self.corrupt_rate.get((a, b), 0.0):
                fault = (self.rng.randrange(3, 20), self.rng.randrange(8))
            frame.faults[b] = fault
            edge, phase = self._delivery(receiver, frame.sfd_fs, self._draw_noise())
            receiver.rx.schedule(edge, sfd=True, phase=phase)
            receiver.rx.stream_sfd_edge[frame.frame_id] = edge
            frame.deliveries.append((b, edge, phase))

    def forward(self, frame, index, edge, byte):
        """Pass byte `index` of a frame, taken by the sender at `edge`, to every receiver."""
        sender = self.env.nodes[frame.tx]
        taken_fs = sender.edge_time(edge)
        is_phr = index == 0
        for receiver_index, _, _ in frame.deliveries:
            fault = frame.faults.get(receiver_index)
            value = byte
            if fault is not None and fault[0] == index:
                value ^= 1 << fault[1]
            self.env.nodes[receiver_index].rx.stream.append((frame.frame_id, taken_fs, value, is_phr))

    def completed(self, frame):
        self.frames.append(frame)

        # check copies and relays of sync frames
        sender = self.env.nodes[frame.tx]
        fields = sync_fields(frame.data, sender.model.values["TMPL_LEN"])
        if fields is None:
            return
        key = (fields.root, fields.seq, self.root_restarts.get(fields.root, 0))
        for index, _, _ in frame.deliveries:
            if frame.faults.get(index) is None:
                receiver = self.env.nodes[index]
                end = first_edge_at_or_after(sender.edge_time(frame.end_edge), receiver.first_edge_fs,
                                             receiver.tick_fs)[0] + 1
                self._copy(receiver, key, end, injected=False)
        if fields.hop > 0:
            self._relay(sender, key, frame)

    def root_restarted(self, root_id):
        """A root starts its sequence again (a reset of the node with that ID)."""
        self.root_restarts[root_id] = self.root_restarts.get(root_id, 0) + 1

    def breach(self, node, edge, text):
        """Record that the test broke a flood timing condition at a node."""
        self.breaches.setdefault(node.index, []).append((edge, text))
        node.log.warning("node %d: %s", node.index, text)

    def _copy(self, receiver, key, end, injected):
        """Check a copy of a sync frame against the bound on late copies."""
        if not receiver.model.values["ENABLE"]:
            return
        first = self.first_copies.setdefault((receiver.index,) + key, end)
        units = receiver.model.values["ROOT_TIMEOUT"]
        limit = max(0, units - 1) * TIMER_UNIT_TICKS
        if end - first <= limit:
            return
        text = (f"a copy of root {key[0]:#x} seq {key[1]} ended {end - first} cycles after the first copy, "
                f"later than ROOT_TIMEOUT ({units} units) allows")
        excused = any(edge >= first for edge, _ in self.breaches.get(receiver.index, []))
        self.breach(receiver, end, text)
        if not injected and not excused:
            raise AssertionError(f"air: node {receiver.index}: {text}")

    def _relay(self, sender, key, frame):
        """Check that a node completes one relay per root and sequence."""
        history = self.relays.setdefault((sender.index,) + key, [])
        if history:
            previous = history[-1].end_edge
            excuses = [text for edge, text in self.breaches.get(sender.index, [])
                       if previous <= edge <= frame.end_edge]
            what = (f"node {sender.index} completed a second relay of root {key[0]:#x} seq {key[1]} "
                    f"at edge {frame.end_edge}, the first at edge {previous}")
            if not excuses:
                raise AssertionError(f"air: {what}")
            sender.log.warning("%s, after the test broke a timing condition: %s", what, "; ".join(excuses))
        history.append(frame)

    async def wait_frame(self, tx=None, timeout_cycles=1_000_000):
        """Wait for the next frame completed by node tx (any node if None)."""
        seen = len(self.frames)
        node = self.env.nodes[tx if tx is not None else 0]
        deadline = node.current_edge + timeout_cycles
        while True:
            for frame in self.frames[seen:]:
                if tx is None or frame.tx == tx:
                    return frame
            seen = len(self.frames)
            if node.current_edge > deadline:
                raise AssertionError(f"no frame from node {tx} within {timeout_cycles} cycles")
            await node.cycles(1)

    def inject(self, receiver, air_bytes, sfd_fs, fault=None):
        """Deliver air_bytes (PHR first) from a virtual sender whose SFD is on air at sfd_fs.

        Returns (sfd_edge, phase, last_byte_edge).
        """
        edge, phase = self._delivery(receiver, sfd_fs, self._draw_noise())
        data = bytearray(air_bytes)
        if fault is not None:
            data[fault[0]] ^= 1 << fault[1]
        last = receiver.rx.send_frame(edge, bytes(data), phase)
        self.injected.append((receiver.index, sfd_fs, edge, phase, last))
        fields = sync_fields(bytes(data), receiver.model.values["TMPL_LEN"])
        if fields is not None:
            self._copy(receiver, (fields.root, fields.seq, self.root_restarts.get(fields.root, 0)), last,
                       injected=True)
        return edge, phase, last

    def _new_id(self):
        self._next_id += 1
        return self._next_id


class EventCounter:
    """Host software that counts interrupt events.

    It reads IRQ_STATUS every `period` cycles, counts each counted bit that
    it finds set and clears it by W1C. Two events of one kind less than
    about period + 6 cycles apart are counted once, so use it where events
    are spaced wider (one per received or sent frame is). Node.read of
    IRQ_STATUS still returns the bits it cleared until the test clears
    them. It writes IRQ_STATUS only, so the interrupt line shows the
    counted bits for a few cycles at most.
    """

    def __init__(self, node, names=EVENTS, period=EVENT_POLL_CYCLES):
        self.node = node
        self.names = tuple(names)
        self.mask = 0
        for name in self.names:
            self.mask |= 1 << IRQ[name]
        self.period = period
        self.counts = {name: 0 for name in self.names}
        self.shadow = 0
        self.polls = 0
        self.paused = 0
        self.busy = False
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def reset(self):
        self.counts = {name: 0 for name in self.names}
        self.shadow = 0

    async def pause(self):
        """Stop polling and wait for a poll in flight to end."""
        self.paused += 1
        while self.busy:
            await RisingEdge(self.node.clk)

    def resume(self):
        self.paused = max(0, self.paused - 1)

    async def poll(self):
        node = self.node
        self.busy = True
        try:
            status = await node.read_raw(REGISTERS["IRQ_STATUS"].offset)
            found = status & self.mask
            if found:
                await node.write_raw(REGISTERS["IRQ_STATUS"].offset, found)
                for name in self.names:
                    if found >> IRQ[name] & 1:
                        self.counts[name] += 1
                self.shadow |= found
            self.polls += 1
        finally:
            self.busy = False

    async def _run(self):
        while True:
            await self.node.cycles(self.period)
            if not self.paused and not self.node.in_reset:
                await self.poll()

    async def settle(self, cycles=8):
        """Counts after `cycles` more cycles and one more poll."""
        await self.node.cycles(cycles)
        await self.pause()
        try:
            if not self.node.in_reset:
                await self.poll()
        finally:
            self.resume()
        return dict(self.counts)

    async def stop(self):
        """End counting; the node then reads IRQ_STATUS directly again."""
        await self.pause()
        self.task.cancel()
        self.node.events = None


class PhaseAlarmHost:
    """Host software that answers PHASE_ALARM with a relock.

    It polls the interrupt line every 16 cycles, so PHASE_ALARM must be set
    in IRQ_ENABLE.
    """

    def __init__(self, node):
        self.node = node
        self.relocks = 0
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        node = self.node
        bit = 1 << IRQ["PHASE_ALARM"]
        while True:
            await node.cycles(16)
            if not node.irq_value:
                continue
            status = await node.read("IRQ_STATUS")
            if status & bit:
                await node.relock()
                await node.write("IRQ_STATUS", bit)
                self.relocks += 1
                node.log.info("node %d: phase alarm answered with a relock", node.index)


class TsuEnv:
    def __init__(self, dut, nodes=None, ppm=None, seed=0, watchdog_cycles=2_000_000):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        count = nodes if nodes is not None else len(dut.clk)
        ppm = list(ppm) if ppm is not None else [0] * count
        self.nodes = [
            Node(self, i, ppm[i], self.rng.randrange(1_000_000, 12_000_000))
            for i in range(count)
        ]
        self.air = Air(self)
        self.watchdog_cycles = watchdog_cycles
        self._tasks = []

    async def start(self):
        # hold instances without a Node in reset with a stopped clock
        dut = self.dut
        for i in range(len(dut.clk)):
            dut.clk[i].value = 0
            dut.psel[i].value = 0
            dut.penable[i].value = 0
            for name in ("radio_tsu_sfd", "radio_tsu_sfd_phase", "radio_tsu_rx_valid", "radio_tsu_rx_phr",
                         "radio_tsu_rx_data", "radio_tsu_tx_ready", "radio_tsu_tx_start",
                         "radio_tsu_cca_abort"):
                getattr(dut, name)[i].value = 0

        # give every instance a falling rst_n before its first clock edge,
        # because random initial state may start rst_n low with no edge to act on
        for i in range(len(dut.clk)):
            dut.rst_n[i].value = 1
        await Timer(1, unit="ps")
        for i in range(len(dut.clk)):
            dut.rst_n[i].value = 0
        for node in self.nodes:
            self._tasks.append(cocotb.start_soon(node._clock()))
            self._tasks.append(cocotb.start_soon(node._cycle_loop()))
        self._tasks.append(cocotb.start_soon(self._watchdog()))
        await self.reset_all()

    async def reset_all(self, cycles=4):
        tasks = [cocotb.start_soon(node.reset(cycles)) for node in self.nodes]
        return [await task for task in tasks]

    async def _watchdog(self):
        node = self.nodes[0]
        await Timer(node.tick_fs * self.watchdog_cycles, unit="fs")
        raise AssertionError(f"watchdog: test still running after {self.watchdog_cycles} cycles")

    async def cycles(self, count, node=0):
        await self.nodes[node].cycles(count)
