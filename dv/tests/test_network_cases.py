"""Flood protocol and network-time tests of cty_tsu on the multi-node harness."""

import sys
from collections import Counter
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402
from cocotb.triggers import gather  # noqa: E402
from cocotb_coverage.coverage import CoverPoint, coverage_db  # noqa: E402

from dv.model.flood import (  # noqa: E402
    APPLY_LATENCY,
    CLASSIFY_DELAY,
    POINTS_TO_PROMOTE,
    RELEASE_TO_VALID,
    ROOT_SYNC_TO_VALID,
    START_UP_STEPS,
    UNIT_TICKS,
    FloodConfig,
    FloodNode,
    NetworkModel,
    Role,
    Row,
    SyncFrame,
    TimebaseModel,
    compare_fires,
    draw_sequence,
    frame_ticks,
    local_diff,
)
from dv.model.frames import SyncFields, Template, air_bytes, rx_verdict, with_fcs  # noqa: E402
from dv.model.regmap import REGISTERS, irq_mask, place  # noqa: E402
from dv.model.timing import AIR_MASK, LOCAL_MASK  # noqa: E402
from dv.tb.env import AttemptPlan, PhaseAlarmHost, TsuEnv, interpolate_nt  # noqa: E402

# Simulation settings, timers in whole 256-tick units
SYNC_PERIOD = 20 * UNIT_TICKS
ROOT_TIMEOUT = 47 * UNIT_TICKS
BACKOFF_UNIT = 32
BACKOFF_EXP = 3
MAX_RETRIES = 2
HOP_LIMIT = 8
AGE_LIMIT = 4
TX_LATENCY = 200
RX_LATENCY = 130
HOP_COMP = 0
SHORT_LATENCY = 64
SHORT_SYNC_PERIOD = 4_600
TICK_NS = 12.5

# Targets
SINGLE_HOP_MEAN_ABS_NS = 15.0
SINGLE_HOP_MEAN_SIGNED_NS = 3.0
HOP_FOUR_NS = 60.0
PULSE_SKEW_TICKS = 1
SAMPLES = 64
SAMPLE_SPACING = 100

BACKOFF_WINDOW = ((1 << BACKOFF_EXP) - 1) * BACKOFF_UNIT
TIMEBASE_IRQ_DELAY = 2
TIMEOUT = {"timeout_time": 200, "timeout_unit": "ms"}


# Coverage
@CoverPoint("network.role_transition", xf=lambda old, new: (int(old), int(new)),
            bins=[(0, 1), (0, 2), (1, 2), (2, 1), (1, 0)])
def cover_role(old, new):
    pass


@CoverPoint("network.acceptance_row", xf=lambda row: row.value,
            bins=[row.value for row in Row])
def cover_row(row):
    pass


@CoverPoint("network.fit_outcome", xf=lambda kind: kind,
            bins=["step_unlocked", "step_lock", "slew", "alarm", "relock_step"])
def cover_fit(kind):
    pass


def report_coverage(dut):
    coverage_db.report_coverage(dut._log.info, bins=True)
    coverage_db.export_to_yaml("coverage.yml")


# Node status
class Status:
    def __init__(self, value):
        self.value = value
        self.locked = value & 1
        self.in_sync = (value >> 1) & 1
        self.role = (value >> 2) & 3
        self.points = (value >> 4) & 0xF
        self.hop = (value >> 8) & 0xFF
        self.root = value >> 16

    def __repr__(self):
        return (f"role={self.role} root={self.root:#06x} hop={self.hop} points={self.points} "
                f"locked={self.locked} in_sync={self.in_sync}")


async def status(node):
    return Status(await node.read("STATUS"))


async def counters(node):
    """Event counts of the host, which counts the event interrupt bits from the test's start."""
    counts = await node.event_counts()
    return dict(sync_accept=counts["SYNC_ACCEPT"], fcs_error=counts["FCS_ERROR"],
                tx_done=counts["TX_DONE"], cca_abort=counts["CCA_ABORT"],
                fit_drop=counts["FIT_DROP"], sync_drop=counts["SYNC_DROP"],
                radio_error=counts["RADIO_ERROR"])


class Quiet:
    """Holds the host's event polls off, so that the test can drive APB cycle by cycle."""

    def __init__(self, node):
        self.node = node

    async def __aenter__(self):
        if self.node.events is not None:
            await self.node.events.pause()
        assert not self.node.lock.locked(), f"node {self.node.index}: APB master busy"
        return self.node

    async def __aexit__(self, *exc):
        if self.node.events is not None:
            self.node.events.resume()


# Edge recorder for the irq and pulse outputs
class Outputs:
    def __init__(self, node):
        self.node = node
        self.irq_rises = []
        self.pulse_rises = []
        self._irq = 0
        self._pulse = 0
        node.on_edge.append(self._sample)

    def _sample(self, node, edge):
        if node.irq_value and not self._irq:
            self.irq_rises.append(edge)
        if node.pulse_value and not self._pulse:
            self.pulse_rises.append(edge)
        self._irq, self._pulse = node.irq_value, node.pulse_value


# Deferred checks
class Findings:
    """Collects exact-cycle mismatches so that the rest of a test still runs."""

    def __init__(self, log):
        self.log = log
        self.items = []

    def expect(self, condition, text):
        if not condition:
            self.log.error("MISMATCH %s", text)
            self.items.append(text)

    def event_at(self, rises, apply, what):
        """One irq rise for a fit applied at edge apply, TIMEBASE_IRQ_DELAY cycles later."""
        assert len(rises) == 1, f"{what}: irq rises at {rises}, expected one after edge {apply}"
        assert apply < rises[0] <= apply + 4, f"{what}: irq rise at {rises[0]}, fit at {apply}"
        self.expect(rises[0] == apply + TIMEBASE_IRQ_DELAY,
                    f"{what}: irq rose {rises[0] - apply} cycles after the apply cycle, "
                    f"expected {TIMEBASE_IRQ_DELAY}")

    def done(self):
        assert not self.items, "; ".join(self.items)


# Setup
def template_for(address):
    return Template.default(src=address)


def flood_config(node_id, eligible=False, **overrides):
    values = dict(node_id=node_id, root_eligible=eligible, sync_period=SYNC_PERIOD,
                  root_timeout=ROOT_TIMEOUT, backoff_unit=BACKOFF_UNIT, backoff_exp=BACKOFF_EXP,
                  max_retries=MAX_RETRIES, hop_limit=HOP_LIMIT, hop_comp=HOP_COMP)
    values.update(overrides)
    cfg = FloodConfig(**values)
    assert cfg.timers_whole(), "SYNC_PERIOD and ROOT_TIMEOUT must be whole units"
    assert cfg.copy_rule_holds(frame_ticks(template_for(node_id).length, TX_LATENCY)), (
        "ROOT_TIMEOUT too short for the late copies of the test topologies")
    return cfg


class Collisions:
    """Drops the later of two frames that overlap at one receiver, as a capturing receiver would.

    The air model stops on two SFDs in one cycle at a receiver, and sibling relays
    with equal backoff draws still leave in the same cycle.
    """

    def __init__(self, env, window=40):
        self.env = env
        self.window = window
        self.busy = {}
        self.dropped = []
        self._transmit = env.air.transmit
        env.air.transmit = self.transmit

    def transmit(self, frame):
        air = self.env.air
        for receiver in self.env.nodes:
            a, b = frame.tx, receiver.index
            if a == b or not air.link(a, b):
                continue
            edge, _ = air._delivery(receiver, frame.sfd_fs)
            last = self.busy.get(b)
            if last is not None and abs(edge - last) < self.window:
                air.drop_next(a, b)
                self.dropped.append((a, b, edge))
                receiver.log.info("air: frame from node %d lost at node %d by collision", a, b)
        self._transmit(frame)
        for b, edge, _ in frame.deliveries:
            self.busy[b] = edge


async def start_env(dut, seed, ppm, watchdog_cycles):
    env = TsuEnv(dut, nodes=len(ppm), ppm=ppm, seed=seed, watchdog_cycles=watchdog_cycles)
    env.collisions = Collisions(env)
    await env.start()
    for node in env.nodes:
        node.count_events()
    dut._log.info("seed %d, clocks at %s ppm", seed, ", ".join(f"{value:+.1f}" for value in ppm))
    return env


async def configure(node, cfg, tx_latency=TX_LATENCY, rx_latency=RX_LATENCY, irq_enable=0,
                    **registers):
    await node.configure(node_id=cfg.node_id, template=template_for(cfg.node_id),
                         tx_latency=tx_latency, rx_latency=rx_latency, hop_comp=cfg.hop_comp,
                         sync_period=cfg.sync_period, root_timeout=cfg.root_timeout,
                         backoff=(cfg.backoff_unit, cfg.backoff_exp, cfg.max_retries),
                         hop_limit=cfg.hop_limit, irq_enable=irq_enable, AGE_LIMIT=AGE_LIMIT,
                         **registers)


async def configure_all(env, configs, **kwargs):
    tasks = [cocotb.start_soon(configure(node, cfg, **kwargs))
             for node, cfg in zip(env.nodes, configs)]
    await gather(*tasks)


async def enable_at(node, cfg, lead=4):
    """Set CTRL.ENABLE with an access phase at a known edge; returns the edge that ends cycle E.

    E is the first cycle in which the register holds the enable.
    """
    control = node.model.values["CTRL"] & ~(place("ENABLE", 1) | place("ROOT_ELIGIBLE", 1))
    value = control | place("ENABLE", 1) | place("ROOT_ELIGIBLE", int(cfg.root_eligible))
    async with Quiet(node):
        await node.wait_edge(node.last_edge() + lead)
        access = node.last_edge() + 2
        node.model.write("CTRL", value)
        _, error = await node.apb_direct(REGISTERS["CTRL"].offset, write=True, data=value)
    assert not error, "PSLVERR on CTRL"
    return access + 1


async def enable_all(env, configs, indices=None):
    """Start the CTRL writes of every node at the same instant."""
    indices = range(len(configs)) if indices is None else indices
    tasks = [cocotb.start_soon(env.nodes[i].enable(root_eligible=configs[i].root_eligible))
             for i in indices]
    await gather(*tasks)


def line(env, count):
    for i in range(count - 1):
        env.air.connect(i, i + 1)


def mesh(env, count):
    for i in range(count):
        for j in range(i + 1, count):
            env.air.connect(i, j)


async def wait_ticks(env, ticks, node=0):
    await env.nodes[node].cycles(ticks)


# Air frames
def decode(frame, template):
    verdict = rx_verdict(template, frame.data[0], frame.data[1:], hop_limit=256)
    return verdict.fields if verdict.is_sync else None


def sync_frames(env, configs, tx=None, since_edge=None):
    """(frame, fields) of every completed sync frame on air."""
    result = []
    for frame in env.air.frames:
        if tx is not None and frame.tx != tx:
            continue
        if since_edge is not None and frame.start_edge < since_edge:
            continue
        fields = decode(frame, template_for(configs[frame.tx].node_id))
        if fields is not None:
            result.append((frame, fields))
    return result


def check_one_relay_per_sequence(env, configs, restarts=()):
    """Every node completes at most one frame per (root, sequence) between root restarts (fs)."""
    for i in range(len(env.nodes)):
        seen = Counter((fields.root, fields.seq, sum(frame.sfd_fs > t for t in restarts))
                       for frame, fields in sync_frames(env, configs, tx=i))
        repeated = {key: count for key, count in seen.items() if count > 1}
        assert not repeated, f"node {i} sent a sequence more than once: {repeated}"


def last_byte_edge(node, sfd_edge):
    """Edge of the last PSDU byte of the frame whose SFD was driven at sfd_edge."""
    remaining = None
    for edge, cycle in node.rx.log:
        if edge <= sfd_edge:
            continue
        if cycle.sfd and remaining is not None and remaining > 0:
            return None
        if cycle.valid:
            if remaining is None:
                if not cycle.phr:
                    continue
                remaining = cycle.data & 0x7F
            else:
                remaining -= 1
            if remaining == 0:
                return edge
    return None


def check_relays_after_fit(env, configs, log):
    """A relay is offered only after its own point's fit could have applied, and only after lock.

    The first relay must carry the second or a later sequence the node received.
    """
    for i, node in enumerate(env.nodes):
        received = {}
        for frame in env.air.frames:
            for receiver, sfd_edge, _ in frame.deliveries:
                if receiver != i or frame.faults.get(i) is not None:
                    continue
                fields = decode(frame, template_for(configs[frame.tx].node_id))
                if fields is None:
                    continue
                last = last_byte_edge(node, sfd_edge)
                if last is not None:
                    received.setdefault((fields.root, fields.seq), last)
        order = sorted(received.items(), key=lambda item: item[1])
        relays = [(frame, fields) for frame, fields in sync_frames(env, configs, tx=i)
                  if fields.hop > 0]
        for frame, fields in relays:
            key = (fields.root, fields.seq)
            assert key in received, f"node {i} relayed root {key[0]:#x} seq {key[1]} it never received"
            first_valid = frame.attempt.first_edge
            earliest = received[key] + APPLY_LATENCY
            assert first_valid > earliest, (
                f"node {i} offered the relay of seq {fields.seq} at edge {first_valid}, "
                f"before its fit at edge {earliest}")
        if relays:
            first = relays[0][1]
            rank = [key for key, _ in order if key[0] == first.root].index((first.root, first.seq))
            assert rank >= 1, f"node {i} relayed seq {first.seq}, its first point from that root"
            log.info("node %d: first relay carries seq %d, point %d from root %#x",
                     i, first.seq, rank + 1, first.root)


async def replay_counters(env, configs, log, enabled=None):
    """Replay every delivered sync frame through each node's model and compare the counters.

    Every link is cut first and frames in flight are let finish, so the air log is complete.
    A corrupted delivery counts as an FCS error and every completed frame as TX_DONE.
    Deliveries with their SFD at or before a node's edge in enabled are left out, and so
    are the node's own frames and aborts that began at or before it.
    """
    enabled = enabled or {}
    for a, b in list(env.air.links):
        env.air.disconnect(a, b)
    await wait_ticks(env, 300)
    models = []
    for i, node in enumerate(env.nodes):
        mapping = await local_map(node)
        arrivals = []
        corrupted = 0
        for frame in env.air.frames:
            for receiver, sfd_edge, _ in frame.deliveries:
                if receiver != i or sfd_edge <= enabled.get(i, -1):
                    continue
                if frame.faults.get(i) is not None:
                    corrupted += 1
                    continue
                fields = decode(frame, template_for(configs[frame.tx].node_id))
                last = last_byte_edge(node, sfd_edge)
                if fields is not None and last is not None:
                    arrivals.append((last, fields))
        arrivals.sort(key=lambda item: item[0])
        model = FloodNode(configs[i])
        first = mapping.local(arrivals[0][0]) if arrivals else 0
        model.enable(first - START_UP_STEPS - 8)
        for last, fields in arrivals:
            local = mapping.local(last)
            decision = model.receive_frame(local, frame_model(fields))
            cover_row(decision.row)
        seen = await counters(node)
        got = (seen["sync_accept"], seen["sync_drop"])
        wanted = (model.counters.sync_accept, model.counters.sync_drop)
        rows = Counter(decision.row.value for _, _, decision in model.decisions)
        log.info("node %d: SYNC_ACCEPT, SYNC_DROP %s, model %s, rows %s", i, got, wanted, dict(rows))
        assert got == wanted, f"node {i}: SYNC_ACCEPT, SYNC_DROP {got}, model {wanted}"
        since = enabled.get(i, -1)
        sent = sum(1 for frame in env.air.frames if frame.tx == i and frame.start_edge > since)
        aborts = sum(1 for attempt in node.radio.attempts if attempt.aborted and attempt.first_edge > since)
        got = (seen["fcs_error"], seen["tx_done"], seen["cca_abort"])
        wanted = (corrupted, sent, aborts)
        log.info("node %d: FCS_ERROR, TX_DONE, CCA_ABORT %s, air log %s", i, got, wanted)
        assert got == wanted, f"node {i}: FCS_ERROR, TX_DONE, CCA_ABORT {got}, air log {wanted}"
        models.append(model)
    return models


# Time measurement
async def snapshot_pairs(env, a, b, count, spacing):
    """Snapshots of two nodes taken together, count + 1 times."""
    snaps = ([], [])
    for _ in range(count + 1):
        task_a = cocotb.start_soon(env.nodes[a].snapshot())
        task_b = cocotb.start_soon(env.nodes[b].snapshot())
        snaps[0].append(await task_a)
        snaps[1].append(await task_b)
        await env.nodes[a].cycles(spacing)
    return snaps


def compare_snapshots(snaps_a, snaps_b):
    """Errors b - a in ns at count instants between the snapshot pairs."""
    errors = []
    for k in range(len(snaps_a) - 1):
        low = max(snaps_a[k].time_fs, snaps_b[k].time_fs)
        high = min(snaps_a[k + 1].time_fs, snaps_b[k + 1].time_fs)
        instant = (low + high) // 2
        diff = interpolate_nt(snaps_b, instant) - interpolate_nt(snaps_a, instant)
        errors.append(float(diff) * TICK_NS)
    return errors


def nt_ticks(snap):
    return Fraction(snap.nt, 1 << 16)


def sender_error(snap, sender):
    """Network time of a snapshot minus a virtual sender's time, in ticks, over the 48-bit wrap."""
    diff = (Fraction(snap.nt, 1 << 16) - sender.time_at(snap.time_fs)) % (1 << 48)
    return diff - (1 << 48) if diff >= 1 << 47 else diff


class Monotonic:
    """Samples a node's network time and STATUS.LOCKED and checks that NT never falls while locked."""

    def __init__(self, env, index, spacing=3000, host=None):
        self.env = env
        self.node = env.nodes[index]
        self.index = index
        self.spacing = spacing
        self.host = host
        self.samples = 0
        self.falls = []
        self.task = cocotb.start_soon(self._run())

    def relocks(self):
        return self.host.relocks if self.host else 0

    async def _run(self):
        previous = None
        while True:
            relocks = self.relocks()
            before = await status(self.node)
            snap = await self.node.snapshot()
            after = await status(self.node)
            locked = before.locked and after.locked and self.relocks() == relocks
            if previous is not None and locked and previous[1] and previous[2] == relocks:
                delta = (snap.nt - previous[0].nt) & AIR_MASK
                if delta >= 1 << 63:
                    self.falls.append((previous[0], snap))
            previous = (snap, locked, self.relocks())
            self.samples += 1
            await self.node.cycles(self.spacing)

    def stop(self):
        self.task.cancel()
        assert not self.falls, f"node {self.index}: network time fell while locked: {self.falls[:2]}"


class RoleWatch:
    """Polls STATUS.ROLE of every node and records the transitions."""

    def __init__(self, env, spacing=2000):
        self.env = env
        self.spacing = spacing
        self.roles = [None] * len(env.nodes)
        self.transitions = []
        self.tasks = [cocotb.start_soon(self._run(i)) for i in range(len(env.nodes))]

    async def _run(self, index):
        node = self.env.nodes[index]
        while True:
            role = (await status(node)).role
            old = self.roles[index]
            if old is not None and role != old:
                self.transitions.append((index, node.current_edge, old, role))
                cover_role(old, role)
                node.log.info("node %d: role %d -> %d at edge %d", index, old, role,
                              node.current_edge)
            self.roles[index] = role
            await node.cycles(self.spacing)

    def stop(self):
        for task in self.tasks:
            task.cancel()


async def wait_for(node, predicate, limit, step=1000, what="condition"):
    """Poll STATUS until predicate(status) holds; returns the status."""
    waited = 0
    while True:
        current = await status(node)
        if predicate(current):
            return current
        assert waited < limit, f"node {node.index}: {what} not reached in {limit} cycles ({current})"
        await node.cycles(step)
        waited += step


# Virtual senders for directed tests
class VirtualRoot:
    """An ideal 80 MHz sender whose network time is its own sim time."""

    def __init__(self, env, root_id, address=None, offset_ticks=0, template=None):
        self.env = env
        self.root_id = root_id
        self.address = root_id if address is None else address
        self.offset_ticks = Fraction(offset_ticks)
        self.template = template or template_for(self.address)
        self.seq = 0

    def time_at(self, t_fs):
        return Fraction(t_fs, 12_500_000) + self.offset_ticks

    def psdu(self, fields):
        header = bytearray(self.template.padded()[: self.template.length])
        header[2] = fields.seq & 0xFF
        offset = self.template.src_offset
        header[offset: offset + 2] = (fields.src & 0xFFFF).to_bytes(2, "little")
        return with_fcs(bytes(header) + fields.payload())

    def send(self, receiver, seq=None, hop=0, root=None, src=None, time_error_ticks=0, lead=12,
             corr=0):
        """Inject a sync frame; returns (fields, sfd_edge, last_edge) at the receiver."""
        node = self.env.nodes[receiver]
        if seq is None:
            self.seq = (self.seq + 1) & 0xFFFF
            seq = self.seq
        sfd_fs = node.edge_time(node.last_edge() + lead)
        time = self.time_at(sfd_fs) + Fraction(time_error_ticks)
        fields = SyncFields(root=self.root_id if root is None else root, seq=seq, hop=hop,
                            time=round(time * (1 << 16)) & AIR_MASK, corr=corr,
                            src=self.address if src is None else src)
        sfd_edge, phase, last_edge = self.env.air.inject(node, air_bytes(self.psdu(fields)), sfd_fs)
        self.last_sfd = (sfd_edge, phase)
        return fields, sfd_edge, last_edge


class LocalMap:
    """Maps edges of one node to its local time through a snapshot."""

    def __init__(self, node, snap):
        self.node = node
        self.snap = snap

    def local(self, edge):
        return self.node.local_at(edge, self.snap)

    def edge(self, local):
        return self.node.edge_of_local(local, self.snap)


async def local_map(node):
    return LocalMap(node, await node.snapshot())


def frame_model(fields):
    return SyncFrame(src=fields.src, root=fields.root, seq=fields.seq, hop=fields.hop,
                     time=fields.time, corr=fields.corr)


class DirectedNode:
    """A DUT node fed by virtual senders, with its flood model alongside."""

    def __init__(self, env, index, cfg, mapping):
        self.env = env
        self.node = env.nodes[index]
        self.index = index
        self.model = FloodNode(cfg)
        self.map = mapping
        self.role = None
        self.model.enable(mapping.local(self.node.current_edge))

    def stamp(self, sender):
        """RX stamp (1/64 tick) of the sender's last frame at this node."""
        sfd_edge, phase = sender.last_sfd
        return (self.map.local(sfd_edge) * 64 - phase - self.node.model.values["RX_LATENCY"]) \
            & ((1 << 54) - 1)

    async def deliver(self, sender, **kwargs):
        fields, sfd_edge, last_edge = sender.send(self.index, **kwargs)
        await self.node.wait_edge(last_edge + 4)
        last_local = self.map.local(last_edge)
        decision = self.model.receive_frame(last_local, frame_model(fields))
        cover_row(decision.row)
        self.node.log.info("node %d: seq %d root %#x hop %d from %#x -> %s", self.index, fields.seq,
                           fields.root, fields.hop, fields.src, decision.row.value)
        return fields, last_edge, decision

    def now_local(self):
        return self.map.local(self.node.current_edge)

    def release(self, seq):
        """Local time at which the model ends the backoff of the newest relay of seq."""
        ends = [end for relay_seq, _, end in self.model.backoffs if relay_seq == seq]
        return ends[-1] if ends else None

    def pending_backoff(self):
        """Backoff in ticks of the model's pending relay, 0 without one."""
        relay = self.model.relay
        return relay.backoff if relay is not None and not relay.committed else 0

    async def relock(self):
        await self.node.relock()
        self.model.advance(self.now_local())
        self.model.relock()

    def step_edges(self):
        """Edges at which the model's fits stepped the network time."""
        return [self.map.edge(at) for at, outcome, _, _ in self.model.fit_events if outcome == "step"]

    async def check_status(self, what=""):
        current = await status(self.node)
        if self.role is not None and current.role != self.role:
            cover_role(self.role, current.role)
        self.role = current.role
        self.model.advance(self.now_local())
        expected = self.model.expected_status()
        seen = dict(role=current.role, root=current.root, hop=current.hop,
                    table_points=current.points, locked=current.locked)
        wanted = {key: expected[key] for key in seen}
        assert seen == wanted, f"{what}: STATUS {seen}, model {wanted}"
        return current

    async def check_counters(self, what=""):
        seen = await counters(self.node)
        wanted = dict(sync_accept=self.model.counters.sync_accept,
                      sync_drop=self.model.counters.sync_drop)
        got = {key: seen[key] for key in wanted}
        assert got == wanted, f"{what}: counters {got}, model {wanted}"


def apply_edge(mapping, last_edge):
    """Edge of the cycle in which the fit of the frame ending at last_edge applies."""
    return mapping.edge(mapping.local(last_edge) + APPLY_LATENCY)


async def clear_irq(node, *names):
    await node.write("IRQ_STATUS", irq_mask(*names))


async def directed_setup(dut, seed, ppm=-35.0, irq_names=("TIME_STEP",), node_id=0x40,
                         eligible=False, **registers):
    env = await start_env(dut, seed, [ppm], watchdog_cycles=600_000)
    cfg = flood_config(node_id, eligible=eligible)
    node = env.nodes[0]
    await configure(node, cfg, irq_enable=irq_mask(*irq_names), **registers)
    await node.enable(root_eligible=eligible)
    mapping = await local_map(node)
    return env, cfg, node, mapping


async def next_attempt(node, count, limit):
    """The TX attempt after the first count ones, or None if none is offered within limit cycles."""
    for _ in range(limit):
        if len(node.radio.attempts) > count:
            return node.radio.attempts[count]
        await node.cycles(1)
    return None


class TxFollower:
    """Feeds a directed node's TX attempts to its model.

    For every attempt it records the first valid edge minus the model's release
    of that request, in local ticks. A relay is released at the end of the backoff
    that starts at its fit, a retry at the end of the backoff that starts at the
    abort, and the first sync of a new root in the cycle in which it becomes root.
    """

    def __init__(self, target):
        self.target = target
        self.offsets = []
        self.open = []
        self.seen = len(target.node.radio.attempts)
        self.task = cocotb.start_soon(self._run())

    def local(self, edge):
        return self.target.map.local(edge)

    async def _run(self):
        node = self.target.node
        model = self.target.model
        while True:
            await node.cycles(1)
            for attempt, relay in list(self.open):
                if attempt.aborted:
                    model.cca_abort(self.local(attempt.abort_edge))
                elif attempt.completed:
                    model.tx_done(self.local(attempt.end_edge), relay)
                else:
                    continue
                self.open.remove((attempt, relay))
            while self.seen < len(node.radio.attempts):
                attempt = node.radio.attempts[self.seen]
                self.seen += 1
                first = self.local(attempt.first_edge)
                model.advance(first)
                relay = model.relay
                if relay is None and model.role == Role.ROOT:
                    relay = model.start_root_sync(model.next_sync_at, model.seq)
                    relay.attempts = -1
                if relay is None or relay.backoff_until is None:
                    self.offsets.append(("unexpected", None, None))
                    node.log.error("node %d: TX attempt at edge %d that the model did not release",
                                   node.index, attempt.first_edge)
                    continue
                kind = "root" if relay.attempts < 0 else "retry" if relay.attempts else "relay"
                if relay.attempts < 0:
                    relay.attempts = 0
                offset = local_diff(first, relay.backoff_until)
                self.offsets.append((kind, relay.seq, offset))
                node.log.info("node %d: %s of seq %d offered %d ticks after its model release",
                              node.index, kind, relay.seq, offset)
                model.commit(relay)
                self.open.append((attempt, relay))

    def stop(self):
        self.task.cancel()

    def check(self, findings, kinds=("relay", "retry")):
        """Every release of the given kinds, and every root sync request, reaches the radio on time."""
        delays = {offset for kind, _, offset in self.offsets if kind in kinds}
        roots = {offset for kind, _, offset in self.offsets if kind == "root"}
        findings.expect(not any(kind == "unexpected" for kind, _, _ in self.offsets),
                        "a TX attempt without a released request in the model")
        findings.expect(delays == {RELEASE_TO_VALID},
                        f"release to first valid delays {sorted(delays)} ({self.offsets}), "
                        f"expected {RELEASE_TO_VALID}")
        findings.expect(roots <= {ROOT_SYNC_TO_VALID},
                        f"root sync request to first valid delays {sorted(roots)}, "
                        f"expected {ROOT_SYNC_TO_VALID}")
        return delays


# Tests
async def run_cold_start(dut, ids, seed):
    ppm = [23.0, -71.0, 140.0][: len(ids)]
    env = await start_env(dut, seed, ppm, watchdog_cycles=ROOT_TIMEOUT + 26 * SYNC_PERIOD)
    configs = [flood_config(node_id, eligible=True) for node_id in ids]
    mesh(env, len(ids))
    await configure_all(env, configs)
    watch = RoleWatch(env)
    await enable_all(env, configs)
    dut._log.info("enabled %d root-eligible nodes together, ids %s", len(ids), [hex(i) for i in ids])

    # Wait for the election and any promotion of the lowest ID
    model = NetworkModel(configs, [[i != j for j in range(len(ids))] for i in range(len(ids))])
    winner = model.expected_root(range(len(ids)))
    settle = ROOT_TIMEOUT + BACKOFF_WINDOW + 12 * SYNC_PERIOD
    await wait_for(env.nodes[winner], lambda s: s.role == Role.ROOT, settle, step=4000,
                   what="lowest ID as root")
    await wait_ticks(env, 2 * SYNC_PERIOD)
    mark = env.nodes[0].current_edge

    # Check one root and every follower at its model hop
    await wait_ticks(env, 2 * SYNC_PERIOD)
    hops = model.reached(winner)
    watch.stop()
    states = [await status(node) for node in env.nodes]
    for i, state in enumerate(states):
        dut._log.info("node %d (id %#x): %s", i, ids[i], state)
    roots = [i for i, state in enumerate(states) if state.role == Role.ROOT]
    assert roots == [winner], f"roots {roots}, expected only node {winner}"
    for i, state in enumerate(states):
        if i != winner:
            assert (state.role, state.root, state.hop) == (Role.FOLLOWER, ids[winner], hops[i]), (
                f"node {i}: {state}")
            assert state.locked and state.in_sync, f"node {i} not in sync: {state}"
    senders = {frame.tx for frame, fields in sync_frames(env, configs, since_edge=mark)
               if fields.hop == 0}
    assert senders == {winner}, f"hop-0 senders after settling: {senders}"
    check_one_relay_per_sequence(env, configs)
    dut._log.info("role transitions: %s", watch.transitions)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_cold_start_two(dut):
    await run_cold_start(dut, [0x0030, 0x0012], seed=11)


@cocotb.test(**TIMEOUT)
async def test_cold_start_three(dut):
    await run_cold_start(dut, [0x0051, 0x0017, 0x0033], seed=12)


@cocotb.test(**TIMEOUT)
async def test_relay_after_lock(dut):
    """Zero backoff, short latency, chain of three from power-up."""
    env = await start_env(dut, 21, [0.0, 95.0, -120.0],
                          watchdog_cycles=ROOT_TIMEOUT + 14 * SYNC_PERIOD)
    configs = [flood_config(0x0002, eligible=True, backoff_exp=0),
               flood_config(0x0020, backoff_exp=0), flood_config(0x0030, backoff_exp=0)]
    line(env, 3)
    await configure_all(env, configs, tx_latency=SHORT_LATENCY, rx_latency=SHORT_LATENCY)
    await enable_all(env, configs)

    # Run until the end of the chain is locked
    await wait_for(env.nodes[2], lambda s: s.locked, ROOT_TIMEOUT + 10 * SYNC_PERIOD, step=2000,
                   what="lock at hop 2")
    await wait_ticks(env, 2 * SYNC_PERIOD)

    # Check relay timing and the first relayed sequence
    check_relays_after_fit(env, configs, dut._log)
    check_one_relay_per_sequence(env, configs)
    first_relays = {}
    for frame, fields in sync_frames(env, configs):
        first_relays.setdefault(frame.tx, fields)
    assert 1 in first_relays, "node 1 never relayed"
    for i in (1, 2):
        state = await status(env.nodes[i])
        assert state.locked and state.in_sync and state.hop == i, f"node {i}: {state}"

    # Check that hop 2 tracks the root to a tick
    snaps = await snapshot_pairs(env, 0, 2, 8, 500)
    errors = compare_snapshots(*snaps)
    worst = max(abs(e) for e in errors)
    dut._log.info("hop 2 worst error %.2f ns after a zero-backoff start", worst)
    assert worst < 2 * HOP_FOUR_NS, f"hop 2 error {worst:.1f} ns"
    await replay_counters(env, configs, dut._log)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_two_parents(dut):
    """The same sequence from two senders: one point, one relay, parent to the lower hop."""
    env, cfg, node, mapping = await directed_setup(dut, 31, irq_names=("SYNC_ACCEPT",))
    target = DirectedNode(env, 0, cfg, mapping)
    far = VirtualRoot(env, 0x0005, address=0x0101)
    near = VirtualRoot(env, 0x0005, address=0x0102)
    corrections = {far: 0x0003_2000, near: 0x0001_0800}
    carried = {}

    # Lock on frames from the far sender at hop 3
    for _ in range(3):
        fields, _, decision = await target.deliver(far, hop=3, corr=corrections[far])
        carried[fields.seq] = (decision.relay_hop, corrections[far])
        await node.cycles(SYNC_PERIOD)
    await target.check_status("after three points at hop 3")
    assert (await status(node)).locked, "not locked after three points"

    async def both(first, first_hop, second, second_hop, rows):
        seq = (far.seq + 1) & 0xFFFF
        far.seq = near.seq = seq
        points_before = (await status(node)).points
        _, _, decision_first = await target.deliver(first, seq=seq, hop=first_hop,
                                                    corr=corrections[first])
        await node.cycles(50)
        _, _, decision_second = await target.deliver(second, seq=seq, hop=second_hop,
                                                     corr=corrections[second])
        assert (decision_first.row, decision_second.row) == rows, "model took another path"
        for sender, decision in ((first, decision_first), (second, decision_second)):
            if decision.accepted:
                carried[seq] = (decision.relay_hop, corrections[sender])
        current = await target.check_status(f"seq {seq}")
        assert current.points == min(8, points_before + 1), "one sequence gave two points"
        await node.cycles(SYNC_PERIOD)
        return current

    # Far parent first, then the near sender with the same sequence
    current = await both(far, 3, near, 1, (Row.ACCEPT, Row.SAME_SEQUENCE))
    assert current.hop == 2, f"parent not switched to the hop-1 sender: {current}"

    # Send the near parent first and the far copy second
    current = await both(near, 1, far, 3, (Row.ACCEPT, Row.SAME_SEQUENCE))
    assert current.hop == 2, f"parent moved to a higher hop: {current}"

    # A newer sequence from the far sender while the parent is fresh
    current = await both(far, 3, near, 1, (Row.OTHER_SENDER, Row.ACCEPT))
    assert current.hop == 2
    await target.check_counters("end")

    # Check one relay for every accepted sequence from the second on
    relays = [decode(frame, template_for(cfg.node_id)) for frame in node.radio.frames]
    dut._log.info("relays (seq, hop): %s", [(f.seq, f.hop) for f in relays])
    per_seq = Counter(f.seq for f in relays)
    assert sorted(per_seq) == list(range(2, far.seq + 1)), f"relayed sequences {sorted(per_seq)}"
    assert all(count == 1 for count in per_seq.values()), f"relays per sequence {per_seq}"

    # Check that every relay carries its accepted frame's hop + 1 and correction
    for fields in relays:
        hop, corr = carried[fields.seq]
        wanted = (hop, (corr + (HOP_COMP << 10)) & 0xFFFFFFFF)
        assert (fields.hop, fields.corr) == wanted, (
            f"relay of seq {fields.seq}: hop {fields.hop}, correction {fields.corr:#x}, "
            f"expected hop {wanted[0]}, correction {wanted[1]:#x}")
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_acceptance_table(dut):
    """Election of a lone eligible node, then every row of the acceptance table."""
    env = await start_env(dut, 35, [-140.0], watchdog_cycles=400_000)
    findings = Findings(dut._log)
    cfg = flood_config(0x0043, eligible=True)
    node = env.nodes[0]
    await configure(node, cfg)
    mapping = await local_map(node)

    # Enable and check the election instant against the model's timer and stagger
    enabled = await enable_at(node, cfg)
    target = DirectedNode(env, 0, cfg, mapping)
    target.model.enable(mapping.local(enabled))
    election = mapping.edge(target.model.deadline())
    dut._log.info("model: election %d cycles after enable (stagger %d)", election - enabled,
                  target.model.stagger)
    await node.wait_edge(election - 40)
    assert (await status(node)).role == Role.UNSYNCED, "elected before ROOT_TIMEOUT + stagger"
    await node.wait_edge(election + 40)
    assert (await status(node)).role == Role.ROOT, "not root after ROOT_TIMEOUT + stagger"
    target.model.advance(target.now_local())
    await target.check_status("after the election")
    first = await env.air.wait_frame(tx=0, timeout_cycles=SYNC_PERIOD) if not node.radio.frames \
        else node.radio.frames[0]
    fields = decode(first, template_for(cfg.node_id))
    assert (fields.root, fields.seq, fields.hop) == (cfg.node_id, 1, 0), f"first sync {fields}"
    findings.expect(first.attempt.first_edge == election + ROOT_SYNC_TO_VALID,
                    f"first sync offered at edge {first.attempt.first_edge}, model election at "
                    f"{election}, expected {ROOT_SYNC_TO_VALID} cycles later")

    # Check that the next syncs follow exactly one sync period apart
    second = await env.air.wait_frame(tx=0, timeout_cycles=2 * SYNC_PERIOD)
    target.model.advance(target.now_local())
    requests = [mapping.edge(at) for at, _ in target.model.sync_requests]
    dut._log.info("sync requests of the model at edges %s, second sync offered at %d", requests,
                  second.attempt.first_edge)
    findings.expect(len(requests) >= 2 and second.attempt.first_edge == requests[1] + ROOT_SYNC_TO_VALID,
                    f"second sync offered at edge {second.attempt.first_edge}, model requests {requests}")

    # Frames a root drops and counts
    for root_id in (cfg.node_id, 0x0090):
        sender = VirtualRoot(env, root_id, address=0x0300)
        _, _, decision = await target.deliver(sender)
        await target.check_status(f"root {root_id:#x} heard by the root")
    await target.check_counters("root drops")

    # A lower root demotes the node
    lower = VirtualRoot(env, 0x0020, address=0x0301)
    far = VirtualRoot(env, 0x0020, address=0x0302)
    _, _, decision = await target.deliver(lower, hop=0)
    assert decision.demoted
    await target.check_status("demoted")

    # Older, same and hop-limit frames
    await target.deliver(lower, seq=lower.seq - 1 & 0xFFFF, hop=0)
    await target.deliver(far, seq=lower.seq, hop=0)
    before = await counters(node)
    fields, _, _ = lower.send(0, seq=lower.seq + 1 & 0xFFFF, hop=HOP_LIMIT)
    cover_row(target.model.classify(target.now_local(), frame_model(fields)))
    await node.cycles(100)
    assert await counters(node) == before, "a frame at the hop limit was counted"
    await target.check_status("older, same and hop-limit frames")
    await target.check_counters("older, same and hop-limit frames")

    # A worse sender is dropped while the parent is fresh, also just before the model's stale
    # instant, and accepted just after it
    far.seq = lower.seq
    _, _, decision = await target.deliver(far, hop=2)
    assert decision.row == Row.OTHER_SENDER
    stale = mapping.edge(target.model.expiry(target.model.timer_start, cfg.stale_units()))
    frame_edges = 1 + frame_ticks(template_for(far.address).length) + 12
    await node.wait_edge(stale - 120 - frame_edges)
    _, last, decision = await target.deliver(far, hop=2)
    dut._log.info("worse sender decided %d cycles before the stale instant", stale - last - CLASSIFY_DELAY)
    assert decision.row == Row.OTHER_SENDER, f"model row {decision.row}"
    await target.check_status("worse sender before the stale instant")
    await node.wait_edge(stale + 60)
    _, _, decision = await target.deliver(far, hop=2)
    assert decision.row == Row.ACCEPT, f"model row {decision.row}"
    await target.check_status("stale parent replaced")
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_no_repeat_after_timeout(dut):
    """A node that loses and regains a root never relays one sequence twice."""
    env, cfg, node, mapping = await directed_setup(dut, 45, ppm=17.0, irq_names=())
    target = DirectedNode(env, 0, cfg, mapping)
    root = VirtualRoot(env, 0x0011, address=0x0111)

    # Lock and relay sequences 2 and 3
    for _ in range(3):
        await target.deliver(root)
        await node.cycles(SYNC_PERIOD)
    sent = [decode(frame, template_for(cfg.node_id)).seq for frame in node.radio.frames]
    assert sent == [2, 3], f"relayed sequences {sent}"

    # Time out, then hear sequence 3 again
    await node.cycles(ROOT_TIMEOUT)
    current = await target.check_status("after the root timeout")
    assert current.role == Role.UNSYNCED and current.root == root.root_id, f"{current}"
    _, _, decision = await target.deliver(root, seq=3)
    assert decision.row == Row.ADOPT
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    await target.check_status("sequence 3 readopted")

    # The next sequence is relayed once
    root.seq = 3
    await node.cycles(SYNC_PERIOD)
    await target.deliver(root)
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    sent = [decode(frame, template_for(cfg.node_id)).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences: %s", sent)
    assert sent == [2, 3, 4], f"relayed sequences {sent}, sequence 3 must not repeat"
    await target.check_counters("end")
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_alarm_drops_relay(dut):
    """A fit with a phase error above PHASE_ALARM takes the node out of sync and drops its relay."""
    env, cfg, node, mapping = await directed_setup(dut, 47, ppm=-66.0, irq_names=("PHASE_ALARM",))
    target = DirectedNode(env, 0, cfg, mapping)
    offset = 300
    root_a = VirtualRoot(env, 0x0200, address=0x0201)
    root_b = VirtualRoot(env, 0x0100, address=0x0101, offset_ticks=offset)
    root_b.seq = 9

    # Lock to root A
    for _ in range(3):
        await target.deliver(root_a)
        await node.cycles(SYNC_PERIOD)
    relays_before = len(node.radio.frames)

    # Adopt root B, which runs 300 ticks ahead, so the one-point fit raises the alarm
    await target.deliver(root_b)
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    current = await status(node)
    phase_err = await node.read("PHASE_ERR")
    phase_err = phase_err - (1 << 32) if phase_err >> 31 else phase_err
    timebase = TimebaseModel()
    timebase.locked = True
    timebase.apply(offset, points=1)
    dut._log.info("root B adopted: %s, PHASE_ERR %.2f ticks", current, phase_err / 64)
    assert "PHASE_ALARM" in timebase.irq
    assert await node.read("IRQ_STATUS") & irq_mask("PHASE_ALARM"), "no PHASE_ALARM"
    assert current.locked and not current.in_sync, f"{current}"
    assert abs(phase_err / 64 - offset) < 2, f"PHASE_ERR {phase_err / 64:.2f} ticks, model {offset}"
    sent = [decode(frame, template_for(cfg.node_id)) for frame in node.radio.frames[relays_before:]]
    assert not sent, f"relay sent after a phase alarm: {[(f.root, f.seq) for f in sent]}"

    # Relock, so the next fit steps and relays resume in sync
    await target.relock()
    for _ in range(3):
        await node.cycles(SYNC_PERIOD)
        await target.deliver(root_b)
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    current = await status(node)
    sent = [decode(frame, template_for(cfg.node_id)).seq for frame in node.radio.frames[relays_before:]]
    dut._log.info("after the relock: %s, relayed sequences of root B %s", current, sent)
    assert current.locked and current.in_sync, f"{current}"
    assert sent and sent[-1] == root_b.seq and 10 not in sent, f"relays {sent}"
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_lower_root_mid_flood(dut):
    """Root B (lower ID) arrives while a fit of root A runs, and while A's fit is pending."""
    env, cfg, node, mapping = await directed_setup(
        dut, 41, irq_names=("TIME_STEP", "LOCK", "ROOT_CHANGE"))
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    outputs = Outputs(node)
    root_a = VirtualRoot(env, 0x0200, offset_ticks=1000)
    root_b = VirtualRoot(env, 0x0100, offset_ticks=1000)
    root_c = VirtualRoot(env, 0x0080, offset_ticks=1000)

    # Lock to root A
    for _ in range(4):
        await target.deliver(root_a)
        await node.cycles(SYNC_PERIOD)
    assert (await status(node)).locked
    await clear_irq(node, "TIME_STEP", "LOCK", "ROOT_CHANGE")
    relays_before = len(node.radio.frames)

    # Root B during root A's fit
    _, last_a, _ = await target.deliver(root_a)
    await node.cycles(900)
    _, last_b, decision = await target.deliver(root_b)
    assert decision.row == Row.ADOPT
    current = await target.check_status("root B during a fit")
    assert current.points == 1, f"table not flushed: {current}"
    irq_status = await node.read("IRQ_STATUS")
    assert irq_status & irq_mask("ROOT_CHANGE"), "no ROOT_CHANGE"
    await node.wait_edge(apply_edge(mapping, last_b) + 3000)
    sent = [decode(frame, template_for(cfg.node_id)) for frame in node.radio.frames[relays_before:]]
    assert all(f.root != root_a.root_id for f in sent), "relay of root A sent after root B"
    assert any(f.root == root_b.root_id for f in sent), "no relay of root B's sync"

    # Root C while root B's fit is pending, after a relock
    await node.cycles(SYNC_PERIOD)
    await target.deliver(root_b)
    await node.cycles(SYNC_PERIOD)
    await target.relock()
    await clear_irq(node, "TIME_STEP", "LOCK", "ROOT_CHANGE")
    outputs.irq_rises.clear()
    _, last_b, _ = await target.deliver(root_b)
    stale_apply = apply_edge(mapping, last_b)
    await node.wait_edge(stale_apply - 400)
    _, last_c, decision = await target.deliver(root_c)
    assert decision.row == Row.ADOPT
    await node.wait_edge(stale_apply + 20)
    current = await status(node)
    assert not current.locked, f"stale fit of root B applied after root C arrived: {current}"
    assert current.points == 1, f"table not flushed for root C: {current}"
    await clear_irq(node, "ROOT_CHANGE")
    outputs.irq_rises.clear()
    fresh_apply = apply_edge(mapping, last_c)
    await node.wait_edge(fresh_apply + 20)
    irq_status = await node.read("IRQ_STATUS")
    assert irq_status & irq_mask("TIME_STEP"), "root C's fit did not step after the relock"
    assert not irq_status & irq_mask("LOCK"), "a one-point fit set lock"
    findings.event_at(outputs.irq_rises[:1], fresh_apply, "TIME_STEP of root C's fit")
    cover_fit("relock_step")
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()



@cocotb.test(**TIMEOUT)
async def test_hop_limit_and_retries(dut):
    hop_limit = 3
    env = await start_env(dut, 51, [61.0], watchdog_cycles=900_000)
    cfg = flood_config(0x40, hop_limit=hop_limit, max_retries=MAX_RETRIES)
    node = env.nodes[0]
    await configure(node, cfg, irq_enable=irq_mask("TX_FAIL"))
    await node.enable()
    target = DirectedNode(env, 0, cfg, await local_map(node))
    root = VirtualRoot(env, 0x0007, address=0x0070)

    # Lock at hop 1
    for _ in range(3):
        await target.deliver(root, hop=0)
        await node.cycles(SYNC_PERIOD)
    base_frames = len(node.radio.frames)

    # Check that a frame at hop limit - 1 is accepted but not relayed
    await target.deliver(root, hop=hop_limit - 1)
    await node.cycles(APPLY_LATENCY + 1000)
    assert len(node.radio.frames) == base_frames, "relay sent for hop + 1 at the hop limit"
    await target.check_status("hop limit - 1")

    # Check that a frame at the hop limit is not a sync frame
    before = await counters(node)
    fields, _, _ = root.send(0, hop=hop_limit)
    await node.cycles(APPLY_LATENCY + 1000)
    after = await counters(node)
    assert after["sync_accept"] == before["sync_accept"], "frame at the hop limit accepted"
    assert after["sync_drop"] == before["sync_drop"], "frame at the hop limit counted as a drop"
    cover_row(target.model.classify(0, frame_model(fields)))

    # Three aborted attempts end in TX_FAIL
    node.radio.plan(AttemptPlan(abort="first_byte"))
    node.radio.plan(AttemptPlan(abort="time_field", start_delay=40))
    node.radio.plan(AttemptPlan(abort="capture"))
    attempts_before = len(node.radio.attempts)
    fields, last, _ = await target.deliver(root, hop=0)
    await node.cycles(APPLY_LATENCY + 3 * (BACKOFF_WINDOW + 200) + 2000)
    attempts = node.radio.attempts[attempts_before:]
    dut._log.info("attempts: %s", [(a.first_edge, a.plan.abort, a.aborted) for a in attempts])
    assert len(attempts) == 1 + MAX_RETRIES, f"{len(attempts)} attempts, expected {1 + MAX_RETRIES}"
    assert all(a.aborted for a in attempts)
    irq_status = await node.read("IRQ_STATUS")
    assert irq_status & irq_mask("TX_FAIL"), "no TX_FAIL after the last retry"
    seen = await counters(node)
    assert seen["cca_abort"] - before["cca_abort"] == 1 + MAX_RETRIES, f"CCA_ABORT {seen}"
    for earlier, later in zip(attempts, attempts[1:]):
        gap = later.first_edge - earlier.end_edge
        assert 0 < gap <= BACKOFF_WINDOW + 64, f"retry after {gap} cycles"

    # One abort, then the retry completes once
    node.radio.plan(AttemptPlan(abort="capture"))
    frames_before = len(node.radio.frames)
    fields, _, _ = await target.deliver(root, hop=0)
    await node.cycles(APPLY_LATENCY + 2 * (BACKOFF_WINDOW + 200) + 2000)
    sent = [decode(frame, template_for(cfg.node_id)) for frame in node.radio.frames[frames_before:]]
    assert [(f.seq, f.hop) for f in sent] == [(fields.seq, 1)], f"relays {sent}"
    await target.check_counters("end")
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_timeout_promotion_demotion(dut):
    env = await start_env(dut, 61, [12.0, -48.0, 77.0],
                          watchdog_cycles=2 * ROOT_TIMEOUT + 40 * SYNC_PERIOD)
    configs = [flood_config(0x0009, eligible=True), flood_config(0x0004, eligible=True),
               flood_config(0x0010, eligible=False)]
    env.air.connect(0, 1)
    env.air.connect(0, 2)
    await configure_all(env, configs)
    watch = RoleWatch(env)
    monitors = [Monotonic(env, i, spacing=5000) for i in range(3)]

    # Node 0 elects itself, then node 2 follows it
    await enable_all(env, configs, [0, 2])
    await wait_for(env.nodes[0], lambda s: s.role == Role.ROOT, ROOT_TIMEOUT + 2 * BACKOFF_WINDOW + 4000,
                   step=1000, what="election")
    await wait_for(env.nodes[2], lambda s: s.locked, 4 * SYNC_PERIOD, what="lock of node 2")

    # Node 1 (lower ID) joins, follows for eight points, then promotes itself
    await env.nodes[1].enable(root_eligible=True)
    first = await wait_for(env.nodes[1], lambda s: s.role == Role.FOLLOWER, 2 * SYNC_PERIOD,
                           step=500, what="adoption by node 1")
    assert first.root == configs[0].node_id
    promoted = await wait_for(env.nodes[1], lambda s: s.role == Role.ROOT, 12 * SYNC_PERIOD,
                              step=2000, what="promotion of node 1")
    accepted = (await counters(env.nodes[1]))["sync_accept"]
    dut._log.info("node 1 promoted after %d accepted syncs: %s", accepted, promoted)
    assert accepted == POINTS_TO_PROMOTE, (
        f"promotion after {accepted} points, expected {POINTS_TO_PROMOTE}")
    newest = [f for fr, f in sync_frames(env, configs, tx=0) if f.hop == 0][-1]
    await wait_ticks(env, 2000, node=1)
    own = [f for fr, f in sync_frames(env, configs, tx=1) if f.root == configs[1].node_id]
    assert own, "no sync from the promoted node"
    fields = own[0]
    assert (fields.root, fields.hop) == (configs[1].node_id, 0)
    assert fields.seq == (newest.seq + 1) & 0xFFFF, f"first sync seq {fields.seq}, newest {newest.seq}"

    # Check that node 0 demotes itself and node 2 follows the new root
    await wait_for(env.nodes[0], lambda s: s.role == Role.FOLLOWER and s.root == configs[1].node_id,
                   2 * SYNC_PERIOD, step=500, what="demotion of node 0")
    await wait_for(env.nodes[2], lambda s: s.root == configs[1].node_id and s.hop == 2,
                   3 * SYNC_PERIOD, step=1000, what="node 2 under the new root")
    await wait_ticks(env, 3 * SYNC_PERIOD)
    for i in (0, 2):
        state = await status(env.nodes[i])
        assert state.in_sync, f"node {i} out of sync after the takeover: {state}"

    # Silence node 1 so that node 0 times out into root and node 2 follows it
    env.air.disconnect(0, 1)
    silent_from = env.nodes[0].current_edge
    state = await wait_for(env.nodes[0], lambda s: s.role == Role.ROOT, ROOT_TIMEOUT + 2 * SYNC_PERIOD,
                           step=1000, what="timeout promotion of node 0")
    waited = env.nodes[0].current_edge - silent_from
    assert waited >= ROOT_TIMEOUT - SYNC_PERIOD, f"node 0 took over after only {waited} cycles"

    # Check that the new root continues after the newest sequence it accepted
    heard = [fields.seq for frame, fields in sync_frames(env, configs, tx=1)
             if fields.hop == 0 and any(receiver == 0 for receiver, _, _ in frame.deliveries)]
    await wait_ticks(env, 2000)
    own = [fields.seq for frame, fields in sync_frames(env, configs, tx=0, since_edge=silent_from)
           if fields.root == configs[0].node_id]
    assert own and own[0] == (max(heard) + 1) & 0xFFFF, (
        f"first sync after the timeout carries {own[:1]}, newest accepted {max(heard)}")
    await wait_for(env.nodes[2], lambda s: s.root == configs[0].node_id and s.hop == 1,
                   2 * SYNC_PERIOD, step=1000, what="node 2 under node 0")

    # Silence node 0 so that node 2 (not eligible) falls back to unsynced
    env.air.disconnect(0, 2)
    await wait_for(env.nodes[2], lambda s: s.role == Role.UNSYNCED, ROOT_TIMEOUT + 2 * SYNC_PERIOD,
                   step=2000, what="node 2 unsynced")
    await wait_ticks(env, 2 * watch.spacing)
    watch.stop()
    for monitor in monitors:
        monitor.stop()
    check_one_relay_per_sequence(env, configs)
    dut._log.info("role transitions: %s", watch.transitions)
    report_coverage(dut)


async def converge(env, followers, limit):
    for i in followers:
        await wait_for(env.nodes[i], lambda s: s.locked and s.in_sync, limit, step=2000,
                       what="lock")


@cocotb.test(**TIMEOUT)
async def test_single_hop_accuracy(dut):
    ppm = [190.0, -195.0]
    env = await start_env(dut, 71, ppm, watchdog_cycles=ROOT_TIMEOUT + 40 * SYNC_PERIOD)
    configs = [flood_config(0x0001, eligible=True), flood_config(0x0002)]
    line(env, 2)

    # Give noisy SFD reports room to come early
    rx_latency = RX_LATENCY + env.air.noise_margin()
    dut._log.info("SFD noise %.1f ns RMS, seed %d, RX latency %d", env.air.sfd_noise_ns,
                  env.air.sfd_noise_seed, rx_latency)
    await configure_all(env, configs, rx_latency=rx_latency)
    await enable_all(env, configs)
    await converge(env, [1], ROOT_TIMEOUT + 8 * SYNC_PERIOD)
    await wait_ticks(env, 8 * SYNC_PERIOD)

    # Sample both nodes at 64 instants
    snaps = await snapshot_pairs(env, 0, 1, SAMPLES, SAMPLE_SPACING)
    errors = compare_snapshots(*snaps)
    mean_abs = sum(abs(e) for e in errors) / len(errors)
    mean_signed = sum(errors) / len(errors)
    dut._log.info("ACCURACY single_hop noise_ns=%.1f drawn_rms_ns=%.2f draws=%d mean_abs_ns=%.3f "
                  "mean_signed_ns=%.3f max_abs_ns=%.3f samples=%d ppm=%s", env.air.sfd_noise_ns,
                  env.air.noise_rms_ns(), len(env.air.noise_draws), mean_abs, mean_signed,
                  max(abs(e) for e in errors), len(errors), ppm)

    # Program compare channel 0 of both nodes to one network time
    outputs = [Outputs(node) for node in env.nodes]
    start = [await node.snapshot() for node in env.nodes]
    compare = int(nt_ticks(start[0])) + 2000
    for node in env.nodes:
        await node.configure(PULSE_WIDTH=8, CMP0_PERIOD=0, CMP0_LO=compare & 0xFFFFFFFF,
                             CMP0_HI=compare >> 32, CMP_CTRL=1)

    # Bracket each fire by snapshots about 30 cycles apart, because a slew
    # bends network time and a wider bracket interpolates it less exactly
    async def bracket(node, snap):
        expected = snap.edge + int(compare - nt_ticks(snap))
        await node.wait_edge(expected - 24)
        first = await node.snapshot()
        await node.wait_edge(expected + 8)
        return first, await node.snapshot()

    tasks = [cocotb.start_soon(bracket(node, start[i])) for i, node in enumerate(env.nodes)]
    brackets = [await task for task in tasks]
    await wait_ticks(env, 100)
    rises = [out.pulse_rises for out in outputs]
    assert all(len(r) == 1 for r in rises), f"pulse rises {rises}"

    # Check each fire edge against the nearest-edge rule on interpolated network time.
    # The pulse is first seen high in the cycle after the edge that fired.
    for i, node in enumerate(env.nodes):
        fire = rises[i][0] - 1
        before, after = brackets[i]
        assert before.edge < fire - 1 and after.edge > fire, (
            f"node {i}: fire at edge {fire} outside the snapshots at {before.edge} and {after.edge}")
        for edge, fires in ((fire, True), (fire - 1, False)):
            nt = interpolate_nt([before, after], node.edge_time(edge))
            assert compare_fires(int(nt * (1 << 40)), compare) == fires, (
                f"node {i}: pulse from edge {fire}, NT {float(nt):.4f} at edge {edge}, C {compare}")
    times = [env.nodes[i].edge_time(rises[i][0] - 1) for i in range(2)]
    skew_ticks = abs(times[1] - times[0]) / env.nodes[0].tick_fs
    middle = (times[0] + times[1]) // 2
    held = interpolate_nt(list(brackets[1]), middle) - interpolate_nt(list(brackets[0]), middle)
    dut._log.info("ACCURACY pulse skew_ns=%.3f nt_difference_ns=%.3f", skew_ticks * TICK_NS,
                  float(held) * TICK_NS)
    assert mean_abs < SINGLE_HOP_MEAN_ABS_NS, f"mean |error| {mean_abs:.2f} ns"
    assert abs(mean_signed) < SINGLE_HOP_MEAN_SIGNED_NS, f"mean error {mean_signed:.2f} ns"
    assert skew_ticks <= PULSE_SKEW_TICKS, f"pulse skew {skew_ticks:.2f} ticks"
    await replay_counters(env, configs, dut._log)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_four_hop_chain(dut):
    ppm = [0.0, 150.0, -180.0, 90.0, -60.0]
    env = await start_env(dut, 81, ppm, watchdog_cycles=ROOT_TIMEOUT + 50 * SYNC_PERIOD)
    configs = [flood_config(0x0001, eligible=True)] + [flood_config(0x0010 + i) for i in range(1, 5)]
    line(env, 5)

    # Give noisy SFD reports room to come early
    rx_latency = RX_LATENCY + env.air.noise_margin()
    dut._log.info("SFD noise %.1f ns RMS, seed %d, RX latency %d", env.air.sfd_noise_ns,
                  env.air.sfd_noise_seed, rx_latency)
    await configure_all(env, configs, rx_latency=rx_latency)
    await enable_all(env, configs)
    links = [[abs(i - j) == 1 for j in range(5)] for i in range(5)]
    hops = NetworkModel(configs, links).reached(0)
    await converge(env, range(1, 5), ROOT_TIMEOUT + 20 * SYNC_PERIOD)
    await wait_ticks(env, 4 * SYNC_PERIOD)
    for i, node in enumerate(env.nodes):
        state = await status(node)
        assert state.hop == hops[i] and state.root == configs[0].node_id, f"node {i}: {state}"

    # Sample the root and hop 4
    snaps = await snapshot_pairs(env, 0, 4, SAMPLES, SAMPLE_SPACING)
    errors = compare_snapshots(*snaps)
    mean_abs = sum(abs(e) for e in errors) / len(errors)
    worst = max(abs(e) for e in errors)
    dut._log.info("ACCURACY hop_four noise_ns=%.1f drawn_rms_ns=%.2f draws=%d mean_abs_ns=%.3f "
                  "mean_signed_ns=%.3f max_abs_ns=%.3f", env.air.sfd_noise_ns, env.air.noise_rms_ns(),
                  len(env.air.noise_draws), mean_abs, sum(errors) / len(errors), worst)
    check_one_relay_per_sequence(env, configs)
    check_relays_after_fit(env, configs, dut._log)
    await replay_counters(env, configs, dut._log)
    assert worst < HOP_FOUR_NS, f"hop-4 error up to {worst:.1f} ns"
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_counter_wrap(dut):
    env = await start_env(dut, 91, [-25.0, 66.0], watchdog_cycles=ROOT_TIMEOUT + 40 * SYNC_PERIOD)
    configs = [flood_config(0x0001, eligible=True), flood_config(0x0002)]
    line(env, 2)
    await configure_all(env, configs)

    # Preset both counters so the follower wraps inside its regression window
    presets = [(1 << 48) - ROOT_TIMEOUT - 9 * SYNC_PERIOD, (1 << 48) - ROOT_TIMEOUT - 5 * SYNC_PERIOD]
    for node, preset in zip(env.nodes, presets):
        await node.write("PRESET_LO", preset & 0xFFFFFFFF)
        await node.write("PRESET_HI", preset >> 32)
    snaps = [await node.snapshot() for node in env.nodes]
    for snap, preset in zip(snaps, presets):
        assert 0 <= (snap.local - preset) & LOCAL_MASK < 1000, f"preset not loaded: {snap.local:#x}"
    monitor = Monotonic(env, 1, spacing=4000)
    await enable_all(env, configs)
    await converge(env, [1], ROOT_TIMEOUT + 8 * SYNC_PERIOD)

    # Run through the wrap of both counters
    while True:
        snap = await env.nodes[0].snapshot()
        if snap.local < (1 << 40):
            break
        await wait_ticks(env, SYNC_PERIOD)
    await wait_ticks(env, 4 * SYNC_PERIOD)
    state = await status(env.nodes[1])
    assert state.locked and state.in_sync and state.points >= 4, f"after the wrap: {state}"
    snaps = await snapshot_pairs(env, 0, 1, 16, 400)
    errors = compare_snapshots(*snaps)
    worst = max(abs(e) for e in errors)
    dut._log.info("after the counter wrap: worst error %.2f ns, local %#x and %#x", worst,
                  snaps[0][-1].local, snaps[1][-1].local)
    assert worst < SINGLE_HOP_MEAN_ABS_NS * 2, f"error {worst:.1f} ns across the wrap"
    irq_status = await env.nodes[1].read("IRQ_STATUS")
    assert not irq_status & irq_mask("PHASE_ALARM"), "phase alarm across the wrap"
    monitor.stop()
    await replay_counters(env, configs, dut._log)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_root_reboot_and_merge(dut):
    env = await start_env(dut, 101, [30.0, -90.0, 110.0, -20.0],
                          watchdog_cycles=4 * ROOT_TIMEOUT + 60 * SYNC_PERIOD)
    configs = [flood_config(0x0003, eligible=True), flood_config(0x0008),
               flood_config(0x0002, eligible=True), flood_config(0x0009)]
    env.air.connect(0, 1)
    env.air.connect(2, 3)
    await configure_all(env, configs, irq_enable=irq_mask("PHASE_ALARM"))
    await enable_all(env, configs, [0, 1])
    hosts = [PhaseAlarmHost(node).start() for node in env.nodes]
    monitors = [Monotonic(env, i, spacing=4000, host=hosts[i]) for i in range(4)]
    await wait_for(env.nodes[1], lambda s: s.locked and s.in_sync, ROOT_TIMEOUT + 8 * SYNC_PERIOD,
                   step=2000, what="lock of mesh A")

    # Reboot the root of mesh A, whose network time restarts near zero
    await wait_ticks(env, 2 * SYNC_PERIOD)
    dut._log.info("rebooting node 0")
    reboot_fs = env.nodes[0].edge_time(env.nodes[0].last_edge())
    monitors[0].stop()
    await env.nodes[0].reset()
    monitors[0] = Monotonic(env, 0, spacing=4000, host=hosts[0])
    await configure(env.nodes[0], configs[0], irq_enable=irq_mask("PHASE_ALARM"))
    await env.nodes[0].enable(root_eligible=True)
    await wait_for(env.nodes[1], lambda s: s.role == Role.FOLLOWER and s.locked and s.in_sync
                   and hosts[1].relocks > 0, 2 * ROOT_TIMEOUT + 12 * SYNC_PERIOD, step=2000,
                   what="node 1 relocked to the rebooted root")
    snaps = await snapshot_pairs(env, 0, 1, 8, 400)
    worst = max(abs(e) for e in compare_snapshots(*snaps))
    dut._log.info("after the reboot: %d relocks, error %.2f ns", hosts[1].relocks, worst)
    assert worst < SINGLE_HOP_MEAN_ABS_NS * 2
    cover_fit("alarm")

    # Start mesh B now so its network time is far from mesh A's
    await enable_all(env, configs, [2, 3])
    await wait_for(env.nodes[3], lambda s: s.locked and s.in_sync, ROOT_TIMEOUT + 8 * SYNC_PERIOD,
                   step=2000, what="lock of mesh B")
    nt = [nt_ticks(await env.nodes[i].snapshot()) for i in (0, 2)]
    gap = float(nt[0] - nt[1])
    dut._log.info("mesh A and B differ by %.0f ticks before the merge", gap)

    # Predict which nodes must raise the alarm when they adopt node 2
    alarm_expected = {}
    for i in (0, 1, 3):
        timebase = TimebaseModel(phase_alarm=80)
        timebase.locked = True
        timebase.apply(0 if i == 3 else -gap, points=1)
        alarm_expected[i] = "PHASE_ALARM" in timebase.irq
    relocks_before = {i: hosts[i].relocks for i in (0, 1, 3)}

    # Merge the meshes, after which node 2 (lowest ID) must be the only root
    env.air.connect(1, 3)
    env.air.connect(0, 2)
    for i in (0, 1, 3):
        await wait_for(env.nodes[i], lambda s: s.role == Role.FOLLOWER and s.root == 0x0002,
                       2 * ROOT_TIMEOUT + 12 * SYNC_PERIOD, step=2000,
                       what="adoption of node 2")
    await wait_ticks(env, 4 * SYNC_PERIOD)
    for i in (0, 1, 3):
        await wait_for(env.nodes[i], lambda s: s.locked and s.in_sync, 4 * SYNC_PERIOD,
                       step=2000, what="in sync under node 2")
        relocked = hosts[i].relocks > relocks_before[i]
        assert relocked == alarm_expected[i], (
            f"node {i}: relocked {relocked}, model expects an alarm {alarm_expected[i]}")
    for i in (0, 1, 3):
        snaps = await snapshot_pairs(env, 2, i, 8, 400)
        worst = max(abs(e) for e in compare_snapshots(*snaps))
        dut._log.info("after the merge: node %d error %.2f ns, relocks %d", i, worst, hosts[i].relocks)
        assert worst < HOP_FOUR_NS, f"node {i} error {worst:.1f} ns after the merge"
    for monitor in monitors:
        monitor.stop()
    check_one_relay_per_sequence(env, configs, restarts=[reboot_fs])
    report_coverage(dut)


def relays_of(env, configs, index, root_id, after_fs=None):
    """Sequences of root_id relayed by a node, with the SFD after after_fs."""
    return [fields.seq for frame, fields in sync_frames(env, configs, tx=index)
            if fields.hop > 0 and fields.root == root_id
            and (after_fs is None or frame.sfd_fs > after_fs)]


async def wait_relay(env, configs, index, root_id, after_fs, limit, what):
    """Wait up to limit cycles for a relay of root_id by a node after after_fs; returns the sequences."""
    node = env.nodes[index]
    waited = 0
    while not relays_of(env, configs, index, root_id, after_fs):
        roots = [fields.seq for frame, fields in sync_frames(env, configs)
                 if fields.hop == 0 and fields.root == root_id and frame.sfd_fs > after_fs]
        assert waited < limit, f"node {index}: {what} not seen in {limit} cycles, root syncs {roots}"
        await node.cycles(500)
        waited += 500
    return relays_of(env, configs, index, root_id, after_fs)


@cocotb.test(**TIMEOUT)
async def test_root_restart_chain(dut):
    """A root that restarts from reset is relayed again from its fifth sync, and hop 2 follows it again."""
    env = await start_env(dut, 131, [15.0, -72.0, 88.0],
                          watchdog_cycles=6 * ROOT_TIMEOUT + 50 * SYNC_PERIOD)
    configs = [flood_config(0x0005, eligible=True), flood_config(0x0021), flood_config(0x0032)]
    root_id = configs[0].node_id
    line(env, 3)
    await configure_all(env, configs, irq_enable=irq_mask("PHASE_ALARM"))
    hosts = [PhaseAlarmHost(node).start() for node in env.nodes]
    await enable_all(env, configs)

    # Run until A has relayed a good number of sequences, then reset R after A's next relay
    await wait_for(env.nodes[2], lambda s: s.locked and s.in_sync, ROOT_TIMEOUT + 10 * SYNC_PERIOD,
                   step=2000, what="lock at hop 2")
    while len(relays_of(env, configs, 1, root_id)) < 16:
        await env.air.wait_frame(tx=1, timeout_cycles=2 * SYNC_PERIOD)
    await env.air.wait_frame(tx=1, timeout_cycles=2 * SYNC_PERIOD)
    before = relays_of(env, configs, 1, root_id)
    last_before = before[-1]
    dut._log.info("node 1 relayed %d sequences, up to %d; resetting the root", len(before), last_before)
    restart_fs = env.nodes[0].edge_time(env.nodes[0].last_edge())
    await env.nodes[0].reset(cycles=ROOT_TIMEOUT)
    assert env.air.root_restarts.get(root_id) == 1, env.air.root_restarts

    # Keep R disabled for ROOT_TIMEOUT units after the reset, then bring it back
    await env.nodes[0].cycles(ROOT_TIMEOUT + 2 * UNIT_TICKS)
    for i in (1, 2):
        current = await status(env.nodes[i])
        assert current.role == Role.UNSYNCED, f"node {i} did not time out while the root was down: {current}"
    await configure(env.nodes[0], configs[0], irq_enable=irq_mask("PHASE_ALARM"))
    enable_edge = env.nodes[0].last_edge()
    await env.nodes[0].enable(root_eligible=True)
    enable_fs = env.nodes[0].edge_time(enable_edge)

    # Check that A relays none of sequences 1 to 4 and relays sequence 5
    limit = ROOT_TIMEOUT + BACKOFF_WINDOW + 7 * SYNC_PERIOD
    after = await wait_relay(env, configs, 1, root_id, enable_fs, limit,
                             "a relay of the restarted root by node 1")
    sent = sync_frames(env, configs, tx=0, since_edge=enable_edge)
    roots = [fields.seq for _, fields in sent if fields.hop == 0]
    dut._log.info("root syncs after the restart %s, node 1 relays %s", roots, after)
    assert roots[:1] == [1], f"the restarted root began at sequence {roots[:1]}"
    assert after[0] == 5, f"node 1 relayed sequence {after[0]} first after the restart, expected 5"
    fifth = [frame for frame, fields in sent if fields.hop == 0 and fields.seq == 5]
    sixth = [frame for frame, fields in sent if fields.hop == 0 and fields.seq == 6]
    first = [frame for frame, fields in sync_frames(env, configs, tx=1)
             if fields.hop > 0 and fields.seq == 5 and frame.sfd_fs > enable_fs][0]
    assert fifth and first.sfd_fs > fifth[0].sfd_fs and (not sixth or first.sfd_fs < sixth[0].sfd_fs), (
        "node 1 relayed sequence 5 outside the period of the fifth sync")

    # Check that B regains sync. It keeps its old lock and IN_SYNC until the alarm of
    # its first fit, so wait for the relock as well.
    await wait_for(env.nodes[2], lambda s: s.role == Role.FOLLOWER and s.root == root_id and s.locked
                   and s.in_sync and hosts[2].relocks > 0, 8 * SYNC_PERIOD, step=1000,
                   what="hop 2 relocked and in sync with the restarted root")
    assert hosts[1].relocks > 0, "node 1 never raised PHASE_ALARM for the restarted root"

    # Check that B relays from its own fifth accepted sync, sequence 9, and that its fits resume
    relayed_b = await wait_relay(env, configs, 2, root_id, enable_fs, 8 * SYNC_PERIOD,
                                 "a relay of the restarted root by node 2")
    dut._log.info("node 2 relays after the restart %s, %d relocks", relayed_b, hosts[2].relocks)
    assert relayed_b[0] == 9, f"node 2 relayed sequence {relayed_b[0]} first, expected 9"
    await wait_ticks(env, 3 * SYNC_PERIOD)
    current = await status(env.nodes[2])
    assert (current.role, current.root, current.hop) == (Role.FOLLOWER, root_id, 2), f"node 2: {current}"
    assert current.locked and current.in_sync and current.points >= 4, f"node 2 fits did not resume: {current}"
    snaps = await snapshot_pairs(env, 0, 2, 8, 400)
    worst = max(abs(e) for e in compare_snapshots(*snaps))
    dut._log.info("hop 2 worst error %.2f ns after the restart, table %d points", worst, current.points)
    assert worst < 2 * HOP_FOUR_NS, f"hop 2 error {worst:.1f} ns after the restart"

    # Check the one-relay rule per restart, with sequences relayed before and after the reset
    final = relays_of(env, configs, 1, root_id, enable_fs)
    assert max(final) < last_before, f"run too long for the restart count of the air model: {final}"
    both = sorted(set(before) & set(final))
    assert both, "no sequence relayed both before and after the restart"
    for seq in both:
        assert (1, root_id, seq, 0) in env.air.relays and (1, root_id, seq, 1) in env.air.relays, (
            f"air model did not count sequence {seq} per restart")
    assert not set(range(1, 5)) & set(final), f"node 1 relayed {final} after the restart"
    check_one_relay_per_sequence(env, configs, restarts=[restart_fs])
    await replay_counters(env, configs, dut._log, enabled={0: enable_edge})
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_back_to_back_syncs(dut):
    """Frames closer than the fit latency: only the newest fit applies, at its own instant."""
    env, cfg, node, mapping = await directed_setup(dut, 111, irq_names=("TIME_STEP", "LOCK"))
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    outputs = Outputs(node)
    root = VirtualRoot(env, 0x0003, offset_ticks=-5000)

    # Pairs of frames 600 cycles apart, unlocked
    _, first_last, _ = await target.deliver(root)
    await node.cycles(600)
    _, second_last, _ = await target.deliver(root)
    stale = apply_edge(mapping, first_last)
    fresh = apply_edge(mapping, second_last)
    await node.wait_edge(fresh + 10)
    dut._log.info("irq rises %s, stale apply %d, fresh apply %d", outputs.irq_rises, stale, fresh)
    dut._log.info("FIT_LATENCY newest point to TIME_STEP irq: %d cycles, expected %d",
                  outputs.irq_rises[-1] - second_last if outputs.irq_rises else -1,
                  APPLY_LATENCY + TIMEBASE_IRQ_DELAY)
    findings.event_at(outputs.irq_rises, fresh, "TIME_STEP and LOCK of the newest point")
    current = await status(node)
    assert current.locked and current.points == 2, f"{current}"
    cover_fit("step_lock")

    # Check that the applied time matches the sender without lateness
    snap = await node.snapshot()
    error = sender_error(snap, root)
    dut._log.info("network time error after the back-to-back pair: %.3f ticks", float(error))
    assert abs(error) < Fraction(1, 2), f"error {float(error):.3f} ticks after apply"

    # A train at the short sync period keeps the node in sync
    await clear_irq(node, "TIME_STEP", "LOCK")
    for _ in range(10):
        await node.cycles(SHORT_SYNC_PERIOD - 40)
        await target.deliver(root)
    await node.cycles(APPLY_LATENCY + 100)
    current = await status(node)
    phase_err = await node.read("PHASE_ERR")
    snap = await node.snapshot()
    error = sender_error(snap, root)
    dut._log.info("after the short-period train: %s, PHASE_ERR %d/64, error %.3f ticks", current,
                  phase_err if phase_err < 1 << 31 else phase_err - (1 << 32), float(error))
    assert current.in_sync and current.points == 8, f"{current}"
    assert abs(error) < Fraction(1, 2)
    check = await node.read("IRQ_STATUS")
    assert not check & irq_mask("TIME_STEP"), "a locked node stepped"
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()



@cocotb.test(**TIMEOUT)
async def test_lock_from_second_point(dut):
    """The first fit steps but leaves the node unlocked; the second locks; the step disarms compares."""
    env, cfg, node, mapping = await directed_setup(dut, 121, ppm=88.0,
                                                   irq_names=("TIME_STEP", "LOCK"))
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    outputs = Outputs(node)
    root = VirtualRoot(env, 0x0003, offset_ticks=123_456)

    # Arm both compare channels far ahead
    far = 1 << 40
    await node.configure(CMP0_LO=far & 0xFFFFFFFF, CMP0_HI=far >> 32, CMP1_LO=far & 0xFFFFFFFF,
                         CMP1_HI=far >> 32, CMP_CTRL=3)
    assert await node.read("CMP_CTRL") & 3 == 3

    # First point: step, no lock, no relay
    before = await node.snapshot()
    fields, last, _ = await target.deliver(root)
    stamp = target.stamp(root)
    first_apply = apply_edge(mapping, last)

    # Check the RX stamp against the edge mapping used for the apply instant
    stamp_lo = await node.read("STAMP_LO")
    stamp_hi = await node.read("STAMP_HI")
    queued = ((stamp_hi & 0x3FFFFF) << 32) | stamp_lo
    assert stamp_hi >> 31, "no stamp for the first frame"
    assert queued == stamp, f"RX stamp {queued:#x}, expected {stamp:#x} from the SFD edge"

    # Read NT_LO in the apply cycle and two cycles later. The apply cycle still shows
    # the old line at the reset rate of 0, and the target is reached one cycle after it.
    async with Quiet(node):
        await node.wait_edge(first_apply - 2)
        nt_apply, _ = await node.apb_direct(REGISTERS["NT_LO"].offset)
        nt_after, _ = await node.apb_direct(REGISTERS["NT_LO"].offset)
    apply_local = mapping.local(first_apply)
    old_nt = before.nt + ((apply_local - before.local) & LOCAL_MASK) * (1 << 16)
    target_nt = fields.time - stamp * 1024 + apply_local * (1 << 16)
    findings.expect(nt_apply == old_nt & 0xFFFFFFFF,
                    f"NT_LO in the apply cycle {nt_apply:#010x}, old time {old_nt & 0xFFFFFFFF:#010x}")
    findings.expect(nt_after == (target_nt + 2 * (1 << 16)) & 0xFFFFFFFF,
                    f"NT_LO at apply + 2 {nt_after:#010x}, target + 2 "
                    f"{(target_nt + 2 * (1 << 16)) & 0xFFFFFFFF:#010x}")
    dut._log.info("first step: NT_LO %#010x in the apply cycle, %#010x two cycles later",
                  nt_apply, nt_after)
    await node.wait_edge(first_apply + 10)

    # Check the stepped time exactly, NT = T - x + local at the reset rate of 0
    snap = await node.snapshot()
    expected = (fields.time - stamp * 1024 + snap.local * (1 << 16)) & AIR_MASK
    error = ((snap.nt - expected + (1 << 63)) & AIR_MASK) - (1 << 63)
    dut._log.info("first step: NT %#x, expected T - x + local = %#x, error %.5f ticks", snap.nt,
                  expected, error / (1 << 16))
    irq_status = await node.read("IRQ_STATUS")
    current = await status(node)
    assert abs(error) < 2, f"first step off by {error / (1 << 16):.5f} ticks"
    dut._log.info("FIT_LATENCY last byte to TIME_STEP irq: %d cycles, expected %d",
                  outputs.irq_rises[0] - last if outputs.irq_rises else -1,
                  APPLY_LATENCY + TIMEBASE_IRQ_DELAY)
    findings.event_at(outputs.irq_rises, first_apply, "TIME_STEP of the first point")
    assert irq_status & irq_mask("TIME_STEP") and not irq_status & irq_mask("LOCK")
    assert not current.locked and not current.in_sync, f"one point locked the node: {current}"
    assert await node.read("CMP_CTRL") & 3 == 0, "a step left a compare channel armed"
    cover_fit("step_unlocked")
    snap = await node.snapshot()
    error = sender_error(snap, root)
    assert abs(error) < 1, f"first step missed by {float(error):.3f} ticks"
    await clear_irq(node, "TIME_STEP")
    outputs.irq_rises.clear()
    await node.cycles(SYNC_PERIOD)
    assert not node.radio.attempts, "relay before lock"

    # Second point: step again and lock, with the apply cycle on the first point's line
    await node.configure(CMP_CTRL=3)
    _, last, _ = await target.deliver(root)
    second_apply = apply_edge(mapping, last)
    async with Quiet(node):
        await node.wait_edge(second_apply - 2)
        nt_apply, _ = await node.apb_direct(REGISTERS["NT_LO"].offset)
    old_nt = target_nt + (mapping.local(second_apply) - apply_local) * (1 << 16)
    findings.expect(nt_apply == old_nt & 0xFFFFFFFF,
                    f"NT_LO in the second apply cycle {nt_apply:#010x}, old time "
                    f"{old_nt & 0xFFFFFFFF:#010x}")
    await node.wait_edge(second_apply + 10)
    irq_status = await node.read("IRQ_STATUS")
    current = await status(node)
    findings.event_at(outputs.irq_rises, second_apply, "TIME_STEP and LOCK of the second point")
    assert irq_status & irq_mask("TIME_STEP", "LOCK") == irq_mask("TIME_STEP", "LOCK")
    assert current.locked and current.in_sync, f"{current}"
    assert await node.read("CMP_CTRL") & 3 == 0, "the locking step left a channel armed"
    cover_fit("step_lock")

    # The relay of the second sequence follows the lock; the first never goes out
    await node.cycles(BACKOFF_WINDOW + 1000)
    relays = [decode(frame, template_for(cfg.node_id)) for frame in node.radio.frames]
    assert [f.seq for f in relays] == [2], f"relays {[(f.seq, f.hop) for f in relays]}"

    # Check that the third point slews without a step
    await clear_irq(node, "TIME_STEP", "LOCK")
    await node.configure(CMP_CTRL=3)
    await node.cycles(SYNC_PERIOD)
    _, last, _ = await target.deliver(root)
    await node.wait_edge(apply_edge(mapping, last) + 10)
    assert not await node.read("IRQ_STATUS") & irq_mask("TIME_STEP"), "locked node stepped"
    assert await node.read("CMP_CTRL") & 3 == 3, "a slewing fit disarmed the compares"
    cover_fit("slew")
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_retry_waits_for_sync(dut):
    """A relay retry waits for in-sync status again, a root sync retry only for its backoff."""
    env, cfg, node, mapping = await directed_setup(dut, 131, ppm=42.0, irq_names=(),
                                                   node_id=0x0111, eligible=True)
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0009, address=0x0090)
    template = template_for(cfg.node_id)

    # Lock and relay sequences 2 and 3
    for _ in range(3):
        await target.deliver(root)
        await node.cycles(SYNC_PERIOD)

    # Abort the relay of sequence 4 once while in sync, so the retry completes
    node.radio.plan(AttemptPlan(abort="capture"))
    await target.deliver(root)
    await node.cycles(SYNC_PERIOD)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    assert sent == [2, 3, 4], f"relayed sequences {sent}"

    # Abort the relay of sequence 5 after a relock written while it waits for tx_start
    count = len(node.radio.attempts)
    node.radio.plan(AttemptPlan(abort="capture", start_delay=60))
    await target.deliver(root)
    attempt = await next_attempt(node, count, APPLY_LATENCY + BACKOFF_WINDOW + 400)
    assert attempt is not None, "no relay of sequence 5"
    await target.relock()
    await node.cycles(80)
    assert attempt.aborted, "the planned abort did not happen"
    await node.cycles(BACKOFF_WINDOW + 600)
    current = await status(node)
    dut._log.info("after the abort and relock: %s, attempts %d", current, len(node.radio.attempts))
    assert not current.in_sync, f"{current}"
    assert len(node.radio.attempts) == count + 1, "relay retried while the node was not in sync"

    # The next sequence steps, locks and replaces the waiting retry
    await node.cycles(SYNC_PERIOD - BACKOFF_WINDOW - 800)
    fields, _, _ = await target.deliver(root)
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 400)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences %s", sent)
    assert sent == [2, 3, 4, fields.seq], f"relayed sequences {sent}"
    assert len(node.radio.attempts) == count + 2, f"{len(node.radio.attempts) - count} attempts"

    # Let the node time out into root, and abort its first sync after a relock
    count = len(node.radio.attempts)
    node.radio.plan(AttemptPlan(abort="capture", start_delay=40))
    attempt = await next_attempt(node, count, ROOT_TIMEOUT + SYNC_PERIOD)
    assert attempt is not None, "no root sync after the timeout"
    await node.relock()
    retry = await next_attempt(node, count + 1, BACKOFF_WINDOW + 400)
    assert retry is not None, "root sync not retried"
    await node.cycles(100)
    frame = node.radio.frames[-1]
    fields = decode(frame, template)
    dut._log.info("root sync %s after the retry", fields)
    assert (fields.root, fields.seq, fields.hop) == (cfg.node_id, 7, 0), f"root sync {fields}"
    follower.stop()

    # Check the release delays of relays and retries
    delays = follower.check(findings)
    dut._log.info("release to first valid: %s", follower.offsets)
    assert [kind for kind, _, _ in follower.offsets] == [
        "relay", "relay", "relay", "retry", "relay", "relay", "root", "retry"], follower.offsets
    dut._log.info("BACKOFF_RELEASE delay %s ticks", sorted(delays))
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_faults_in_network(dut):
    """Lost and corrupted frames in a three-node line, with every counter from the air log."""
    env = await start_env(dut, 141, [35.0, -110.0, 160.0],
                          watchdog_cycles=ROOT_TIMEOUT + 24 * SYNC_PERIOD)
    configs = [flood_config(0x0001, eligible=True), flood_config(0x0012), flood_config(0x0023)]
    line(env, 3)
    await configure_all(env, configs)
    await enable_all(env, configs)
    await converge(env, [2], ROOT_TIMEOUT + 8 * SYNC_PERIOD)

    # Lose or corrupt single frames on the way down, and many on the way up
    env.air.corrupt_rate[(2, 1)] = 0.5
    env.air.loss[(1, 0)] = 0.5
    plan = {1: ("drop", 0, 1), 3: ("corrupt", 0, 1, 12), 5: ("corrupt", 1, 2, 20),
            7: ("drop", 1, 2), 9: ("corrupt", 0, 1, 3)}
    for period in range(11):
        await env.air.wait_frame(tx=0, timeout_cycles=2 * SYNC_PERIOD)
        fault = plan.get(period)
        if fault and fault[0] == "drop":
            env.air.drop_next(fault[1], fault[2])
        elif fault:
            env.air.corrupt_next(fault[1], fault[2], fault[3], bit=period % 8)
        if fault:
            dut._log.info("period %d: %s on the next frame", period, fault)
    await wait_ticks(env, SYNC_PERIOD)
    for i in (1, 2):
        state = await status(env.nodes[i])
        assert state.locked and state.in_sync, f"node {i}: {state}"
    check_one_relay_per_sequence(env, configs)
    await replay_counters(env, configs, dut._log)
    report_coverage(dut)


# Siblings whose first eight relay draws all differ by at least two backoff units
SIBLING_IDS = (0x0111, 0x0911)


@cocotb.test(**TIMEOUT)
async def test_sibling_relays_apart(dut):
    """Two siblings relay each sequence at their own fit plus their own backoff."""
    env = await start_env(dut, 151, [60.0, -150.0, 85.0, -20.0],
                          watchdog_cycles=ROOT_TIMEOUT + 20 * SYNC_PERIOD)
    configs = [flood_config(0x0001, eligible=True)]
    configs += [flood_config(node_id, eligible=True) for node_id in SIBLING_IDS]
    configs += [flood_config(0x0023)]
    for a, b in ((0, 1), (0, 2), (1, 2), (1, 3), (2, 3)):
        env.air.connect(a, b)
    sequences = [draw_sequence(node_id, BACKOFF_EXP, 9) for node_id in SIBLING_IDS]
    for k in range(1, 9):
        draws = [sequence[k] for sequence in sequences]
        assert abs(draws[0] - draws[1]) >= 2, f"relay draw {k} of the siblings: {draws}"
    await configure_all(env, configs)

    # Enable the root first, then the siblings and their shared neighbour
    await env.nodes[0].enable(root_eligible=True)
    await wait_for(env.nodes[0], lambda s: s.role == Role.ROOT, ROOT_TIMEOUT + BACKOFF_WINDOW + 2000,
                   step=1000, what="election of node 0")
    await enable_all(env, configs, [1, 2, 3])
    enabled = {i: env.nodes[i].current_edge for i in (1, 2, 3)}
    await converge(env, [1, 2, 3], 4 * SYNC_PERIOD)
    await wait_ticks(env, 4 * SYNC_PERIOD)
    for a, b in list(env.air.links):
        env.air.disconnect(a, b)
    await wait_ticks(env, 300)

    # Replay each sibling's arrivals through its model to get the release of every relay
    delays = set()
    starts = {}
    for i in (1, 2):
        node = env.nodes[i]
        mapping = await local_map(node)
        model = FloodNode(configs[i])
        arrivals = []
        for frame in env.air.frames:
            for receiver, sfd_edge, _ in frame.deliveries:
                if receiver != i or sfd_edge <= enabled[i] or frame.faults.get(i) is not None:
                    continue
                fields = decode(frame, template_for(configs[frame.tx].node_id))
                last = last_byte_edge(node, sfd_edge)
                if fields is not None and last is not None:
                    arrivals.append((last, fields))
        arrivals.sort(key=lambda item: item[0])
        model.enable(mapping.local(enabled[i]))
        for last, fields in arrivals:
            local = mapping.local(last)
            model.receive_frame(local, frame_model(fields))
        model.advance(mapping.local(node.current_edge))
        release = {seq: end for seq, _, end in model.backoffs}
        for frame, fields in sync_frames(env, configs, tx=i):
            offset = mapping.local(frame.attempt.first_edge) - release.get(fields.seq, 0)
            delays.add(offset)
            starts[(i, fields.seq)] = frame
            dut._log.info("node %d: relay of seq %d offered %d ticks after its model release",
                          i, fields.seq, offset)
    dut._log.info("BACKOFF_RELEASE sibling delays %s", sorted(delays))
    assert len(delays) == 1 and min(delays) >= 0, f"release to first valid delays {sorted(delays)}"

    # Check that the shared neighbour got both relays of every sequence, apart
    pairs = 0
    for (i, seq), frame in starts.items():
        other = starts.get((3 - i, seq))
        if i != 1 or other is None:
            continue
        edges = [dict((b, e) for b, e, _ in f.deliveries).get(3) for f in (frame, other)]
        assert None not in edges, f"seq {seq}: a relay was not delivered at node 3 ({edges})"
        gap = abs(edges[0] - edges[1])
        dut._log.info("seq %d: sibling SFDs at node 3 %d cycles apart", seq, gap)
        assert gap >= BACKOFF_UNIT + BACKOFF_UNIT // 2, f"seq {seq}: SFDs {gap} cycles apart"
        pairs += 1
    assert pairs >= 5, f"only {pairs} sequences relayed by both siblings"
    assert not env.collisions.dropped, f"collisions {env.collisions.dropped}"
    await replay_counters(env, configs, dut._log, enabled=enabled)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_newer_sequence_during_relay(dut):
    """A newer sequence replaces a relay in its backoff, and follows a committed relay."""
    env, cfg, node, mapping = await directed_setup(dut, 161, ppm=-72.0, irq_names=(),
                                                   node_id=0x0111, eligible=True)
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0009, address=0x0090)
    template = template_for(cfg.node_id)

    # Lock, then relay until the next backoff is at least three units
    send_edge = node.current_edge
    _, last, _ = await target.deliver(root)
    frame_edges = last - send_edge
    for _ in range(6):
        await node.cycles(SYNC_PERIOD)
        await target.deliver(root)
        apply = mapping.edge(target.model.fit["apply_at"])
        if (await status(node)).in_sync and target.pending_backoff() >= 3 * BACKOFF_UNIT:
            break
    assert target.pending_backoff() >= 3 * BACKOFF_UNIT, "no long backoff in the LFSR sequence"

    # A newer sequence lands 20 cycles into the relay's backoff
    replaced = root.seq
    dut._log.info("relay of seq %d: fit at edge %d, backoff %d ticks", replaced, apply,
                  target.pending_backoff())
    await node.wait_edge(apply + 20 - frame_edges - CLASSIFY_DELAY)
    fields, last, _ = await target.deliver(root)
    dut._log.info("seq %d arrived %d cycles after the fit of seq %d", fields.seq,
                  last + CLASSIFY_DELAY - apply, replaced)
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 400)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences %s", sent)
    assert replaced not in sent, f"relay of seq {replaced} sent after a newer sequence"
    assert sent[-1] == fields.seq, f"relay of the newer seq {fields.seq} missing: {sent}"

    # A newer sequence while the next relay is committed and waits for tx_start
    await node.cycles(SYNC_PERIOD - APPLY_LATENCY)
    count = len(node.radio.attempts)
    node.radio.plan(AttemptPlan(start_delay=APPLY_LATENCY + 2 * BACKOFF_WINDOW))
    committed, _, _ = await target.deliver(root)
    attempt = await next_attempt(node, count, APPLY_LATENCY + BACKOFF_WINDOW + 400)
    assert attempt is not None, f"no relay of seq {committed.seq}"
    await node.cycles(100)
    newer, last, _ = await target.deliver(root)
    await node.wait_edge(attempt.first_edge + APPLY_LATENCY + 2 * BACKOFF_WINDOW + 100)
    assert attempt.completed, "the committed relay did not complete"
    follow = await next_attempt(node, count + 1, 2 * BACKOFF_WINDOW + 400)
    assert follow is not None, f"no relay of seq {newer.seq} after the committed one"
    await node.cycles(100)
    sent = [decode(frame, template) for frame in node.radio.frames[-2:]]
    dut._log.info("committed relay ended at edge %d, next offered at edge %d, relays %s",
                  attempt.end_edge, follow.first_edge, [(f.seq, f.hop) for f in sent])
    assert [(f.seq, f.hop) for f in sent] == [(committed.seq, 1), (newer.seq, 1)], f"{sent}"
    assert follow.first_edge > attempt.end_edge, "new relay offered before the committed one ended"
    follower.stop()

    # Relays released while no frame was committed reach the radio after one delay
    kinds = [kind for kind, _, _ in follower.offsets]
    dut._log.info("release to first valid: %s", follower.offsets)
    findings.expect(all(kind == "relay" for kind in kinds), f"attempt kinds {kinds}")
    delays = {offset for kind, seq, offset in follower.offsets if seq != newer.seq}
    findings.expect(delays == {RELEASE_TO_VALID}, f"release to first valid delays {sorted(delays)}, "
                    f"expected {RELEASE_TO_VALID}")
    findings.expect(follower.offsets[-1][2] > min(delays),
                    "relay queued behind a committed frame left at its own release")
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_late_copy_after_timeout(dut):
    """A late copy of a relayed sequence, adopted after a timeout to unsynced, is never relayed."""
    env, cfg, node, mapping = await directed_setup(dut, 171, ppm=-51.0, irq_names=())
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0011, address=0x0111)
    template = template_for(cfg.node_id)

    # Lock, then relay sequences 2 and 3
    for _ in range(3):
        await target.deliver(root)
        await node.cycles(SYNC_PERIOD)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    assert sent == [2, 3], f"relayed sequences {sent}"
    assert target.model.last_committed == (root.root_id, 3), target.model.last_committed

    # Time out to unsynced at the model's instant
    timeout = mapping.edge(target.model.deadline())
    await node.wait_edge(timeout - 40)
    current = await status(node)
    assert current.role == Role.FOLLOWER, f"timed out before the model's instant: {current}"
    await node.wait_edge(timeout + 40)
    current = await target.check_status("after the root timeout")
    assert current.role == Role.UNSYNCED, f"{current}"

    # A late copy of sequence 2 is adopted without a relay, and so is a copy of sequence 3
    _, _, decision = await target.deliver(root, seq=2)
    assert decision.row == Row.ADOPT and decision.relay_hop is None, f"model {decision}"
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    await target.check_status("late copy of sequence 2 adopted")
    _, _, decision = await target.deliver(root, seq=3)
    assert decision.row == Row.ACCEPT and decision.relay_hop is None, f"model {decision}"
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    current = await target.check_status("copy of sequence 3 accepted")
    assert current.locked and current.in_sync, f"{current}"
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    assert sent == [2, 3], f"relayed sequences {sent} after the late copies"

    # The next sequence is newer than the remembered one and is relayed once
    root.seq = 3
    _, _, decision = await target.deliver(root)
    assert decision.relay_hop == 1, f"model {decision}"
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW + 1000)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences: %s", sent)
    assert sent == [2, 3, 4], f"relayed sequences {sent}"
    follower.stop()
    follower.check(findings, kinds=("relay",))
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


async def relay_and_time_out(target, root, sequences):
    """Feed sequences one period apart, then wait for the timeout to unsynced; returns the relays sent."""
    node = target.node
    template = template_for(target.model.cfg.node_id)
    root.seq = sequences[0] - 1
    for _ in sequences:
        await target.deliver(root)
        await node.cycles(SYNC_PERIOD)
    timeout = target.map.edge(target.model.deadline())
    await node.wait_edge(timeout + 40)
    current = await target.check_status("after the root timeout")
    assert current.role == Role.UNSYNCED, f"{current}"
    return [decode(frame, template).seq for frame in node.radio.frames]


async def deliver_each(target, root, sequences, relayed):
    """Deliver sequences one period apart and check each decision's relay against relayed."""
    for seq in sequences:
        _, _, decision = await target.deliver(root, seq=seq)
        assert decision.accepted, f"seq {seq}: model {decision}"
        wanted = 1 if seq in relayed else None
        assert decision.relay_hop == wanted, f"seq {seq}: model relay hop {decision.relay_hop}, test expects {wanted}"
        await target.node.cycles(SYNC_PERIOD)


@cocotb.test(**TIMEOUT)
async def test_restart_fifth_sync_relayed(dut):
    """After a relay of sequence 40 and a timeout, a root that restarts at 1 is relayed from sequence 5."""
    env, cfg, node, mapping = await directed_setup(dut, 181, ppm=63.0, irq_names=())
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0011, address=0x0111)
    template = template_for(cfg.node_id)

    # Relay sequences 39 and 40, then time out
    sent = await relay_and_time_out(target, root, [38, 39, 40])
    assert sent == [39, 40], f"relayed sequences {sent}"
    assert target.model.last_committed == (root.root_id, 40), target.model.last_committed

    # Refuse sequences 1 to 4 of the restarted root
    env.air.root_restarted(root.root_id)
    await deliver_each(target, root, [1, 2, 3, 4], relayed=())
    current = await target.check_status("after four refused syncs")
    assert current.locked and current.in_sync, f"{current}"
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences after four refused syncs: %s", sent)
    assert sent == [39, 40], f"relayed sequences {sent}, none of 1 to 4 may be relayed"
    assert [memory for _, memory in target.model.memory_clears] == [(root.root_id, 40)]

    # Relay sequence 5 and the next one
    await deliver_each(target, root, [5, 6], relayed=(5, 6))
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences: %s", sent)
    assert sent == [39, 40, 5, 6], f"relayed sequences {sent}, sequence 5 is the first after the restart"
    follower.stop()
    follower.check(findings, kinds=("relay",))
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_three_refusals_then_newer(dut):
    """Three refused late copies and a newer sequence restart the refusal count, so no copy is relayed twice."""
    env, cfg, node, mapping = await directed_setup(dut, 183, ppm=-117.0, irq_names=())
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0011, address=0x0111)
    template = template_for(cfg.node_id)

    # Relay sequences 39 and 40, then time out
    sent = await relay_and_time_out(target, root, [38, 39, 40])
    assert sent == [39, 40], f"relayed sequences {sent}"

    # Refuse late copies of 37 to 39, then relay the newer sequence 41
    await deliver_each(target, root, [37, 38, 39, 41], relayed=(41,))
    assert target.model.last_committed == (root.root_id, 41), target.model.last_committed
    assert target.model.refusals == 0 and not target.model.memory_clears
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    assert sent == [39, 40, 41], f"relayed sequences {sent}"

    # Time out again and refuse copies of 38 to 40, each relayed before
    timeout = mapping.edge(target.model.deadline())
    await node.wait_edge(timeout + 40)
    current = await target.check_status("after the second timeout")
    assert current.role == Role.UNSYNCED, f"{current}"
    await deliver_each(target, root, [38, 39, 40], relayed=())
    assert target.model.refusals == 3 and target.model.last_committed == (root.root_id, 41)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences after the second timeout: %s", sent)
    assert Counter(sent).most_common(1)[0][1] == 1, f"relayed sequences {sent}, a copy was relayed twice"
    assert sent == [39, 40, 41], f"relayed sequences {sent}"

    # Relay the next newer sequence once
    await deliver_each(target, root, [42], relayed=(42,))
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences: %s", sent)
    assert sent == [39, 40, 41, 42], f"relayed sequences {sent}"
    follower.stop()
    follower.check(findings, kinds=("relay",))
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_refusal_count_restarts_at_epoch(dut):
    """Refusals of a restarted root and late copies after a second timeout do not add up, so no copy is relayed twice."""
    env, cfg, node, mapping = await directed_setup(dut, 187, ppm=88.0, irq_names=())
    findings = Findings(dut._log)
    target = DirectedNode(env, 0, cfg, mapping)
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0011, address=0x0111)
    template = template_for(cfg.node_id)

    # Relay sequences 39 and 40, then time out
    sent = await relay_and_time_out(target, root, [38, 39, 40])
    assert sent == [39, 40], f"relayed sequences {sent}"

    # Refuse sequences 1 and 2 of the restarted root, then time out again
    env.air.root_restarted(root.root_id)
    await deliver_each(target, root, [1, 2], relayed=())
    assert target.model.refusals == 2 and target.model.last_committed == (root.root_id, 40)
    timeout = mapping.edge(target.model.deadline())
    await node.wait_edge(timeout + 40)
    current = await target.check_status("after the second timeout")
    assert current.role == Role.UNSYNCED, f"{current}"

    # Refuse late copies of 38 to 40 in the new epoch, which the two earlier refusals no longer join
    await deliver_each(target, root, [38, 39, 40], relayed=())
    assert target.model.refusals == 3 and target.model.last_committed == (root.root_id, 40)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences after the late copies: %s", sent)
    assert sent == [39, 40], f"relayed sequences {sent}, sequence 40 relayed a second time"

    # Relay the next newer sequence once
    await deliver_each(target, root, [41], relayed=(41,))
    await node.cycles(APPLY_LATENCY + BACKOFF_WINDOW)
    sent = [decode(frame, template).seq for frame in node.radio.frames]
    dut._log.info("relayed sequences: %s", sent)
    assert sent == [39, 40, 41], f"relayed sequences {sent}"
    follower.stop()
    follower.check(findings, kinds=("relay",))
    await target.check_counters("end")
    report_coverage(dut)
    findings.done()


def frame_air_ticks(cfg):
    """Cycles from a sync request to the receiver's decision on its frame, with margin."""
    return ROOT_SYNC_TO_VALID + 1 + TX_LATENCY // 64 + RX_LATENCY // 64 + 2 \
        + frame_ticks(template_for(cfg.node_id).length) + CLASSIFY_DELAY + 8


@cocotb.test(**TIMEOUT)
async def test_cold_start_shared_low_bits(dut):
    """Node IDs that share their low byte draw different staggers, so exactly one elects itself."""
    ids = [0x0101, 0x0201, 0x0301]
    ppm = [-88.0, 12.0, 131.0]
    env = await start_env(dut, 13, ppm, watchdog_cycles=ROOT_TIMEOUT + 20 * SYNC_PERIOD)
    findings = Findings(dut._log)
    configs = [flood_config(node_id, eligible=True) for node_id in ids]
    mesh(env, len(ids))
    await configure_all(env, configs)
    maps = [await local_map(node) for node in env.nodes]

    # Check that the model gives the three nodes different staggers
    staggers = [draw_sequence(node_id, BACKOFF_EXP, 1)[0] for node_id in ids]
    dut._log.info("ids %s share bits 7:0, model staggers %s slots", [hex(i) for i in ids], staggers)
    assert len(set(staggers)) == len(ids), f"equal staggers {staggers}"

    # Enable the three nodes together and place each election with the model
    tasks = [cocotb.start_soon(enable_at(node, cfg)) for node, cfg in zip(env.nodes, configs)]
    enabled = [await task for task in tasks]
    watch = RoleWatch(env)
    models = [FloodNode(cfg) for cfg in configs]
    for model, mapping, edge in zip(models, maps, enabled):
        model.enable(mapping.local(edge))
    elections = [mapping.edge(model.deadline()) for model, mapping in zip(models, maps)]
    times = [node.edge_time(edge) for node, edge in zip(env.nodes, elections)]
    first = min(range(len(ids)), key=lambda i: times[i])
    tick = env.nodes[first].tick_fs
    gaps = sorted((times[i] - times[first]) / tick for i in range(len(ids)) if i != first)
    dut._log.info("enable edges %s, model elections at edges %s, node %d first, others %s ticks later",
                  enabled, elections, first, [f"{gap:.1f}" for gap in gaps])
    assert gaps[0] > frame_air_ticks(configs[first]), (
        "the model's elections are too close for the first sync to arrive before the next")
    assert first == min(range(len(ids)), key=lambda i: ids[i]), "premise: lowest ID elects first"

    # Check the first sync on air against the model's election
    frame = await env.air.wait_frame(timeout_cycles=ROOT_TIMEOUT + 2 * BACKOFF_WINDOW + 2000)
    fields = decode(frame, template_for(configs[frame.tx].node_id))
    dut._log.info("first sync from node %d offered at edge %d: %s", frame.tx,
                  frame.attempt.first_edge, fields)
    assert frame.tx == first and (fields.root, fields.seq, fields.hop) == (ids[first], 1, 0), (
        f"first sync from node {frame.tx}: {fields}")
    findings.expect(frame.attempt.first_edge == elections[first] + ROOT_SYNC_TO_VALID,
                    f"first sync offered at edge {frame.attempt.first_edge}, model election at "
                    f"{elections[first]}")

    # Run on and check one root, followers at hop 1 and a single sync source
    await wait_ticks(env, 4 * SYNC_PERIOD)
    watch.stop()
    states = [await status(node) for node in env.nodes]
    for i, state in enumerate(states):
        dut._log.info("node %d (id %#x): %s", i, ids[i], state)
        if i == first:
            assert state.role == Role.ROOT, f"node {i}: {state}"
        else:
            assert (state.role, state.root, state.hop) == (Role.FOLLOWER, ids[first], 1), (
                f"node {i}: {state}")
            assert state.locked and state.in_sync, f"node {i} not in sync: {state}"
    roots = {index for index, _, _, new in watch.transitions if new == Role.ROOT}
    assert roots <= {first}, f"nodes {roots} became root, only node {first} may"
    syncs = [frame for frame, fields in sync_frames(env, configs) if fields.hop == 0]
    senders = {frame.tx for frame in syncs}
    assert senders == {first}, f"hop-0 senders {senders}"
    others = {i for i in range(len(ids)) if i != first}
    for frame in syncs:
        reached = {receiver for receiver, _, _ in frame.deliveries if frame.faults.get(receiver) is None}
        assert reached == others, f"sync from edge {frame.start_edge} reached only {reached} (collided)"
    dut._log.info("%d syncs from node %d reached both others; relay collisions %s", len(syncs), first,
                  env.collisions.dropped)
    check_one_relay_per_sequence(env, configs)
    report_coverage(dut)
    findings.done()


@cocotb.test(**TIMEOUT)
async def test_node_id_zero_seed(dut):
    """NODE_ID 0 seeds the LFSR with 1, so its stagger and relay draws are those of the model."""
    relays = 5
    env = await start_env(dut, 191, [-74.0, 58.0],
                          watchdog_cycles=2 * ROOT_TIMEOUT + (relays + 6) * SYNC_PERIOD)
    findings = Findings(dut._log)
    draws = draw_sequence(0x0000, BACKOFF_EXP, relays + 2)
    dut._log.info("model draws of NODE_ID 0 at BACKOFF_EXP %d: %s", BACKOFF_EXP, draws)
    assert all(draws), "premise: a zero draw cannot tell a seed of 1 from an LFSR stuck at zero"

    # Elect a lone root-eligible node with NODE_ID 0 at the model's instant
    cfg = flood_config(0x0000, eligible=True)
    node = env.nodes[0]
    await configure(node, cfg)
    mapping = await local_map(node)
    enabled = await enable_at(node, cfg)
    target = DirectedNode(env, 0, cfg, mapping)
    target.model.enable(mapping.local(enabled))
    election = mapping.edge(target.model.deadline())
    dut._log.info("model: election %d cycles after enable, stagger %d slots", election - enabled,
                  target.model.stagger // BACKOFF_UNIT)
    await node.wait_edge(election - 40)
    assert (await status(node)).role == Role.UNSYNCED, "elected before ROOT_TIMEOUT + stagger"
    first = await env.air.wait_frame(tx=0, timeout_cycles=SYNC_PERIOD)
    fields = decode(first, template_for(cfg.node_id))
    dut._log.info("first sync %s offered at edge %d", fields, first.attempt.first_edge)
    assert (fields.root, fields.seq, fields.hop) == (0x0000, 1, 0), f"first sync {fields}"
    findings.expect(first.attempt.first_edge == election + ROOT_SYNC_TO_VALID,
                    f"first sync offered at edge {first.attempt.first_edge}, model election at "
                    f"{election}, expected {ROOT_SYNC_TO_VALID} cycles later")
    target.model.advance(target.now_local())
    await target.check_status("after the election")

    # Feed a follower with NODE_ID 0 and check every relay release against the model's draws
    cfg = flood_config(0x0000)
    node = env.nodes[1]
    await configure(node, cfg)
    await node.enable()
    target = DirectedNode(env, 1, cfg, await local_map(node))
    follower = TxFollower(target)
    root = VirtualRoot(env, 0x0011, address=0x0111)
    for _ in range(relays + 1):
        await target.deliver(root)
        await node.cycles(SYNC_PERIOD)
    follower.stop()
    sent = [decode(frame, template_for(cfg.node_id)).seq for frame in node.radio.frames]
    dut._log.info("follower relayed sequences %s, releases %s", sent, follower.offsets)
    assert sent == list(range(2, relays + 2)), f"relayed sequences {sent}"
    follower.check(findings, kinds=("relay",))
    await target.check_status("follower at the end")
    await target.check_counters("follower at the end")
    report_coverage(dut)
    findings.done()


# Siblings whose relay draws at BACKOFF_EXP 3 take every pair of different values within 46 draws
PAIR_IDS = (0x7239, 0xAF1B)
PAIR_EXP = 3


def sequences_to_cover(ids, exp):
    """Sequences from the first that both siblings must relay for every pair of different draws.

    Sequence s takes relay draw s, and the relay of sequence 1 is dropped at its unlocked fit.
    """
    wanted = {(a, b) for a in range(1 << exp) for b in range(a + 1, 1 << exp)}
    draws = [draw_sequence(node_id, exp, 200) for node_id in ids]
    seen = set()
    for seq in range(2, 200):
        seen.add(tuple(sorted((draws[0][seq], draws[1][seq]))))
        if wanted <= seen:
            return seq
    raise AssertionError("the siblings' draws never cover every pair")


def send_to_all(env, sender, receivers, lead=12):
    """Inject one sync frame at several receivers with one SFD instant; returns fields and last edges."""
    sender.seq = (sender.seq + 1) & 0xFFFF
    sfd_fs = max(env.nodes[i].edge_time(env.nodes[i].last_edge() + lead) for i in receivers)
    fields = SyncFields(root=sender.root_id, seq=sender.seq, hop=0,
                        time=round(sender.time_at(sfd_fs) * (1 << 16)) & AIR_MASK, corr=0,
                        src=sender.address)
    data = air_bytes(sender.psdu(fields))
    return fields, {i: env.air.inject(env.nodes[i], data, sfd_fs)[2] for i in receivers}


@cocotb.test(**TIMEOUT)
async def test_sibling_draw_pairs(dut):
    """Sibling relays with different backoff draws never leave in one cycle, for every pair of draws."""
    count = sequences_to_cover(PAIR_IDS, PAIR_EXP)
    round_cycles = APPLY_LATENCY + ((1 << PAIR_EXP) - 1) * BACKOFF_UNIT + 300
    env = await start_env(dut, 181, [47.0, -133.0],
                          watchdog_cycles=(count + 4) * round_cycles + 20_000)
    findings = Findings(dut._log)
    configs = [flood_config(node_id, backoff_exp=PAIR_EXP) for node_id in PAIR_IDS]
    await configure_all(env, configs)
    await enable_all(env, configs)
    await wait_ticks(env, 100)
    targets = [DirectedNode(env, i, cfg, await local_map(env.nodes[i])) for i, cfg in enumerate(configs)]
    followers = [TxFollower(target) for target in targets]
    root = VirtualRoot(env, 0x0005, address=0x0105)
    dut._log.info("%d sequences give the siblings every pair of draws at BACKOFF_EXP %d",
                  count, PAIR_EXP)

    # Feed one sync to both siblings per round, after the relays of the one before
    draws = {}
    for _ in range(count):
        fields, lasts = send_to_all(env, root, [0, 1])
        for target in targets:
            if target.node.last_edge() < lasts[target.index] + 4:
                await target.node.wait_edge(lasts[target.index] + 4)
            local = target.map.local(lasts[target.index])
            decision = target.model.receive_frame(local, frame_model(fields))
            cover_row(decision.row)
        draws[fields.seq] = tuple(target.pending_backoff() // BACKOFF_UNIT for target in targets)
        await wait_ticks(env, round_cycles)
    for follower in followers:
        follower.stop()

    # Check every release against the model, then the distance of every pair with different draws
    offsets = {offset for follower in followers for kind, _, offset in follower.offsets}
    kinds = {kind for follower in followers for kind, _, _ in follower.offsets}
    dut._log.info("BACKOFF_RELEASE release to first valid %s ticks, kinds %s", sorted(offsets), kinds)
    findings.expect(kinds == {"relay"} and offsets == {RELEASE_TO_VALID},
                    f"release to first valid {sorted(offsets)}, kinds {kinds}, expected "
                    f"{RELEASE_TO_VALID} for relays only")
    offered = [{decode(frame, template_for(cfg.node_id)).seq: frame for frame in node.radio.frames}
               for node, cfg in zip(env.nodes, configs)]
    covered = set()
    for seq, pair in sorted(draws.items()):
        if seq not in offered[0] or seq not in offered[1]:
            assert seq == 1, f"seq {seq}: relays from {[seq in sent for sent in offered]} of the siblings"
            continue
        frames = [offered[i][seq] for i in (0, 1)]
        times = [env.nodes[i].edge_time(frames[i].attempt.first_edge) for i in (0, 1)]
        gap = Fraction(times[1] - times[0], env.nodes[0].tick_fs)
        dut._log.info("seq %d: draws %s, node 1 offered %.2f ticks after node 0", seq, pair, float(gap))
        if pair[0] == pair[1]:
            continue
        covered.add(tuple(sorted(pair)))
        wanted = (pair[1] - pair[0]) * BACKOFF_UNIT
        assert abs(gap) >= 1, f"seq {seq}: draws {pair} left in one cycle"
        assert abs(gap - wanted) <= 2, f"seq {seq}: draws {pair} {float(gap):.2f} ticks apart, model {wanted}"
    missing = {(a, b) for a in range(1 << PAIR_EXP) for b in range(a + 1, 1 << PAIR_EXP)} - covered
    assert not missing, f"draw pairs never relayed by both siblings: {sorted(missing)}"
    for target in targets:
        await target.check_counters(f"node {target.index}")
    report_coverage(dut)
    findings.done()


def frame_at(target, sender, decision_local, hop, seq):
    """Drive a sync frame that is classified at decision_local; returns fields, last edge."""
    node = target.node
    fields = SyncFields(root=sender.root_id, seq=seq, hop=hop, corr=0, src=sender.address)
    length = len(air_bytes(sender.psdu(fields)))
    last = target.map.edge(decision_local - CLASSIFY_DELAY)
    sfd_edge = last - length
    sfd_fs = node.edge_time(sfd_edge) - round(Fraction(RX_LATENCY * node.tick_fs, 64))
    fields.time = round(sender.time_at(sfd_fs) * (1 << 16)) & AIR_MASK
    assert node.rx.send_frame(sfd_edge, air_bytes(sender.psdu(fields)), 0) == last
    return fields, last


async def decide_at(target, sender, decision_local, hop, seq):
    """Send a frame decided at decision_local and feed it to the model."""
    fields, last = frame_at(target, sender, decision_local, hop, seq)
    await target.node.wait_edge(last + 4)
    decision = target.model.receive_frame(decision_local - CLASSIFY_DELAY, frame_model(fields))
    cover_row(decision.row)
    target.node.log.info("node %d: seq %d hop %d from %#x decided at local %d (prescaler %d) -> %s",
                         target.index, seq, hop, fields.src, decision_local,
                         decision_local % UNIT_TICKS, decision.row.value)
    return decision


@cocotb.test(**TIMEOUT)
async def test_stale_parent_boundary(dut):
    """The parent goes stale exactly in the cycle after the 2 x SYNC_PERIOD-th unit boundary."""
    env, cfg, node, mapping = await directed_setup(dut, 191, ppm=73.0, irq_names=())
    target = DirectedNode(env, 0, cfg, mapping)
    parent = VirtualRoot(env, 0x0006, address=0x0160)
    worse = VirtualRoot(env, 0x0006, address=0x0161)
    units = cfg.stale_units()

    # Lock on three syncs from the parent
    for _ in range(3):
        await target.deliver(parent)
        await node.cycles(SYNC_PERIOD)
    await target.check_status("locked on the parent")

    async def round_trip(start_prescaler, offset):
        """Parent sync decided at a prescaler value, then a worse sender at stale + offset."""
        now = target.now_local() + 200
        start = now + (start_prescaler - now) % UNIT_TICKS
        parent.seq = (parent.seq + 1) & 0xFFFF
        decision = await decide_at(target, parent, start, 0, parent.seq)
        assert decision.row == Row.ACCEPT, f"parent sync: model {decision.row}"
        stale = target.model.expiry(start, units)
        dut._log.info("timer started at local %d, prescaler %d: stale from local %d (%d cycles)",
                      start, start % UNIT_TICKS, stale, stale - start)
        await node.wait_edge(mapping.edge(stale + offset) - 200)
        before = await counters(node)
        seq = (parent.seq + 1) & 0xFFFF
        decision = await decide_at(target, worse, stale + offset, 2, seq)
        after = await counters(node)
        accepted = after["sync_accept"] - before["sync_accept"]
        current = await target.check_status(f"worse sender at stale {offset:+d}")
        dut._log.info("worse sender at stale %+d: %d accepted, model %s, %s", offset, accepted,
                      decision.row.value, current)
        assert accepted == int(decision.accepted), (
            f"worse sender decided at stale {offset:+d}: {accepted} accepted, model {decision.row.value}")
        parent.seq = seq
        return decision.row

    # A timer started on a boundary cycle, with the worse sender one cycle early
    assert await round_trip(UNIT_TICKS - 1, -1) == Row.OTHER_SENDER
    await target.check_counters("one cycle before stale")

    # A timer started just after a boundary, with the worse sender in the first stale cycle
    assert await round_trip(0, 0) == Row.ACCEPT
    await target.check_counters("first stale cycle")
    report_coverage(dut)
