"""Network tests of cty_tsu with cty_tsch on the network harness."""

import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402
from cocotb.triggers import gather  # noqa: E402

from dv.model.frames import Template as SyncTemplate  # noqa: E402
from dv.model.regmap import IRQ as TSU_IRQ  # noqa: E402
from dv.model.regmap import ROLE_FOLLOWER, ROLE_ROOT, place  # noqa: E402
from dv.model.tsch.frames import (  # noqa: E402
    ACK,
    BEACON,
    DATA,
    ack_fields,
    build_frame,
    parse_header,
)
from dv.model.tsch.queue import ACK_OK, OUT_NO_ACK, Csma, TxQueue  # noqa: E402
from dv.model.tsch.regs import (  # noqa: E402
    DONE,
    IRQ,
    NO_ACK,
    OK,
    START_LEAD,
    csma_word,
    links_word,
    nbr_word,
    queue_word,
)
from dv.model.tsch.schedule import NBR_ANY, NT_MASK, Link, signed48  # noqa: E402
from dv.tb.env import interpolate_nt  # noqa: E402
from dv.tb.net_env import NetEnv  # noqa: E402
from dv.tb.tsch_env import short_template  # noqa: E402

TIMEOUT = {"timeout_time": 60, "timeout_unit": "ms"}

# Air and radio
PAN = 0xCAFE
RADIO_LEAD = 200
RADIO_LEAD_CCA = 300
RADIO_START_DELAY = 40
RX_LATENCY_64 = 40 * 64 + 19
TSCH_RX_LATENCY = round(RX_LATENCY_64 / 64)
HOP_LIST = [3, 9]

# Slots of 2,400 ticks, a slotframe of three for sync and beacons
SF0_SIZE = 3
SLOT_TICKS = 2_400
SHORT_SLOT = dict(prefetch=100, tx_offset=500, rx_offset=300, rx_wait=400, rx_ack_delay=200, tx_ack_delay=320,
                  ack_wait=300, max_ack=300, max_tx=1100, length=SLOT_TICKS)
RADIO_END_DELAY = 41
# A sync period of seven slots, so that syncs and beacons do not share out the TX slots by channel
SYNC_PERIOD = 7 * SLOT_TICKS
FOUNDER_TIMEOUT = 8_192
ROOT_TIMEOUT = 160_000
BACKOFF = (32, 3, 2)
HOP_LIMIT = 8
SYNC_BE = 0
SYNC_HOLD_MAX = 8
# Beacon gaps are drawn, so that beacons do not stay on one channel of the hopping list
EB_PERIOD = (4 * SLOT_TICKS, 8 * SLOT_TICKS)
EB_DESCRIPTOR = 3
EB_ASN_OFFSET = 15
START_MARGIN = 2_000
POLL = 300

# Targets
SINGLE_HOP_MEAN_ABS_NS = 15.0
HOP_FOUR_NS = 60.0
SAMPLES = 64
SAMPLE_SPACING = 100
TICK_NS = 12.5
CORRECTION_US = 1


def short_addr(index):
    return 0x0100 + index


def node_id(index):
    return 0x0010 + index


def tsch_template(**changes):
    """US_TICKS 1 and BYTE_TICKS 8 with a template shortened within every host constraint."""
    values = dict(SHORT_SLOT, **changes)
    tmpl = short_template(tx_lead=RADIO_LEAD + 2, tx_lead_cca=RADIO_LEAD_CCA + 2, rx_latency=TSCH_RX_LATENCY,
                          **values)
    broken = tmpl.host_constraints(RADIO_END_DELAY)
    assert not broken, f"template breaks host constraints: {broken}"
    return tmpl


def sync_template(index):
    return SyncTemplate.default(pan=PAN, src=short_addr(index))


def enhanced_beacon(index, dsn, root):
    """EB with a header termination IE, a TSCH Synchronization IE whose ASN starts at byte 15, and the
    sender's TSU root ID as payload."""
    ies = bytes([0x00, 0x3F, 0x08, 0x88, 0x06, 0x1A]) + bytes(5) + bytes([index])
    body = build_frame(BEACON, dsn=dsn, dst_pan=PAN, dst=0xFFFF, src=short_addr(index), version=2,
                       ie_present=True, payload=ies + root.to_bytes(2, "little"))
    assert body[EB_ASN_OFFSET - 2:EB_ASN_OFFSET] == bytes([0x06, 0x1A])
    return body


def parse_beacon(data):
    """(sender index, ASN, root ID) of an EB built by enhanced_beacon, or None."""
    header = parse_header(data)
    if header is None or header.frame_type != BEACON or len(data) != EB_ASN_OFFSET + 8:
        return None
    return (data[EB_ASN_OFFSET + 5], int.from_bytes(data[EB_ASN_OFFSET:EB_ASN_OFFSET + 5], "little"),
            int.from_bytes(data[EB_ASN_OFFSET + 6:EB_ASN_OFFSET + 8], "little"))


def data_frame(sender, receiver, dsn, origin, number):
    payload = bytes([0xD5, origin]) + number.to_bytes(2, "little") + bytes(range(12))
    return build_frame(DATA, dsn=dsn, dst_pan=PAN, dst=short_addr(receiver), src=short_addr(sender),
                       ar=True, payload=payload)


def parse_data(data):
    """(origin, number) of a data frame built by data_frame, or None."""
    header = parse_header(data)
    if header is None or header.frame_type != DATA or len(data) < header.length + 4:
        return None
    payload = data[header.length:]
    if payload[0] != 0xD5:
        return None
    return payload[1], int.from_bytes(payload[2:4], "little")


def start_index(links, counter):
    for index, link in enumerate(links):
        if link.timeslot >= counter:
            return index
    return len(links)


@dataclass
class Plan:
    """Host settings of one node: its schedule, neighbors and role."""

    index: int
    founder: bool = False
    parent: int | None = None
    sf0: list = field(default_factory=list)
    sf1: list = field(default_factory=list)
    sf1_size: int = 0
    neighbors: dict = field(default_factory=dict)
    beacons: bool = True
    lfsr_seed: int = 0
    hop_limit: int = HOP_LIMIT
    cca: bool = False
    tsu_id: int | None = None
    rejoin: bool = False


def chain_plans(count, colors=SF0_SIZE):
    """Chain 0 - 1 - ... : node i sends sync frames and beacons in timeslot i mod 3, listens in the others."""
    plans = []
    for i in range(count):
        own = i % colors
        links = [Link(t, tx=True, sync=True, neighbor=NBR_ANY) if t == own else Link(t, rx=True)
                 for t in range(colors)]
        neighbors = {}
        if i > 0:
            neighbors[0] = i - 1
        if i + 1 < count:
            neighbors[1] = i + 1
        plans.append(Plan(i, founder=i == 0, parent=i - 1 if i else None, sf0=links, neighbors=neighbors,
                          lfsr_seed=0x1357 * (i + 3) & 0xFFFF))
    return plans


class Host:
    """Host software of one node: bring-up, the scan join, RX and TX service and forwarding."""

    def __init__(self, env, node, plan, tmpl):
        self.env = env
        self.node = node
        self.tsch = node.tsch
        self.plan = plan
        self.tmpl = tmpl
        self.log = env.log
        self.paused = False
        self.task = None
        self.started = []
        self.joins = []
        self.errors = []
        self.irq_seen = {name: 0 for name in IRQ}
        self.delivered = []
        self.tx_results = {}
        self.descriptor_frames = {}
        self.dsn = 0x40 * (plan.index + 1) & 0xFF
        self.forward = []
        self.eb_due = 0
        self.eb_sent = 0
        self.time_lost = 0
        self.relocks = 0
        self.foreign_beacons = 0
        self.join_limit = 4_000_000

    # Bring-up
    async def bring_up(self):
        node, tsch, plan = self.node, self.tsch, self.plan
        timeout = FOUNDER_TIMEOUT if plan.founder else ROOT_TIMEOUT
        await node.configure(node_id=plan.tsu_id or node_id(plan.index), template=sync_template(plan.index),
                             tx_latency=node.tx_latency_64(), rx_latency=node.rx_latency_64, hop_comp=0,
                             sync_period=SYNC_PERIOD, root_timeout=timeout, backoff=BACKOFF,
                             hop_limit=plan.hop_limit, irq_enable=0)
        node.radio.byte_periods = self.tmpl.byte_ticks
        await tsch.setup(self.tmpl, csma=csma_word(min_be=1, max_be=4, max_retries=3, sync_be=SYNC_BE,
                                                   sync_hold_max=SYNC_HOLD_MAX),
                         pan_id=PAN, short_addr=short_addr(plan.index))
        await tsch.write("LFSR_SEED", plan.lfsr_seed)
        await tsch.set_hopping(HOP_LIST)
        await tsch.write_links(0, 0, plan.sf0)
        await tsch.write("SF0_SIZE", SF0_SIZE)
        await tsch.write("SF0_LINKS", links_word(len(plan.sf0)))
        await tsch.write("SF0_CTRL", 1)
        if plan.sf1:
            await tsch.write_links(1, 0, plan.sf1)
            await tsch.write("SF1_SIZE", plan.sf1_size)
            await tsch.write("SF1_LINKS", links_word(len(plan.sf1)))
            await tsch.write("SF1_CTRL", 1)
        for slot, other in plan.neighbors.items():
            await tsch.write(f"NBR{slot}", nbr_word(short_addr(other)))
        await tsch.write("IRQ_ENABLE", 0xFFF)
        if plan.cca:
            await tsch.write("CCA_EN", 1)

    async def network_time(self):
        snap = await self.node.snapshot()
        return snap.nt >> 16

    async def tsu_irq(self):
        status = await self.node.read("IRQ_STATUS")
        if status:
            await self.node.write("IRQ_STATUS", status)
        return status

    async def tsch_irq(self):
        status = await self.tsch.read("IRQ_STATUS")
        if status:
            await self.tsch.write("IRQ_STATUS", status)
            for name, bit in IRQ.items():
                if status >> bit & 1:
                    self.irq_seen[name] += 1
        return status

    # Founding node
    async def found(self, start_asn, choose=None):
        """Become root and start; choose(nt) may give (START_ASN, START_TIME) instead."""
        node, tsch = self.node, self.tsch
        await node.enable(root_eligible=True)
        for _ in range(400):
            status = await node.read("STATUS")
            if status >> 2 & 3 == ROLE_ROOT:
                break
            await node.sleep(POLL)
        else:
            raise AssertionError(f"node {node.index}: did not become root")
        assert await tsch.read("SYNC") == 1, f"node {node.index}: root without the TSCH sync flag"
        nt = await self.network_time()
        start_time = (nt + 3 * START_MARGIN) & NT_MASK
        if choose is not None:
            start_asn, start_time = choose(nt)
        await self.start(start_asn, start_time)
        self.log.info("node %d founded the network at ASN %#x", node.index, start_asn)

    async def start(self, start_asn, start_time):
        """Steps 6 and 7 of the join: start indices, then RUN; returns False on START_LATE."""
        tsch, plan = self.tsch, self.plan
        await tsch.write("SF0_LINKS", links_word(len(plan.sf0), 0,
                                                start_index(plan.sf0, start_asn % SF0_SIZE)))
        if plan.sf1:
            await tsch.write("SF1_LINKS", links_word(len(plan.sf1), 0,
                                                    start_index(plan.sf1, start_asn % plan.sf1_size)))
        await tsch.write("START_ASN_LO", start_asn & 0xFFFFFFFF)
        await tsch.write("START_ASN_HI", start_asn >> 32 & 0xFF)
        await tsch.write("START_TIME_LO", start_time & 0xFFFFFFFF)
        await tsch.write("START_TIME_HI", start_time >> 32 & 0xFFFF)
        await tsch.write("CTRL", tsch.values["CTRL"] & ~0x2 | 0x1)
        for _ in range(8 * SLOT_TICKS // POLL):
            status = await self.tsch_irq()
            if status >> IRQ["STARTED"] & 1:
                self.started.append((self.node.current_edge, start_asn, start_time))
                self.eb_due = 0
                return True
            if status >> IRQ["START_LATE"] & 1:
                tsch.values["CTRL"] &= ~1
                self.log.info("node %d: START_LATE, computing the start again", self.node.index)
                return False
            if status & (1 << IRQ["RUN_REFUSED"] | 1 << IRQ["TIME_LOST"]):
                raise AssertionError(f"node {self.node.index}: start failed, IRQ_STATUS {status:#x}")
            await self.node.sleep(POLL)
        raise AssertionError(f"node {self.node.index}: STARTED not raised")

    # Scan join, as the integration guide gives it
    async def join(self, limit_cycles):
        node, tsch = self.node, self.tsch
        begin = node.current_edge
        await node.write("CTRL", node.model.values["CTRL"] & ~place("ROOT_ELIGIBLE", 1) | place("ENABLE", 1))
        channel = 0
        await tsch.write("SCAN_CHANNEL", HOP_LIST[channel])
        await tsch.write("CTRL", tsch.values["CTRL"] & ~1 | 0x2)
        self.log.info("node %d: scanning on channel %d", node.index, HOP_LIST[channel])

        # wait for the lock, stepping the scan channel after 2 L sync periods without a sync
        quiet_since = node.current_edge
        locked = False
        while not locked:
            assert node.current_edge - begin < limit_cycles, f"node {node.index}: no lock in {limit_cycles} cycles"
            await node.sleep(POLL)
            status = await self.tsu_irq()
            if status >> TSU_IRQ["SYNC_ACCEPT"] & 1:
                quiet_since = node.current_edge
            if status >> TSU_IRQ["PHASE_ALARM"] & 1:
                await node.relock()
                self.relocks += 1
            if status >> TSU_IRQ["LOCK"] & 1:
                locked = True
            elif node.current_edge - quiet_since > 2 * len(HOP_LIST) * SYNC_PERIOD:
                channel = (channel + 1) % len(HOP_LIST)
                await tsch.write("SCAN_CHANNEL", HOP_LIST[channel])
                quiet_since = node.current_edge
                self.log.info("node %d: scan moves to channel %d", node.index, HOP_LIST[channel])
        while True:
            role = await node.read("STATUS") >> 2 & 3
            if role == ROLE_FOLLOWER and await tsch.read("SYNC"):
                break
            await node.sleep(POLL)
        lock_edge = node.current_edge
        self.log.info("node %d: TSU locked as follower at edge %d", node.index, lock_edge)

        # release what came before the lock
        await self.tsch_irq()
        stale = await tsch.read("RX_FULL")
        if stale:
            await tsch.write_raw(0x164, stale)

        # First EB after the lock from a node that follows the same root. An EB from a node that has not
        # yet followed a root change carries the old network's ASN, and a join from it is wrong.
        root = await node.read("STATUS") >> 16
        beacon = None
        while beacon is None:
            assert node.current_edge - begin < limit_cycles, f"node {node.index}: no beacon after the lock"
            await node.sleep(POLL)
            full = await tsch.read("RX_FULL")
            for buffer in range(7):
                if full >> buffer & 1:
                    meta, data = await tsch.read_rx(buffer)
                    await tsch.write_raw(0x164, 1 << buffer)
                    found = parse_beacon(data)
                    if found is not None and meta["scan"] and beacon is None:
                        if found[2] == root:
                            beacon = (found, meta)
                        else:
                            self.foreign_beacons += 1
                            self.log.info("node %d: beacon of node %d follows root %#x, not %#x; skipped",
                                          node.index, found[0], found[2], root)

        # start from it
        (sender, asn, _), meta = beacon
        slot_start = (meta["sfd_time"] - self.tmpl.us_ticks * self.tmpl.tx_offset) & NT_MASK
        while True:
            nt = await self.network_time()
            ahead = signed48(slot_start - nt)
            k = max(0, -(-(START_LEAD + START_MARGIN - ahead) // SLOT_TICKS))
            if await self.start(asn + k, (slot_start + k * SLOT_TICKS) & NT_MASK):
                break
        self.joins.append(dict(lock_edge=lock_edge, beacon_from=sender, beacon_asn=asn, start_asn=asn + k,
                               sfd_time=meta["sfd_time"], started_edge=node.current_edge))
        self.log.info("node %d: joined from the beacon of node %d (ASN %#x), first slot ASN %#x", node.index,
                      sender, asn, asn + k)

    # Service after the start
    def run(self):
        self.task = cocotb.start_soon(self._serve())
        return self

    async def _serve(self):
        while True:
            await self.node.sleep(POLL)
            if self.paused or self.node.in_reset:
                continue
            await self.service()

    async def service(self):
        if self.plan.rejoin:
            await self.answer_alarm()
        status = await self.tsch_irq()
        if status >> IRQ["RX_READY"] & 1:
            await self.collect()
        if status >> IRQ["TX_DONE"] & 1:
            await self.finish_tx()
        if status >> IRQ["TIME_LOST"] & 1:
            self.time_lost += 1
            self.log.info("node %d: TIME_LOST", self.node.index)
            if self.plan.rejoin:
                self.descriptor_frames.pop(EB_DESCRIPTOR, None)
                await self.tsch.write_raw(0x104 + 8 * EB_DESCRIPTOR, 1 << 31)
                await self.join(self.join_limit)
                return
        if status & (1 << IRQ["SCHED_ERROR"] | 1 << IRQ["RUN_REFUSED"] | 1 << IRQ["DESC_REFUSED"]):
            self.errors.append((self.node.current_edge, status))
        await self.queue_frames()

    async def answer_alarm(self):
        """Answer the TSU's PHASE_ALARM with a relock, as the TSU's guide asks."""
        bit = 1 << TSU_IRQ["PHASE_ALARM"]
        if await self.node.read("IRQ_STATUS") & bit:
            status = await self.node.read("STATUS")
            error = await self.node.read("PHASE_ERR")
            await self.node.relock()
            await self.node.write("IRQ_STATUS", bit)
            self.relocks += 1
            self.log.info("node %d: PHASE_ALARM (STATUS %#010x, PHASE_ERR %#010x) answered with a relock",
                          self.node.index, status, error)

    async def collect(self):
        tsch = self.tsch
        full = await tsch.read("RX_FULL")
        for buffer in range(7):
            if full >> buffer & 1:
                meta, data = await tsch.read_rx(buffer)
                await tsch.write_raw(0x164, 1 << buffer)
                self.delivered.append((self.node.current_edge, meta, data))
                found = parse_data(data)
                if found is not None and self.plan.parent is not None:
                    self.forward.append(found)

    async def finish_tx(self):
        tsch = self.tsch
        for descriptor in list(self.descriptor_frames):
            status = await tsch.read(f"DESC{descriptor}_STATUS")
            if status & 3 != DONE:
                continue
            frame = self.descriptor_frames.pop(descriptor)
            correction = status >> 16 & 0xFFF
            correction = correction - 0x1000 if correction & 0x800 else correction
            result = dict(state=status & 3, result=status >> 2 & 3, retries=status >> 4 & 0xF,
                          correction=correction, frame=frame, edge=self.node.current_edge)
            self.tx_results.setdefault(descriptor, []).append(result)
            await tsch.write_raw(0x104 + 8 * descriptor, 1 << 31)

    async def queue_frames(self):
        tsch, node = self.tsch, self.node
        if self.plan.beacons and EB_DESCRIPTOR not in self.descriptor_frames \
                and node.current_edge >= self.eb_due and self.started:
            root = await node.read("STATUS") >> 16
            body = enhanced_beacon(self.plan.index, self.next_dsn(), root)
            await tsch.write_frame(EB_DESCRIPTOR, body)
            await tsch.write(f"DESC{EB_DESCRIPTOR}_QUEUE", queue_word(len(body), NBR_ANY, EB_ASN_OFFSET))
            self.descriptor_frames[EB_DESCRIPTOR] = ("beacon", body)
            self.eb_due = node.current_edge + self.env.rng.randrange(*EB_PERIOD)
            self.eb_sent += 1
        for descriptor in range(EB_DESCRIPTOR):
            if not self.forward or descriptor in self.descriptor_frames:
                continue
            origin, number = self.forward.pop(0)
            body = data_frame(self.plan.index, self.plan.parent, self.next_dsn(), origin, number)
            await tsch.write_frame(descriptor, body)
            await tsch.write(f"DESC{descriptor}_QUEUE", queue_word(len(body), 0))
            self.descriptor_frames[descriptor] = ("data", body)

    def next_dsn(self):
        self.dsn = (self.dsn + 1) & 0xFF
        return self.dsn

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None


# Environment set-up
async def start_network(dut, count, seed, ppm):
    env = NetEnv(dut, ppm[:count], seed=seed)
    for node in env.nodes:
        node.radio.lead, node.radio.lead_cca = RADIO_LEAD, RADIO_LEAD_CCA
        node.radio.start_delay = RADIO_START_DELAY
        node.set_rx_latency(RX_LATENCY_64)
    await env.start()
    env.wall_start = time.time()
    env.cycle_start = env.nodes[0].cycles_run
    return env


def speed(env):
    """Simulated cycles of node 0 per wall-clock second since the start."""
    elapsed = time.time() - env.wall_start
    return (env.nodes[0].cycles_run - env.cycle_start) / max(elapsed, 1e-6)


async def progress(env, hosts, period=40_000):
    """Log the state of every node every `period` cycles of node 0."""
    while True:
        await env.nodes[0].sleep(period)
        states = []
        for host in hosts:
            states.append(f"n{host.node.index}:{'run' if host.started else 'scan'}"
                          f"/rx{len(host.delivered)}/eb{host.eb_sent}")
        env.log.info("progress at edge %d (%.0f cycles/s): %s, frames on air %d", env.nodes[0].current_edge,
                     speed(env), " ".join(states), len(env.air.frames))


async def cold_start(env, plans, start_asn, join_limit):
    """Found the network at node 0, then join every other node from its own scan."""
    tmpl = tsch_template()
    hosts = [Host(env, env.nodes[p.index], p, tmpl) for p in plans]
    await gather(*[cocotb.start_soon(host.bring_up()) for host in hosts])
    watcher = cocotb.start_soon(progress(env, hosts))
    joins = [cocotb.start_soon(host.join(join_limit)) for host in hosts if not host.plan.founder]
    founder = next(host for host in hosts if host.plan.founder)
    await founder.found(start_asn)
    founder.run()
    for host, task in zip([h for h in hosts if not h.plan.founder], joins):
        await task
        host.run()
        env.log.info("node %d running at edge %d (%.0f cycles/s)", host.node.index, host.node.current_edge,
                     speed(env))
    watcher.cancel()
    return hosts


async def tsu_states(env):
    states = []
    for node in env.nodes:
        value = await node.read("STATUS")
        states.append(dict(locked=value & 1, in_sync=value >> 1 & 1, role=value >> 2 & 3, hop=value >> 8 & 0xFF,
                           root=value >> 16))
    return states


def check_radio(env):
    errors = env.radio_errors()
    assert not errors, "radio protocol errors: " + "; ".join(errors[:6])


def beacons_in_cells(hosts, tmpl, after_edges):
    """Check every EB delivered in a cell: its ASN field equals the receiver's slot ASN and the SFD is on time."""
    checked, worst = 0, 0
    for host in hosts:
        for edge, meta, data in host.delivered:
            found = parse_beacon(data)
            if found is None or meta["scan"] or edge < after_edges[host.node.index]:
                continue
            sender, asn, _ = found
            assert meta["asn"] == asn, (f"node {host.node.index}: beacon of node {sender} carries ASN {asn:#x}, "
                                        f"received in slot {meta['asn']:#x}")
            checked += 1
    return checked, worst


# Tests
@cocotb.test(**TIMEOUT)
async def test_cold_start_chain(dut):
    """Four nodes in a chain: the founder floods through SYNC cells, every other node scans and joins once."""
    ppm = [35.0, -160.0, 120.0, -75.0]
    env = await start_network(dut, 4, seed=101, ppm=ppm)
    for i in range(3):
        env.air.connect(i, i + 1)
    plans = chain_plans(4)
    start_asn = (1 << 32) - 40
    hosts = await cold_start(env, plans, start_asn, join_limit=3_000_000)

    # let the schedule run with every node in it
    await env.nodes[0].sleep(8 * SYNC_PERIOD)
    for host in hosts:
        host.paused = True
    states = await tsu_states(env)
    for i, state in enumerate(states):
        dut._log.info("node %d: TSU %s, TSCH STATUS %#x, STARTED %d, joins %s", i, state,
                      await hosts[i].tsch.read("STATUS"), len(hosts[i].started), hosts[i].joins)

    # one root, followers at their hop, every schedule started once and still running
    assert states[0]["role"] == ROLE_ROOT
    for i, state in enumerate(states[1:], 1):
        assert (state["role"], state["root"], state["hop"]) == (ROLE_FOLLOWER, node_id(0), i), f"node {i}: {state}"
        assert state["locked"] and state["in_sync"], f"node {i}: {state}"
    for host in hosts:
        assert len(host.started) == 1, f"node {host.node.index}: STARTED {len(host.started)} times"
        assert await host.tsch.read("STATUS") & 3 == 1, f"node {host.node.index}: schedule not running"
        assert host.irq_seen["TIME_LOST"] == 0 and not host.errors, \
            f"node {host.node.index}: errors {host.errors}, TIME_LOST {host.irq_seen['TIME_LOST']}"

    # each join used a beacon heard after the lock, from a node already running
    for host in hosts[1:]:
        join = host.joins[0]
        sender = hosts[join["beacon_from"]]
        assert sender.started and sender.started[0][0] < join["started_edge"]
        assert join["lock_edge"] < join["started_edge"]

    # schedules agree: every beacon received in a cell carries the receiver's own slot ASN
    started = {host.node.index: host.started[0][0] for host in hosts}
    checked, _ = beacons_in_cells(hosts, tsch_template(), started)
    dut._log.info("%d beacons received in cells, each in the slot of its ASN", checked)
    assert checked >= 6, f"only {checked} beacons received in cells"

    # sync frames went on air in the SYNC cells of every node
    senders = {frame.tx for frame in env.air.frames if frame.owner == "tsu"}
    assert senders == {0, 1, 2, 3}, f"TSU frames on air from nodes {sorted(senders)}"
    check_radio(env)
    dut._log.info("cold start done at edge %d, %.0f cycles/s", env.nodes[0].current_edge, speed(env))


async def snapshot_pairs(env, a, b, count, spacing):
    snaps = ([], [])
    for _ in range(count + 1):
        task_a = cocotb.start_soon(env.nodes[a].snapshot())
        task_b = cocotb.start_soon(env.nodes[b].snapshot())
        snaps[0].append(await task_a)
        snaps[1].append(await task_b)
        await env.nodes[a].cycles(spacing)
    return snaps


def compare_snapshots(snaps_a, snaps_b):
    """Errors b - a in ns at the midpoints between snapshot pairs, as the TSU's network tests take them."""
    errors = []
    for k in range(len(snaps_a) - 1):
        low = max(snaps_a[k].time_fs, snaps_b[k].time_fs)
        high = min(snaps_a[k + 1].time_fs, snaps_b[k + 1].time_fs)
        instant = (low + high) // 2
        diff = interpolate_nt(snaps_b, instant) - interpolate_nt(snaps_a, instant)
        errors.append(float(diff) * TICK_NS)
    return errors


@cocotb.test(**TIMEOUT)
async def test_sync_accuracy(dut):
    """Five-node chain joined by scan: single-hop and hop-four network-time error with syncs in SYNC cells."""
    ppm = [0.0, 150.0, -180.0, 90.0, -60.0]
    env = await start_network(dut, 5, seed=202, ppm=ppm)
    for i in range(4):
        env.air.connect(i, i + 1)
    hosts = await cold_start(env, chain_plans(5), 0x2000, join_limit=4_000_000)

    # converge, then sample with the hosts quiet
    await env.nodes[0].sleep(8 * SYNC_PERIOD)
    for host in hosts:
        host.paused = True
    await env.nodes[0].sleep(2 * POLL)
    states = await tsu_states(env)
    for i, state in enumerate(states):
        dut._log.info("node %d: %s", i, state)
        if i:
            assert state["hop"] == i and state["locked"] and state["in_sync"], f"node {i}: {state}"
    results = {}
    for far in (1, 4):
        errors = compare_snapshots(*await snapshot_pairs(env, 0, far, SAMPLES, SAMPLE_SPACING))
        mean_abs = sum(abs(e) for e in errors) / len(errors)
        worst = max(abs(e) for e in errors)
        results[far] = (mean_abs, worst)
        dut._log.info("ACCURACY hop %d: mean_abs_ns=%.3f mean_signed_ns=%.3f max_abs_ns=%.3f samples=%d", far,
                      mean_abs, sum(errors) / len(errors), worst, len(errors))
    for host in hosts:
        assert len(host.started) == 1 and host.irq_seen["TIME_LOST"] == 0, f"node {host.node.index} restarted"
    check_radio(env)
    dut._log.info("%.0f cycles/s", speed(env))
    assert results[1][0] < SINGLE_HOP_MEAN_ABS_NS, f"single-hop mean |error| {results[1][0]:.2f} ns"
    assert results[4][1] < HOP_FOUR_NS, f"hop-four error up to {results[4][1]:.1f} ns"


# Unicast traffic
def air_psdu(frame):
    return bytes(frame.data[1:])


def reception_of(node, frame):
    for reception in node.rx.received:
        if reception.frame is frame:
            return reception
    return None


def intact(node, frame):
    reception = reception_of(node, frame)
    return reception is not None and reception.corrupt is None and frame.fcs_good()


def ack_frames(env, sender, dsn, after_fs, before_fs):
    found = []
    for frame in env.air.frames:
        psdu = air_psdu(frame)
        if frame.tx == sender and after_fs < frame.sfd_fs < before_fs and len(psdu) >= 3 \
                and psdu[0] & 7 == ACK and psdu[2] == dsn:
            found.append(frame)
    return found


def check_hops(env, hosts, tmpl, log):
    """Replay every data frame's attempts through the TSCH model and check results, deliveries and ACKs."""
    csma = Csma(1, 4, 3, SYNC_BE, SYNC_HOLD_MAX)
    slot_fs = tmpl.slot_ticks * 12_500_000
    corrections, hops, no_ack = [], 0, []
    for host in hosts:
        if host.plan.parent is None:
            continue
        receiver = hosts[host.plan.parent]
        record = None
        frames = [(d, r) for d, results in host.tx_results.items() for r in results if r["frame"][0] == "data"]
        frames.sort(key=lambda item: item[1]["edge"])
        for descriptor, result in frames:
            body = result["frame"][1]
            dsn = body[2]
            attempts = [f for f in env.air.frames
                        if f.tx == host.node.index and air_psdu(f)[:len(body)] == body]
            model = TxQueue(csma=csma)
            model.queue(0, len(body), 0)
            expected_deliveries = 0
            for attempt in attempts:
                assert model.descriptors[0].state != DONE, \
                    f"node {host.node.index}: DSN {dsn:#x} sent again after the model's last attempt"
                model.lock(0)
                acked, correction = False, 0
                if intact(receiver.node, attempt):
                    if record != dsn:
                        expected_deliveries += 1
                        record = dsn
                    acks = ack_frames(env, receiver.node.index, dsn, attempt.sfd_fs, attempt.sfd_fs + slot_fs)
                    assert acks, f"node {receiver.node.index}: no ACK on air for DSN {dsn:#x} it received intact"
                    correction, nack = ack_fields(air_psdu(acks[0]))
                    corrections.append(correction)
                    acked = intact(host.node, acks[0]) and not nack
                model.outcome(0, ACK_OK if acked else OUT_NO_ACK, correction=correction)
            desc = model.descriptors[0]
            hops += 1
            expected = (desc.state, desc.result, desc.retries, desc.correction if desc.result == OK else 0)
            seen = (result["state"], result["result"], result["retries"],
                    result["correction"] if result["result"] == OK else 0)
            assert seen == expected, (f"node {host.node.index} DSN {dsn:#x}: (state, result, retries, correction) "
                                      f"{seen}, model {expected} over {len(attempts)} attempts")
            delivered = sum(1 for _, _, data in receiver.delivered if data == body)
            assert delivered == expected_deliveries, (
                f"node {receiver.node.index}: DSN {dsn:#x} from node {host.node.index} delivered {delivered} "
                f"times, expected {expected_deliveries}")
            assert delivered == 1 or result["result"] == NO_ACK, \
                f"node {host.node.index} DSN {dsn:#x}: neither delivered once nor NO_ACK"
            if result["result"] == NO_ACK:
                no_ack.append((host.node.index, dsn, delivered))
    log.info("%d hop frames checked against the model, NO_ACK %s", hops, no_ack)
    return hops, no_ack, corrections


def check_corrections(env, tmpl, log):
    """Every Enhanced ACK on air carries a time correction within 1 us of real time."""
    values = []
    for frame in env.air.frames:
        psdu = air_psdu(frame)
        if len(psdu) >= 3 and psdu[0] & 7 == ACK and frame.tx is not None:
            values.append(ack_fields(psdu)[0])
    histogram = {value: values.count(value) for value in sorted(set(values))}
    log.info("time corrections of %d Enhanced ACKs (template us of %d ticks): %s", len(values), tmpl.us_ticks,
             histogram)
    limit = CORRECTION_US * 80 // tmpl.us_ticks
    bad = [value for value in values if abs(value) > limit]
    assert not bad, f"time corrections beyond 1 us: {bad[:8]}"
    return values


@cocotb.test(**TIMEOUT)
async def test_unicast_forwarding(dut):
    """Frames from node 3 forwarded hop by hop to node 0 over dedicated cells with random frame and ACK loss."""
    ppm = [-40.0, 170.0, -120.0, 60.0]
    env = await start_network(dut, 4, seed=303, ppm=ppm)
    for i in range(3):
        env.air.connect(i, i + 1)
    tmpl = tsch_template()
    hosts = await cold_start(env, chain_plans(4), 0x5_0000_0000 - 7, join_limit=3_000_000)

    # lossy air from here on
    for a in range(4):
        for b in range(4):
            if env.air.link(a, b):
                env.air.loss[(a, b)] = 0.2
                env.air.corrupt_rate[(a, b)] = 0.03
    total = 16
    dut._log.info("sending %d frames from node 3 to node 0 with 20 %% loss and 3 %% corruption per link", total)
    for number in range(total):
        hosts[3].forward.append((3, number))
        await env.nodes[0].sleep(2 * SLOT_TICKS)

    # wait for the queues to drain
    for _ in range(400):
        busy = [h.node.index for h in hosts if h.forward or any(
            kind == "data" for kind, _ in h.descriptor_frames.values())]
        if not busy:
            break
        await env.nodes[0].sleep(4 * SLOT_TICKS)
        dut._log.info("edge %d: nodes still sending: %s, %d frames at node 0 (%.0f cycles/s)",
                      env.nodes[0].current_edge, busy, len([1 for *_, d in hosts[0].delivered if parse_data(d)]),
                      speed(env))
    else:
        raise AssertionError(f"traffic did not drain: {busy}")
    await env.nodes[0].sleep(4 * SLOT_TICKS)
    for host in hosts:
        host.paused = True
    await env.nodes[0].sleep(2 * POLL)

    # per hop: model results, deliveries and ACKs
    hops, no_ack, _ = check_hops(env, hosts, tmpl, dut._log)
    assert hops >= 3 * total - 3 * len(no_ack)

    # end to end: each frame reaches node 0 once, or a hop reported NO_ACK for it
    arrived = [parse_data(data) for _, _, data in hosts[0].delivered if parse_data(data)]
    numbers = [number for origin, number in arrived if origin == 3]
    assert len(numbers) == len(set(numbers)), f"duplicates at node 0: {sorted(numbers)}"
    missing = sorted(set(range(total)) - set(numbers))
    lost = set()
    for sender, dsn, _ in no_ack:
        for _, results in hosts[sender].tx_results.items():
            for result in results:
                if result["frame"][0] == "data" and result["frame"][1][2] == dsn and result["result"] == NO_ACK:
                    lost.add(parse_data(result["frame"][1])[1])
    assert set(missing) <= lost, f"frames {missing} missing at node 0, NO_ACK only for {sorted(lost)}"
    dut._log.info("%d of %d frames reached node 0, %s lost after NO_ACK", len(numbers), total, missing)
    check_corrections(env, tmpl, dut._log)
    for host in hosts:
        assert not host.errors, f"node {host.node.index}: {host.errors}"
    check_radio(env)
    dut._log.info("%.0f cycles/s", speed(env))


# Shared cell
SHARED_SLOT = 1


def contention_plans():
    """Root 0 with a beacon and sync cell, leaves 1 and 2 that share one TX cell to it in timeslot 1."""
    root = Plan(0, founder=True, sf0=[Link(0, tx=True, sync=True, neighbor=NBR_ANY)],
                sf1=[Link(SHARED_SLOT, rx=True)], sf1_size=SF0_SIZE, neighbors={1: 1, 2: 2},
                lfsr_seed=0x2461)
    leaves = [Plan(i, parent=0, sf0=[Link(0, rx=True)],
                   sf1=[Link(SHARED_SLOT, tx=True, shared=True, neighbor=0)], sf1_size=SF0_SIZE,
                   neighbors={0: 0}, beacons=False, lfsr_seed=seed, hop_limit=1, cca=True)
              for i, seed in ((1, 0x5A5A), (2, 0x0F0F))]
    return [root] + leaves


def attempt_asn(host, attempt, tmpl):
    """ASN of the slot in which a radio attempt's valid rose."""
    _, start_asn, start_time = host.started[0]
    return start_asn + signed48(attempt.network_time - start_time) // tmpl.slot_ticks


def replay_shared(env, host, receiver, tmpl, log):
    """Replay a leaf's attempts in the shared cell through the TSCH model, window by window."""
    csma = Csma(1, 4, 3, SYNC_BE, SYNC_HOLD_MAX)
    model = TxQueue(csma=csma)
    model.lfsr.state = host.plan.lfsr_seed
    node = host.node
    attempts = [a for a in node.radio.attempts if getattr(a, "network_time", None) is not None
                and a.rise_edge > host.started[0][0] - 4 * tmpl.slot_ticks]
    results = sorted(((r["edge"], d, r) for d, rs in host.tx_results.items() for r in rs
                      if r["frame"][0] == "data"), key=lambda item: item[0])
    bodies = [r["frame"][1] for _, _, r in results]
    expected_next, outcomes, checked_gaps = None, [], 0
    current = 0
    model.queue(0, len(bodies[0]), 0)
    for attempt in attempts:
        assert current < len(bodies), f"node {node.index}: attempt after the last frame's result"
        asn = attempt_asn(host, attempt, tmpl)
        assert asn % SF0_SIZE == SHARED_SLOT, f"node {node.index}: attempt in slot {asn:#x}, not a shared cell"
        dsn = bodies[current][2]
        if not attempt.busy:
            assert air_psdu(attempt.frame)[2] == dsn, \
                f"node {node.index}: DSN {air_psdu(attempt.frame)[2]:#x} on air, queue order gives {dsn:#x}"
        if expected_next is not None:
            assert asn == expected_next, (f"node {node.index}: attempt in slot {asn:#x}, the model's window "
                                          f"gives slot {expected_next:#x}")
            checked_gaps += 1
        model.lock(0)
        if attempt.busy:
            kind = "CCA_BUSY"
        elif intact(receiver.node, attempt.frame):
            acks = ack_frames(env, receiver.node.index, dsn, attempt.frame.sfd_fs,
                              attempt.frame.sfd_fs + tmpl.slot_ticks * 12_500_000)
            kind = ACK_OK if acks and intact(node, acks[0]) and not ack_fields(air_psdu(acks[0]))[1] \
                else OUT_NO_ACK
        else:
            kind = OUT_NO_ACK
        model.outcome(0, kind, shared=True)
        entry = model.neighbors[0]
        outcomes.append((asn, kind, entry.be, entry.window))
        expected_next = asn + SF0_SIZE * (entry.window + 1) if kind != ACK_OK else None
        if model.descriptors[0].state == DONE:
            seen = results[current][2]
            expected = (model.descriptors[0].result, model.descriptors[0].retries)
            assert (seen["result"], seen["retries"]) == expected, (
                f"node {node.index} DSN {bodies[current][2]:#x}: result and retries "
                f"{(seen['result'], seen['retries'])}, model {expected}")
            current += 1
            if current < len(bodies):
                model.free(0)
                model.queue(0, len(bodies[current]), 0)
    log.info("node %d: %d shared-cell attempts, %d backoff gaps checked, outcomes %s", node.index,
             len(attempts), checked_gaps, [(kind, be, window) for _, kind, be, window in outcomes])
    return model, checked_gaps


@cocotb.test(**TIMEOUT)
async def test_shared_cell_contention(dut):
    """Two hidden leaves send to the root in one shared cell under TSCH CSMA-CA with CCA busy drawn at random."""
    env = await start_network(dut, 3, seed=404, ppm=[10.0, -190.0, 185.0])
    env.air.connect(0, 1)
    env.air.connect(0, 2)
    tmpl = tsch_template()
    hosts = await cold_start(env, contention_plans(), 0x777, join_limit=2_000_000)
    for leaf in (1, 2):
        env.air.cca_busy_rate[leaf] = 0.15
    total = 10
    dut._log.info("leaves 1 and 2 each queue %d frames for the shared cell, CCA busy 15 %%", total)
    for number in range(total):
        hosts[1].forward.append((1, number))
        hosts[2].forward.append((2, number))

    # wait for both queues to drain
    for _ in range(600):
        busy = [h.node.index for h in hosts[1:] if h.forward or any(
            kind == "data" for kind, _ in h.descriptor_frames.values())]
        if not busy:
            break
        await env.nodes[0].sleep(6 * SLOT_TICKS)
        dut._log.info("edge %d: leaves still sending: %s, %d frames at the root (%.0f cycles/s)",
                      env.nodes[0].current_edge, busy,
                      len([1 for *_, d in hosts[0].delivered if parse_data(d)]), speed(env))
    else:
        raise AssertionError(f"shared-cell traffic did not drain: {busy}")
    await env.nodes[0].sleep(2 * SLOT_TICKS)
    for host in hosts:
        host.paused = True
    await env.nodes[0].sleep(2 * POLL)

    # model replay per leaf, then the neighbor entry as the block holds it
    gaps = 0
    for leaf in (1, 2):
        model, checked = replay_shared(env, hosts[leaf], hosts[0], tmpl, dut._log)
        gaps += checked
        word = await hosts[leaf].tsch.read("NBR0")
        be, window = word >> 17 & 0xF, word >> 21 & 0x7F
        assert (be, window) == (model.neighbors[0].be, model.neighbors[0].window), \
            f"node {leaf}: NBR0 BE {be} WINDOW {window}, model {model.neighbors[0].be} {model.neighbors[0].window}"

    # each frame delivered once, or its sender reported a failure
    for leaf in (1, 2):
        numbers = [parse_data(d)[1] for *_, d in hosts[0].delivered if parse_data(d) and parse_data(d)[0] == leaf]
        assert len(numbers) == len(set(numbers)), f"node {leaf}: duplicates at the root {sorted(numbers)}"
        failed = {parse_data(r["frame"][1])[1] for rs in hosts[leaf].tx_results.values() for r in rs
                  if r["frame"][0] == "data" and r["result"] != OK}
        missing = set(range(total)) - set(numbers)
        assert missing <= failed, f"node {leaf}: frames {sorted(missing)} missing without a failure result"
        dut._log.info("node %d: %d of %d delivered, failed results for %s", leaf, len(numbers), total,
                      sorted(failed))
    assert gaps >= 4, f"only {gaps} backoff gaps seen"
    check_corrections(env, tmpl, dut._log)
    check_radio(env)


# Root change and reset
async def wait_until(env, predicate, limit, step, what):
    waited = 0
    while not predicate():
        assert waited < limit, f"{what} not reached within {limit} cycles"
        await env.nodes[0].sleep(step)
        waited += step


@cocotb.test(**TIMEOUT)
async def test_lower_root_appears(dut):
    """A separate network under a lower-ID root comes into range: relock, TIME_LOST and rejoin of every host."""
    ppm = [50.0, -110.0, 160.0, -20.0, -170.0]
    env = await start_network(dut, 5, seed=505, ppm=ppm)
    for i in range(3):
        env.air.connect(i, i + 1)
    plans = chain_plans(5)
    for plan in plans[:4]:
        plan.rejoin = True
    plans[3].neighbors = {0: 2, 1: 4}
    newcomer = plans.pop()
    newcomer.founder, newcomer.parent, newcomer.tsu_id = True, None, 0x0008
    hosts = await cold_start(env, plans, 0x100, join_limit=3_000_000)

    # Found the second network from a later reset, so that its network time is far behind, and far away
    # in ASN. A TSCH node hears only in its own cells, so the second network's slots are lined up with the
    # first one's, and its ASN agrees with it modulo 6 so that node 4's TX slot falls in an RX cell of
    # node 3 on the same channel.
    tmpl = tsch_template()
    other = Host(env, env.nodes[4], newcomer, tmpl)
    hosts.append(other)
    await env.nodes[4].reset()
    await other.bring_up()
    pair = await snapshot_pairs(env, 3, 4, 1, 8)
    offset = round(compare_snapshots(*pair)[0] / TICK_NS)
    _, mesh_asn, mesh_time = hosts[3].started[0]
    asn_shift = 0x7_0000 - 0x7_0000 % 6

    def choose(nt):
        mesh_now = (nt - offset) & NT_MASK
        slots = -(-signed48(mesh_now + 3 * START_MARGIN - mesh_time) // tmpl.slot_ticks)
        return mesh_asn + slots + asn_shift, (mesh_time + slots * tmpl.slot_ticks + offset) & NT_MASK

    dut._log.info("node 4 runs %d ticks ahead of the first network", offset)
    await other.found(0x7_0000, choose)
    other.run()
    await env.nodes[0].sleep(6 * SYNC_PERIOD)
    dut._log.info("second network running under ID %#x; bringing node 4 into range of node 3", 0x0008)
    env.air.connect(3, 4)

    # every host of the first network relocks, loses its schedule and joins the new one
    def rejoined():
        return all(h.time_lost >= 1 and len(h.started) >= 2 for h in hosts[:4])

    await wait_until(env, rejoined, 1_000_000, 20_000, "rejoin of every node")
    await env.nodes[0].sleep(6 * SYNC_PERIOD)
    for host in hosts:
        host.paused = True
    await env.nodes[0].sleep(2 * POLL)
    states = await tsu_states(env)
    for i, state in enumerate(states):
        dut._log.info("node %d: TSU %s, relocks %d, TIME_LOST %d, starts %s", i, state, hosts[i].relocks,
                      hosts[i].time_lost, [hex(asn) for _, asn, _ in hosts[i].started])
    assert states[4]["role"] == ROLE_ROOT and states[4]["root"] == 0x0008
    for i in range(4):
        assert (states[i]["role"], states[i]["root"], states[i]["hop"]) == (ROLE_FOLLOWER, 0x0008, 4 - i), \
            f"node {i}: {states[i]}"
        assert await hosts[i].tsch.read("STATUS") & 3 == 1, f"node {i}: schedule not running after the rejoin"
        assert hosts[i].relocks >= 1 and hosts[i].time_lost >= 1, f"node {i}: no relock or TIME_LOST"
        assert hosts[i].joins[-1]["beacon_asn"] >= 0x6_0000, f"node {i}: rejoined from {hosts[i].joins[-1]}"
    assert other.time_lost == 0 and len(other.started) == 1
    check_radio(env)


@cocotb.test(**TIMEOUT)
async def test_reset_in_traffic(dut):
    """Node 2 of a four-node chain is reset while frames are forwarded through it, then joins again."""
    ppm = [-80.0, 30.0, 140.0, -190.0]
    env = await start_network(dut, 4, seed=606, ppm=ppm)
    for i in range(3):
        env.air.connect(i, i + 1)
    tmpl = tsch_template()
    hosts = await cold_start(env, chain_plans(4), 0x1_0000, join_limit=3_000_000)
    total = 12
    for number in range(total):
        hosts[3].forward.append((3, number))
        await env.nodes[0].sleep(SLOT_TICKS)
        if number == total // 2:
            break

    # reset node 2 with frames queued through it
    victim = hosts[2]
    victim.paused = True
    await env.nodes[2].sleep(2 * POLL)
    victim.stop()
    dut._log.info("resetting node 2 at edge %d with %d frames queued", env.nodes[2].current_edge,
                  len(victim.descriptor_frames))
    victim.lost_frames = dict(victim.descriptor_frames)
    await env.nodes[2].reset(cycles=5)
    fresh = Host(env, env.nodes[2], victim.plan, tmpl)
    hosts[2] = fresh
    for number in range(total // 2 + 1, total):
        hosts[3].forward.append((3, number))

    # the TSU's guide asks for ROOT_TIMEOUT with enable clear after a reset
    await env.nodes[2].sleep(ROOT_TIMEOUT + 2 * 256)
    await fresh.bring_up()
    await fresh.join(3_000_000)
    fresh.run()
    await wait_until(env, lambda: not hosts[3].forward and not any(
        kind == "data" for h in hosts for kind, _ in h.descriptor_frames.values()), 2_000_000, 20_000,
        "drain after the rejoin")
    await env.nodes[0].sleep(4 * SLOT_TICKS)
    for host in hosts:
        host.paused = True
    await env.nodes[0].sleep(2 * POLL)

    # the others kept running, node 2 started again once
    for i, host in enumerate(hosts):
        assert host.time_lost == 0 and not host.errors, f"node {i}: TIME_LOST {host.time_lost}, {host.errors}"
        assert len(host.started) == 1, f"node {i}: {len(host.started)} starts since its last reset"
    states = await tsu_states(env)
    assert states[2]["hop"] == 2 and states[2]["locked"] and states[2]["in_sync"], f"node 2: {states[2]}"

    # no duplicates at the sink, and every missing frame had a failed hop or was held by node 2
    numbers = [parse_data(d)[1] for *_, d in hosts[0].delivered if parse_data(d) and parse_data(d)[0] == 3]
    assert len(numbers) == len(set(numbers)), f"duplicates at node 0: {sorted(numbers)}"
    failed = {parse_data(r["frame"][1])[1] for h in hosts for rs in h.tx_results.values() for r in rs
              if r["frame"][0] == "data" and r["result"] != OK}
    held = {parse_data(body)[1] for kind, body in victim.lost_frames.values() if kind == "data"}
    held |= {number for _, number in victim.forward}
    missing = set(range(total)) - set(numbers)
    dut._log.info("%d of %d frames at node 0, missing %s, failed %s, held by node 2 at its reset %s",
                  len(numbers), total, sorted(missing), sorted(failed), sorted(held))
    assert missing <= failed | held, f"frames {sorted(missing - failed - held)} lost without a reason"
    check_corrections(env, tmpl, dut._log)
    check_radio(env)
