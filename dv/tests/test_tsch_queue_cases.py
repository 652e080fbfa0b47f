"""Top-level cocotb tests of the TSCH queue, ACK, retry and duplicate rules."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dv.model.tsch.frames import (
    ACK,
    DATA,
    Filter,
    air_bytes,
    build_frame,
    enhanced_ack,
    host_air_bytes,
    parse_header,
    time_correction,
    verdict,
    with_fcs,
)
from dv.model.tsch.queue import (
    CCA_BUSY,
    NOT_SENT,
    OUT_NO_ACK,
    SENT,
    ACK_OK,
    Csma,
    TxQueue,
    prefetch,
)
from dv.model.tsch.regs import (
    CCA_FAIL,
    DONE,
    FREE,
    IRQ,
    LOCKED,
    NO_ACK,
    OK,
    QUEUED,
    RAM_BASE,
    REGISTERS,
    csma_word,
    irq_mask,
    nbr_word,
    queue_word,
)
from dv.model.tsch.rx import RxBuffers, apply_record, decide
from dv.model.tsch.schedule import NBR_ANY, NT_MASK, Link, reached, signed48
from dv.tb.tsch_env import TschEnv, now_fs, short_template
from dv.tb.tsch_radio import TICK_FS

TIMEOUT = {"timeout_time": 30, "timeout_unit": "ms"}
PAN = 0xABCD
ADDR = [0x0011, 0x0022]
RX_LATENCY = 40
RADIO_LEAD = 600
RADIO_LEAD_CCA = 700
ONE_US = 80
CHECK = 6000
STATE_NAMES = {FREE: "FREE", QUEUED: "QUEUED", LOCKED: "LOCKED", DONE: "DONE"}


def template(lead=RADIO_LEAD, lead_cca=RADIO_LEAD_CCA, **changes):
    tmpl = short_template(tx_lead=lead + 2, tx_lead_cca=lead_cca + 2, rx_latency=RX_LATENCY, **changes)
    problems = tmpl.host_constraints(radio_delay=RX_LATENCY + 2)
    assert not problems, f"template breaks {problems}"
    return tmpl


def first_cycle_reached(node, instant):
    """Index of the edge that ends the first cycle whose network time has reached instant."""
    t_now = now_fs()
    delta = signed48(instant - node.nt_of_fs(t_now))
    edge = node.edge_at(t_now + delta * TICK_FS) - 4
    while not reached(node.nt_in_cycle(edge), instant):
        edge += 1
    while reached(node.nt_in_cycle(edge - 1), instant):
        edge -= 1
    return edge


def unpack_status(word):
    correction = word >> 16 & 0xFFF
    correction = correction - 0x1000 if correction & 0x800 else correction
    return {"state": word & 3, "result": word >> 2 & 3, "retries": word >> 4 & 0xF, "correction": correction}


def unpack_nbr(word):
    return {"key": word & 0xFFFF, "valid": word >> 16 & 1, "be": word >> 17 & 0xF, "window": word >> 21 & 0x7F,
            "record_valid": word >> 28 & 1}


def frame_kind(frame):
    header = parse_header(frame.psdu[:-2]) if len(frame.psdu) >= 4 else None
    return None if header is None else header.frame_type


class Net:
    """Nodes of one test that share a schedule start, with the slot arithmetic of the template."""

    def __init__(self, dut, env, tmpl):
        self.dut = dut
        self.env = env
        self.tmpl = tmpl
        self.nodes = env.nodes
        self.start_asn = 0
        self.start_time = 0
        self.log = dut._log

    async def start(self, start_asn, lead=6000, nodes=None):
        node = self.nodes[0]
        self.start_asn = start_asn
        self.start_time = (node.nt_of_fs(now_fs()) + lead) & NT_MASK
        for each in nodes or self.nodes:
            await each.start_schedule(start_asn, self.start_time)
        self.log.info("schedule starts at ASN %#x, network time %#x", start_asn, self.start_time)

    def slot_start(self, asn):
        return self.tmpl.slot_start(self.start_time, self.start_asn, asn)

    def asn_at(self, nt):
        return self.start_asn + signed48(nt - self.start_time) // self.tmpl.slot_ticks

    def frame_asn(self, frame):
        return self.asn_at(int(self.nodes[0].ticks_of_fs(frame.sfd_fs)) & NT_MASK)

    def prefetch_cycle(self, node, asn):
        """Prefetch cycle P in slot asn, which fixes the plan of slot asn + 1."""
        return first_cycle_reached(node, self.tmpl.prefetch_instant(self.slot_start(asn))) + 1

    async def wait_slot(self, asn, offset=CHECK, node=None):
        await (node or self.nodes[0]).wait_nt(self.slot_start(asn), offset)

    def frames(self, tx, kind=None):
        return [f for f in self.env.air.frames if f.tx == tx and (kind is None or frame_kind(f) == kind)]

    def ack_after(self, frame, rx):
        """The first frame that node rx sent after frame."""
        later = [f for f in self.env.air.frames if f.tx == rx and f.sfd_fs > frame.sfd_fs]
        return min(later, key=lambda f: f.sfd_fs) if later else None


async def make_net(dut, seed, nodes=2, ppm=None, csma=None, hops=(4,), tmpl=None):
    rng = random.Random(seed)
    ppm = ppm if ppm is not None else [rng.uniform(-200, 200) for _ in range(nodes)]
    env = TschEnv(dut, nodes=nodes, ppm=ppm, seed=seed)
    tmpl = tmpl or template()
    for node in env.nodes:
        node.radio.lead, node.radio.lead_cca = tmpl.tx_lead - 2, tmpl.tx_lead_cca - 2
        node.rx_latency_true = RX_LATENCY
    await env.start()
    for node in env.nodes:
        node.radio.byte_periods = tmpl.byte_ticks
        await node.setup(tmpl, csma=csma, pan_id=PAN, short_addr=ADDR[node.index])
        await node.write("IRQ_ENABLE", 0xFFF)
        await node.set_hopping(list(hops))
        if nodes > 1:
            await node.write("NBR0", nbr_word(ADDR[1 - node.index]))
    return Net(dut, env, tmpl)


async def desc_status(node, index):
    return unpack_status(await node.read(f"DESC{index}_STATUS"))


async def nbr_status(node, index):
    name = "NBR_ANY" if index == NBR_ANY else f"NBR{index}"
    return unpack_nbr(await node.read(name))


async def queue_frame(node, index, body, neighbor, asn_offset=0):
    await node.write_frame(index, body)
    await node.write(f"DESC{index}_QUEUE", queue_word(len(body), neighbor, asn_offset))


async def wait_done(node, index, limit_cycles=200_000, poll=64):
    for _ in range(limit_cycles // poll):
        status = await desc_status(node, index)
        if status["state"] == DONE:
            return status
        await node.cycles(poll)
    raise AssertionError(f"node {node.index}: descriptor {index} not DONE within {limit_cycles} cycles, "
                         f"status {status}")


async def wait_rx_full(node, mask, limit_cycles=100_000, poll=32):
    for _ in range(limit_cycles // poll):
        full = await node.read("RX_FULL")
        if full & mask == mask:
            return full
        await node.cycles(poll)
    raise AssertionError(f"node {node.index}: RX_FULL never covered {mask:#x}")


def expect_status(got, state, result=OK, retries=0, correction=None, what=""):
    expected = {"state": state, "result": result, "retries": retries}
    seen = {key: got[key] for key in expected}
    assert seen == expected, f"{what}: descriptor {seen}, expected {expected}"
    if correction is not None:
        assert got["correction"] == correction, f"{what}: TIME_CORRECTION {got['correction']}, expected {correction}"


def data_body(dsn, src, dst, length, rng, ar=True, security=False, version=1):
    header = build_frame(DATA, dsn=dsn, dst_pan=PAN, dst=dst, src=src, ar=ar, security=security,
                         version=version)
    return header + bytes(rng.getrandbits(8) for _ in range(length - len(header)))


class RxSide:
    """A receiving node's buffers and duplicate records as the model keeps them."""

    def __init__(self, node, senders):
        self.node = node
        self.buffers = RxBuffers()
        self.queue = TxQueue()
        for index, key in senders.items():
            self.queue.write_neighbor(index, key, True)
        self.filter = Filter(PAN, ADDR[node.index])

    def receive(self, psdu, gets_ack=True, tsu=False):
        check = verdict(psdu, self.filter)
        buffer = self.buffers.reserve()
        result = decide(check, buffer, self.queue.neighbors, gets_ack, tsu)
        if result.deliver:
            self.buffers.deliver(buffer)
        apply_record(self.queue.neighbors, result)
        return result, buffer


async def unicast_timing(dut, seed, tmpl, lengths, start_asn):
    """Frames with AR both ways between nodes at +200 and -200 ppm; checks instants, ACKs and corrections."""
    net = await make_net(dut, seed, ppm=[+200, -200], hops=(4, 9, 13), tmpl=tmpl)
    rng = random.Random(seed)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 2, [Link(0, tx=True, neighbor=0), Link(1, rx=True)], start_index=1)
    await node1.set_slotframe(0, 2, [Link(0, rx=True), Link(1, tx=True, neighbor=0)], start_index=1)
    bodies = {}
    for node in net.nodes:
        other = 1 - node.index
        for d, length in enumerate(lengths):
            body = data_body(0x10 * (node.index + 1) + d, ADDR[node.index], ADDR[other], length, rng)
            bodies[(node.index, d)] = body
            await queue_frame(node, d, body, 0)
    await net.start(start_asn, lead=6000 + tmpl.us_ticks * 200)
    await net.wait_slot(start_asn + 2 * len(lengths) - 1, tmpl.us_ticks * 6000)

    worst = {"tx": 0, "ack": 0, "correction": 0}
    for (tx, d), body in sorted(bodies.items()):
        rx = 1 - tx
        sender, receiver = net.nodes[tx], net.nodes[rx]
        frame = next(f for f in net.frames(tx, DATA) if f.psdu[:-2] == body)
        asn = net.frame_asn(frame)
        dut._log.info("node %d descriptor %d: sent in ASN %#x", tx, d, asn)
        assert bytes(frame.data) == host_air_bytes(body, len(body))
        expected_sfd = tmpl.tx_sfd(net.slot_start(asn))
        tx_error = float(sender.ticks_of_fs(frame.sfd_fs) - expected_sfd)

        # receiver's SFD time and the correction that it must report
        reception = next(r for r in receiver.rx.received if r.frame is frame)
        rx_sfd = (receiver.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK
        correction = time_correction(expected_sfd, rx_sfd, tmpl.us_ticks)
        ack = net.ack_after(frame, rx)
        assert ack is not None, f"no ACK after node {tx}'s frame in ASN {asn:#x}"
        expected_ack = enhanced_ack(body[2], ADDR[tx].to_bytes(2, "little"), correction)
        assert ack.psdu == expected_ack, f"ACK {ack.psdu.hex()}, expected {expected_ack.hex()}"
        assert not ack.cca, "an Enhanced ACK went with tx_cca"
        rx_end = tmpl.frame_end(rx_sfd, len(body) + 2)
        ack_error = float(receiver.ticks_of_fs(ack.sfd_fs) - tmpl.ack_sfd(rx_end))
        dut._log.info("  TX SFD %+.2f ticks, ACK SFD %+.2f ticks, correction %d us", tx_error, ack_error,
                      correction)
        worst["tx"] = max(worst["tx"], abs(tx_error))
        worst["ack"] = max(worst["ack"], abs(ack_error))
        worst["correction"] = max(worst["correction"], abs(correction) * tmpl.us_ticks)

        # sender's outcome and receiver's delivery
        status = await desc_status(sender, d)
        expect_status(status, DONE, OK, 0, correction, f"node {tx} descriptor {d}")
        meta, data = await receiver.read_rx(d)
        assert data == body, f"node {rx} buffer {d} holds another frame"
        assert (meta["ack"], meta["nack"], meta["asn"]) == (1, 0, asn), f"node {rx} buffer {d}: {meta}"
    dut._log.info("worst TX SFD %.2f ticks, ACK SFD %.2f ticks, correction %d ticks", worst["tx"], worst["ack"],
                  worst["correction"])
    assert worst["tx"] <= ONE_US and worst["ack"] <= ONE_US and worst["correction"] <= ONE_US
    for node in net.nodes:
        assert await node.read("RX_FULL") == (1 << len(lengths)) - 1
        status = await node.irq_status()
        assert status == irq_mask("STARTED", "TX_DONE", "RX_READY"), f"node {node.index} IRQ_STATUS {status:#x}"
    net.env.check_clean()


# Unicast with AR: ACK_OK, SFD instants and time corrections at +-200 ppm
@cocotb.test(**TIMEOUT)
async def test_unicast_ack_timing(dut):
    await unicast_timing(dut, 21, template(), [125, 20, 64], 0x2001)


# The same with a radio lead of 38,400 ticks counted on each node's own clock
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_unicast_long_lead(dut):
    tmpl = template(lead=38_400, lead_cca=38_500, us_ticks=40, byte_ticks=320)
    await unicast_timing(dut, 40, tmpl, [125], 0x3001)


# Frames without AR and broadcast on a shared cell
@cocotb.test(**TIMEOUT)
async def test_no_ar_and_broadcast(dut):
    net = await make_net(dut, 22, csma=csma_word(min_be=3, max_be=5))
    rng = random.Random(22)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 2, [Link(0, tx=True, neighbor=1), Link(1, tx=True, shared=True)])
    await node1.set_slotframe(0, 2, [Link(0, rx=True), Link(1, rx=True)])
    unicast = data_body(0x61, ADDR[0], ADDR[1], 33, rng, ar=False)
    broadcast = data_body(0x62, ADDR[0], 0xFFFF, 48, rng, ar=False)
    await queue_frame(node0, 0, unicast, 1)
    await queue_frame(node0, 1, broadcast, NBR_ANY)
    rx_on_edges = []
    node0.on_edge.append(lambda node, edge: rx_on_edges.append(edge) if node.radio.rx_on else None)
    await net.start(0x400)
    await net.wait_slot(0x402)

    dut._log.info("checking SENT for the unicast frame without AR and the broadcast")
    sent = net.frames(0)
    assert [f.psdu[:-2] for f in sent] == [unicast, broadcast], "node 0 sent other frames"
    assert [net.frame_asn(f) for f in sent] == [0x400, 0x401]
    assert [f.cca for f in sent] == [False, False]
    assert not net.frames(1), "node 1 sent a frame, an ACK of a frame without AR"
    assert not rx_on_edges, f"node 0 listened at edges {rx_on_edges[:4]}"
    for d in range(2):
        expect_status(await desc_status(node0, d), DONE, OK, 0, 0, f"descriptor {d}")
    for index in (1, NBR_ANY):
        entry = await nbr_status(node0, index)
        assert (entry["be"], entry["window"]) == (3, 0), f"neighbor {index} after SENT: {entry}"
    for buffer, body in enumerate([unicast, broadcast]):
        meta, data = await node1.read_rx(buffer)
        assert data == body and meta["ack"] == 0 and meta["asn"] == 0x400 + buffer
    assert await node0.irq_status() == irq_mask("STARTED", "TX_DONE")
    assert await node1.irq_status() == irq_mask("STARTED", "RX_READY")
    net.env.check_clean()


# ACK lost on every attempt on a dedicated cell
@cocotb.test(**TIMEOUT)
async def test_ack_lost_retries(dut):
    max_retries = 2
    net = await make_net(dut, 23, csma=csma_word(max_retries=max_retries))
    rng = random.Random(23)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    net.env.air.loss[(1, 0)] = 1.0
    body = data_body(0x31, ADDR[0], ADDR[1], 40, rng)
    await queue_frame(node0, 0, body, 0)
    model = TxQueue(csma=Csma(max_retries=max_retries))
    model.queue(0, len(body), 0)
    await net.start(0x800)

    # one attempt per slot, each ending in NO_ACK
    for attempt in range(max_retries + 1):
        asn = 0x800 + attempt
        await net.wait_slot(asn)
        model.lock(0)
        model.outcome(0, OUT_NO_ACK)
        expected = model.descriptors[0]
        status = await desc_status(node0, 0)
        dut._log.info("attempt %d in ASN %#x: %s", attempt + 1, asn, status)
        expect_status(status, expected.state, expected.result, expected.retries, 0, f"after attempt {attempt + 1}")
    data = net.frames(0, DATA)
    assert [net.frame_asn(f) for f in data] == [0x800 + k for k in range(max_retries + 1)]
    assert all(f.psdu[:-2] == body for f in data)

    # the receiver acknowledged each attempt and delivered the frame once
    acks = net.frames(1)
    assert len(acks) == max_retries + 1, f"{len(acks)} ACKs on air"
    for frame, ack in zip(data, acks):
        assert ack.psdu[:3] == bytes([0x42, 0x2A, 0x31]) and ack.psdu[8] >> 7 == 0
    assert await node1.read("RX_FULL") == 1
    entry = await nbr_status(node0, 0)
    assert (entry["be"], entry["window"]) == (1, 0), f"dedicated cell changed the backoff: {entry}"
    record = await nbr_status(node1, 0)
    assert record["record_valid"] == 1
    assert await node0.irq_status() == irq_mask("STARTED", "TX_DONE")
    assert await node1.irq_status() == irq_mask("STARTED", "RX_READY")
    net.env.check_clean()


async def fill_by_scan(net, node, count, channel=6):
    """Deliver count broadcast frames in scan mode, before the schedule starts."""
    await node.write("SCAN_CHANNEL", channel)
    await node.write("SCAN", 1)
    await node.cycles(4)
    sfd = now_fs() + 200 * TICK_FS
    for index in range(count):
        body = build_frame(DATA, dsn=0xA0 + index, dst_pan=PAN, dst=0xFFFF, src=0x0999, payload=bytes(20))
        net.env.air.inject(node.index, with_fcs(body), channel, sfd)
        sfd += 400 * TICK_FS
    await wait_rx_full(node, (1 << count) - 1)
    await node.write("SCAN", 0)
    await node.clear_irq()


# NACK while every RX buffer is used, then delivery once the host frees one
@cocotb.test(**TIMEOUT)
async def test_nack_rx_overflow(dut):
    net = await make_net(dut, 24, csma=csma_word(max_retries=5))
    rng = random.Random(24)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    dut._log.info("filling node 1's seven RX buffers in scan mode")
    await fill_by_scan(net, node1, 7)
    body = data_body(0x40, ADDR[0], ADDR[1], 50, rng)
    await queue_frame(node0, 0, body, 0)
    await net.start(0x900)

    for asn in (0x900, 0x901):
        await net.wait_slot(asn)
        status = await desc_status(node0, 0)
        dut._log.info("ASN %#x with no free buffer: %s", asn, status)
        expect_status(status, QUEUED, OK, asn - 0x900 + 1, what=f"after the NACK in ASN {asn:#x}")
    assert await node1.irq_status() & irq_mask("RX_OVERFLOW")
    entry = await nbr_status(node1, 0)
    assert entry["record_valid"] == 0, "a NACKed frame wrote the record"
    dut._log.info("releasing buffer 2")
    await node1.write_raw(REGISTERS["RX_FULL"].offset, 1 << 2)
    status = await wait_done(node0, 0)
    expect_status(status, DONE, OK, 2, what="after the release")
    acks = net.frames(1)
    nacks = [ack.psdu[8] >> 7 for ack in acks]
    assert nacks == [1, 1, 0], f"NACK bits of the ACKs: {nacks}"
    rx_sfds = []
    for frame in net.frames(0, DATA):
        reception = next(r for r in node1.rx.received if r.frame is frame)
        rx_sfds.append((node1.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK)
    for ack, frame, rx_sfd, nack in zip(acks, net.frames(0, DATA), rx_sfds, (1, 1, 0)):
        correction = time_correction(net.tmpl.tx_sfd(net.slot_start(net.frame_asn(frame))), rx_sfd, 1)
        assert ack.psdu == enhanced_ack(0x40, ADDR[0].to_bytes(2, "little"), correction, nack=bool(nack))
    assert await node1.read("RX_FULL") == 0x7F
    meta, data = await node1.read_rx(2)
    assert data == body and meta["ack"] == 1 and meta["nack"] == 0 and meta["asn"] == 0x902
    assert (await nbr_status(node1, 0))["record_valid"] == 1
    net.env.check_clean()


def run_shared_model(queue, link, first_asn, slots, kind):
    """Slot-by-slot plans of a slotframe of size 1 whose one link is link.

    kind is the outcome of every attempt, or a list of the outcomes of the attempts in order.
    """
    outcomes = iter(kind) if isinstance(kind, list) else None
    history = []
    for asn in range(first_asn, first_asn + slots):
        plan, _ = prefetch([(0, link, 4)], queue)
        descriptor = plan.descriptor if plan.kind == "tx" else None
        if descriptor is not None:
            queue.outcome(descriptor, kind if outcomes is None else next(outcomes), shared=link.shared)
        snapshot = {n: (queue.neighbors[n].be, queue.neighbors[n].window) for n in queue.neighbors}
        history.append((asn, descriptor, snapshot, [d.status_word() for d in queue.descriptors]))
    return history


async def check_backoff_history(dut, net, node, history):
    """Compare neighbor 2's backoff and DESC0_STATUS with the model in every slot of history."""
    for asn, descriptor, backoff, words in history:
        await net.wait_slot(asn)
        entry = await nbr_status(node, 2)
        status = await node.read("DESC0_STATUS")
        dut._log.info("ASN %#x: attempt %s, BE %d window %d, DESC0 %#x", asn, descriptor, entry["be"],
                      entry["window"], status)
        assert (entry["be"], entry["window"]) == backoff[2], \
            f"ASN {asn:#x}: neighbor 2 BE/window {entry['be']}/{entry['window']}, model {backoff[2]}"
        assert status == words[0], f"ASN {asn:#x}: DESC0_STATUS {status:#x}, model {words[0]:#x}"


# CCA busy on a shared cell with CCA_EN
@cocotb.test(**TIMEOUT)
async def test_cca_busy_shared(dut):
    csma = Csma(min_be=1, max_be=3, max_retries=3)
    net = await make_net(dut, 25, nodes=1, csma=csma_word(1, 3, 3))
    node = net.nodes[0]
    link = Link(0, tx=True, shared=True)
    await node.set_slotframe(0, 1, [link])
    await node.write("CCA_EN", 1)
    node.radio.busy_next(100)
    body = data_body(0x51, ADDR[0], ADDR[1], 30, random.Random(25))
    await queue_frame(node, 0, body, 2)
    queue = TxQueue(csma=csma)
    queue.queue(0, len(body), 2)
    slots = 14
    history = run_shared_model(queue, link, 0x100, slots, CCA_BUSY)
    await net.start(0x100)
    await check_backoff_history(dut, net, node, history)
    attempts = [(net.asn_at(node.nt_in_cycle(a.rise_edge)), a.cca, a.busy) for a in node.radio.attempts]
    expected = [(asn, True, True) for asn, descriptor, _, _ in history if descriptor is not None]
    assert attempts == expected, f"attempts {attempts}, model {expected}"
    expect_status(await desc_status(node, 0), DONE, CCA_FAIL, 4, what="final")
    assert not net.env.air.frames
    net.env.check_clean()


# cca_abort and tx_start in one cycle on a shared cell with CCA_EN
@cocotb.test(**TIMEOUT)
async def test_cca_abort_with_start(dut):
    csma = Csma(min_be=1, max_be=3, max_retries=3)
    net = await make_net(dut, 43, nodes=1, csma=csma_word(1, 3, 3))
    node = net.nodes[0]
    link = Link(0, tx=True, shared=True)
    await node.set_slotframe(0, 1, [link])
    await node.write("CCA_EN", 1)
    node.radio.busy_next(1)
    node.radio.abort_with_start = True
    body = data_body(0x53, ADDR[0], ADDR[1], 30, random.Random(43), ar=False)
    await queue_frame(node, 0, body, 2)
    queue = TxQueue(csma=csma)
    queue.queue(0, len(body), 2)
    slots = 6
    history = run_shared_model(queue, link, 0x120, slots, [CCA_BUSY, SENT])
    await net.start(0x120)
    await check_backoff_history(dut, net, node, history)

    # the first attempt ends by the abort, the retry goes on air
    attempts = node.radio.attempts
    first = attempts[0]
    assert first.busy and first.abort_edge is not None and first.start_edge == first.abort_edge, \
        f"first attempt: tx_start at edge {first.start_edge}, cca_abort at edge {first.abort_edge}"
    seen = [(net.asn_at(node.nt_in_cycle(a.rise_edge)), a.cca, a.busy) for a in attempts]
    planned = [asn for asn, descriptor, _, _ in history if descriptor is not None]
    expected = [(asn, True, index == 0) for index, asn in enumerate(planned)]
    assert seen == expected, f"attempts {seen}, model {expected}"
    expect_status(await desc_status(node, 0), DONE, OK, 1, what="after the retry")
    assert [f.psdu[:-2] for f in net.env.air.frames] == [body], "frames on air"
    assert await node.irq_status() & irq_mask("TX_DONE"), "TX_DONE not raised"
    net.env.check_clean()


# TSCH CSMA-CA with two neighbors queued on one shared cell
@cocotb.test(**TIMEOUT)
async def test_csma_two_neighbors(dut):
    seed = 26
    rng = random.Random(seed)
    csma = Csma(min_be=rng.choice([1, 2]), max_be=rng.choice([3, 4]), max_retries=4)
    net = await make_net(dut, seed, nodes=1, csma=csma_word(csma.min_be, csma.max_be, csma.max_retries))
    node = net.nodes[0]
    link = Link(0, tx=True, shared=True)
    await node.set_slotframe(0, 1, [link])
    queue = TxQueue(csma=csma)
    for n in (0, 1):
        await node.write(f"NBR{n}", nbr_word(0x100 + n))
        queue.write_neighbor(n, 0x100 + n, True)
    bodies = []
    for d, neighbor in enumerate([0, 1, 0, 1]):
        body = data_body(0x70 + d, ADDR[0], 0x0100 + neighbor, rng.randrange(12, 90), rng)
        bodies.append(body)
        await queue_frame(node, d, body, neighbor)
        queue.queue(d, len(body), neighbor)
    slots = 40
    history = run_shared_model(queue, link, 0x300, slots, OUT_NO_ACK)
    dut._log.info("model attempts: %s", [(hex(a), d) for a, d, _, _ in history if d is not None])
    await net.start(0x300)
    for asn, descriptor, backoff, words in history:
        await net.wait_slot(asn)
        entries = [await nbr_status(node, n) for n in (0, 1)]
        seen = [(e["be"], e["window"]) for e in entries]
        assert seen == [backoff[0], backoff[1]], f"ASN {asn:#x}: BE/window {seen}, model {[backoff[0], backoff[1]]}"
        if asn % 8 == 0 or descriptor is None:
            statuses = [await node.read(f"DESC{d}_STATUS") for d in range(4)]
            assert statuses == words, f"ASN {asn:#x}: DESC status {[hex(s) for s in statuses]}, model " \
                                      f"{[hex(w) for w in words]}"
        dut._log.info("ASN %#x: descriptor %s, neighbors %s", asn, descriptor, seen)
    sent = [(net.frame_asn(f), bodies.index(f.psdu[:-2])) for f in net.env.air.frames]
    expected = [(asn, d) for asn, d, _, _ in history if d is not None]
    assert sent == expected, f"frames on air {sent}, model {expected}"
    net.env.check_clean()


async def send_and_check(net, tx, d, body, neighbor, rx_side, expect_delivered, gets_ack=True, what=""):
    """Send one frame from node tx with descriptor d, check the outcome against the receiver model."""
    sender, receiver = net.nodes[tx], net.nodes[1 - tx]
    before = len(net.frames(tx))
    acks_before = len(net.frames(1 - tx))
    await queue_frame(sender, d, body, neighbor)
    status = await wait_done(sender, d)
    await sender.cycles(64)
    result, buffer = rx_side.receive(with_fcs(body), gets_ack=gets_ack)
    net.log.info("%s: descriptor %d %s, model deliver %s ack %s nack %s", what, d, status, result.deliver,
                 result.ack, result.nack)
    assert result.deliver == expect_delivered, f"{what}: the model says deliver {result.deliver}"
    assert len(net.frames(tx)) == before + 1, f"{what}: {len(net.frames(tx)) - before} frames sent"
    acks = net.frames(1 - tx)[acks_before:]
    assert len(acks) == int(result.ack), f"{what}: {len(acks)} ACKs on air"
    if acks:
        assert acks[0].psdu[8] >> 7 == int(result.nack)
    expect_status(status, DONE, OK, 0, what=what)
    full = await receiver.read("RX_FULL")
    assert full == rx_side.buffers.full_word, f"{what}: RX_FULL {full:#x}, model {rx_side.buffers.full_word:#x}"
    if result.deliver:
        meta, data = await receiver.read_rx(buffer)
        assert data == body and meta["ack"] == int(result.ack), f"{what}: buffer {buffer} {meta}"
        await receiver.write_raw(REGISTERS["RX_FULL"].offset, 1 << buffer)
        rx_side.buffers.release(1 << buffer)
    await sender.write(f"DESC{d}_STATUS", 1 << 31)


# Duplicate rules: sync frames and broadcasts never touch the record, rewrites clear it, DSN wrap
@cocotb.test(**TIMEOUT)
async def test_duplicate_rules(dut):
    net = await make_net(dut, 27, csma=csma_word(sync_be=0))
    rng = random.Random(27)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, sync=True)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    rx_side = RxSide(node1, {0: ADDR[0]})
    await net.start(0x500)
    await wait_irq_bit(node0, "STARTED")

    # a TSU sync frame carrying the DSN of the next data frame
    dut._log.info("TSU sync frame with DSN 0x2B, then a data frame with DSN 0x2B")
    sync_body = build_frame(DATA, dsn=0x2B, dst_pan=PAN, dst=0xFFFF, src=ADDR[0], payload=bytes(range(16)))
    offer = node0.tsu.offer(air_bytes(with_fcs(sync_body)))
    await node0.tsu.wait_done()
    assert offer.abort_edge is None and offer.start_edge is not None, "TSU frame not sent"
    await node0.cycles(200)
    rx_side.receive(with_fcs(sync_body), gets_ack=True, tsu=True)
    assert await node1.read("RX_FULL") == 0, "the TSU sync frame was delivered"
    assert (await nbr_status(node1, 0))["record_valid"] == 0, "the TSU sync frame wrote the record"
    body = data_body(0x2B, ADDR[0], ADDR[1], 24, rng)
    await send_and_check(net, 0, 0, body, 0, rx_side, True, what="data frame after the sync frame")

    # a broadcast carrying the DSN of the next data frame
    dut._log.info("broadcast with DSN 0x2C, then a data frame with DSN 0x2C")
    await send_and_check(net, 0, 1, data_body(0x2C, ADDR[0], 0xFFFF, 20, rng, ar=False), NBR_ANY, rx_side, True,
                         what="broadcast")
    await send_and_check(net, 0, 2, data_body(0x2C, ADDR[0], ADDR[1], 20, rng), 0, rx_side, True,
                         what="data frame after the broadcast")

    # same DSN again is a duplicate, until the entry is rewritten
    dut._log.info("duplicate of DSN 0x2C, then a rewritten entry")
    await send_and_check(net, 0, 3, data_body(0x2C, ADDR[0], ADDR[1], 21, rng), 0, rx_side, False,
                         what="duplicate")
    assert (await nbr_status(node1, 0))["record_valid"] == 1
    await node1.write("NBR0", nbr_word(ADDR[0]))
    rx_side.queue.write_neighbor(0, ADDR[0], True)
    assert (await nbr_status(node1, 0))["record_valid"] == 0, "a neighbor write left RECORD_VALID set"
    await send_and_check(net, 0, 0, data_body(0x2C, ADDR[0], ADDR[1], 22, rng), 0, rx_side, True,
                         what="same DSN after the rewrite")

    # DSN wrap from 255 to 0
    dut._log.info("DSN 254, 255, 0, then 0 again")
    for d, (dsn, delivered) in enumerate([(254, True), (255, True), (0, True), (0, False)]):
        await send_and_check(net, 0, d, data_body(dsn, ADDR[0], ADDR[1], 18 + d, rng), 0, rx_side, delivered,
                             what=f"DSN {dsn}")
    status = await node1.irq_status()
    assert status & irq_mask("RX_OVERFLOW", "RX_DROP") == 0, f"node 1 IRQ_STATUS {status:#x}"
    net.env.check_clean()


async def wait_irq_bit(node, name, limit_cycles=100_000, poll=32):
    for _ in range(limit_cycles // poll):
        if await node.irq_status() >> IRQ[name] & 1:
            return
        await node.cycles(poll)
    raise AssertionError(f"node {node.index}: {name} not raised")


# ACK lost while the last RX buffer holds the frame
@cocotb.test(**TIMEOUT)
async def test_duplicate_ack_lost_full(dut):
    net = await make_net(dut, 28)
    rng = random.Random(28)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    dut._log.info("filling six of node 1's seven RX buffers")
    await fill_by_scan(net, node1, 6)
    body = data_body(0x2B, ADDR[0], ADDR[1], 60, rng)
    await queue_frame(node0, 0, body, 0)
    net.env.air.drop_next(1, 0)
    await net.start(0x600)
    status = await wait_done(node0, 0)
    dut._log.info("descriptor after the lost ACK and the retry: %s", status)
    expect_status(status, DONE, OK, 1, what="retry acknowledged from the record")
    acks = net.frames(1)
    assert len(acks) == 2 and [ack.psdu[8] >> 7 for ack in acks] == [0, 0], "ACKs of the two attempts"
    assert [net.frame_asn(f) for f in net.frames(0)] == [0x600, 0x601]
    assert await node1.read("RX_FULL") == 0x7F
    meta, data = await node1.read_rx(6)
    assert data == body and meta["ack"] == 1
    status = await node1.irq_status()
    assert status & irq_mask("RX_OVERFLOW") == 0, f"node 1 raised RX_OVERFLOW for the duplicate ({status:#x})"
    net.env.check_clean()


# A secured frame with AR gets the unsecured Enhanced ACK
@cocotb.test(**TIMEOUT)
async def test_secured_frame_acked(dut):
    net = await make_net(dut, 29)
    rng = random.Random(29)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    body = data_body(0x77, ADDR[0], ADDR[1], 45, rng, security=True)
    assert body[0] & 0x08
    await queue_frame(node0, 0, body, 0)
    await net.start(0x700)
    status = await wait_done(node0, 0)
    frame = net.frames(0)[0]
    reception = next(r for r in node1.rx.received if r.frame is frame)
    rx_sfd = (node1.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK
    correction = time_correction(net.tmpl.tx_sfd(net.slot_start(0x700)), rx_sfd, 1)
    ack = net.frames(1)[0]
    dut._log.info("ACK of the secured frame: %s", ack.psdu.hex())
    assert ack.psdu == enhanced_ack(0x77, ADDR[0].to_bytes(2, "little"), correction)
    expect_status(status, DONE, OK, 0, correction, "secured frame")
    meta, data = await node1.read_rx(0)
    assert data == body and meta["ack"] == 1 and meta["nack"] == 0
    net.env.check_clean()


# A frame from an extended source address gets the 17-byte Enhanced ACK
@cocotb.test(**TIMEOUT)
async def test_ext_source_acked(dut):
    net = await make_net(dut, 39)
    rng = random.Random(39)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    source = bytes(rng.getrandbits(8) for _ in range(8))
    body = data_body(0x78, source, ADDR[1], 45, rng)
    await queue_frame(node0, 0, body, 0)
    await net.start(0x740)
    status = await wait_done(node0, 0)
    frame = net.frames(0)[0]
    reception = next(r for r in node1.rx.received if r.frame is frame)
    rx_sfd = (node1.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK
    correction = time_correction(net.tmpl.tx_sfd(net.slot_start(0x740)), rx_sfd, 1)
    ack = net.frames(1)[0]
    dut._log.info("ACK of the frame from %s: %s", source.hex(), ack.psdu.hex())
    assert len(ack.psdu) == 17, f"ACK PHR length {len(ack.psdu)}, expected 17"
    assert ack.psdu == enhanced_ack(0x78, source, correction)
    expect_status(status, DONE, OK, 0, correction, "frame from an extended source")
    meta, data = await node1.read_rx(0)
    assert data == body and meta["ack"] == 1 and meta["nack"] == 0
    net.env.check_clean()


# An ACK whose valid instant lies past the slot end is not sent, and the next slot still sends
@cocotb.test(**TIMEOUT)
async def test_ack_past_slot_end(dut):
    net = await make_net(dut, 40)
    rng = random.Random(40)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 2, [Link(0, tx=True, neighbor=0), Link(1, rx=True)])
    await node1.set_slotframe(0, 2, [Link(0, rx=True), Link(1, tx=True, neighbor=0)])
    await node1.write("TS_TX_ACK_DELAY", net.tmpl.length)
    bodies = [data_body(0x80 + n, ADDR[n], ADDR[1 - n], 40, rng) for n in range(2)]
    await queue_frame(node0, 0, bodies[0], 0)
    await queue_frame(node1, 0, bodies[1], 0)
    start_asn = 0x780
    await net.start(start_asn)

    # slot start_asn: the frame of node 0 is kept, its ACK is cut by the slot end
    await net.wait_slot(start_asn + 1)
    assert await node1.irq_status() & irq_mask("SLOT_CUT"), "SLOT_CUT not raised for the cut ACK"
    meta, data = await node1.read_rx(0)
    assert data == bodies[0] and meta["ack"] == 1, f"buffer 0: {meta}"

    # slot start_asn + 1: the frame of node 1 goes and is acknowledged
    status = await wait_done(node1, 0)
    expect_status(status, DONE, OK, 0, what="frame in the slot after the cut ACK")
    sent = net.frames(1, DATA)
    assert [(net.frame_asn(f), f.psdu[:-2]) for f in sent] == [(start_asn + 1, bodies[1])]
    first = net.frames(0, DATA)[0]
    assert net.frame_asn(first) == start_asn
    assert all(net.frame_asn(f) != start_asn for f in net.frames(1, ACK)), "ACK sent after its slot end"
    net.env.check_clean()


# A broadcast right after the frame of an RX cell: the cell's frame keeps its Enhanced ACK
WRITER_BUSY = 18


async def cell_frame_and_follower(net, node, asn, body_a, body_b, gap):
    """Frame A in the RX cell of slot asn and broadcast B with its SFD gap cycles after A's last byte.

    Returns the list of mismatches against the specification.
    """
    tmpl, air = net.tmpl, net.env.air
    psdu_a, psdu_b = with_fcs(body_a), with_fcs(body_b)
    begin = net.slot_start(asn)
    await node.wait_nt(begin, 100)
    attempts = len(node.radio.attempts)

    # A's SFD strobe 50 cycles after the RX open instant, bytes 8 cycles apart, B at one byte a cycle
    open_cycle = first_cycle_reached(node, tmpl.rx_open(begin))
    sfd_a = open_cycle + 50
    last_a = sfd_a + tmpl.byte_ticks * (len(psdu_a) + 1)
    frame_a = air.inject(0, psdu_a, 4, node.edge_time(sfd_a) - node.tick_fs // 4 - RX_LATENCY * node.tick_fs,
                         byte_periods=tmpl.byte_ticks)
    frame_b = None
    if gap is not None:
        frame_b = air.inject(0, psdu_b, 4, node.edge_time(last_a + gap) - node.tick_fs // 4
                             - RX_LATENCY * node.tick_fs, byte_periods=1, forced=True)
    await node.wait_nt(begin, 4500)

    # frames driven as planned
    problems = []
    rx_a = next((r for r in node.rx.received if r.frame is frame_a), None)
    rx_b = next((r for r in node.rx.received if r.frame is frame_b), None)
    assert rx_a is not None and rx_a.sfd_edge == sfd_a and rx_a.strobes[-1][0] == last_a, \
        f"frame A not driven with its SFD in cycle {sfd_a} and its last byte in {last_a}"
    assert gap is None or rx_b is not None and rx_b.sfd_edge == last_a + gap \
        and rx_b.strobes[0][0] == last_a + gap + 1, f"frame B not driven with its SFD in cycle {last_a + gap}"

    # A's Enhanced ACK at A's nominal end + TS_TX_ACK_DELAY
    sfd_time = (node.nt_in_cycle(sfd_a) - RX_LATENCY) & NT_MASK
    end = tmpl.frame_end(sfd_time, len(psdu_a))
    rise = first_cycle_reached(node, (tmpl.ack_sfd(end) - tmpl.tx_lead) & NT_MASK) + 2
    correction = time_correction(tmpl.tx_sfd(begin), sfd_time, tmpl.us_ticks)
    expected_ack = enhanced_ack(0x11, (0x0033).to_bytes(2, "little"), correction)
    sent = node.radio.attempts[attempts:]
    if len(sent) != 1:
        problems.append(f"{len(sent)} frames sent, expected A's ACK alone")
    if sent:
        ack = sent[0]
        psdu = ack.frame.psdu if ack.frame is not None else b""
        sfd_error = float(node.ticks_of_fs(ack.frame.sfd_fs) - tmpl.ack_sfd(end)) if ack.frame else None
        if ack.rise_edge != rise or psdu != expected_ack:
            problems.append(f"ACK valid rose at A's last byte {ack.rise_edge - last_a:+d} with {psdu.hex()}, "
                            f"expected {rise - last_a:+d} with {expected_ack.hex()} (DSN 0x11, to 0x0033, "
                            f"correction {correction})")
        elif abs(sfd_error) > 2:
            problems.append(f"ACK SFD {sfd_error:+.1f} ticks from A's nominal end + TS_TX_ACK_DELAY")

    # B gets a buffer only once the writer has finished A's delivery. The
    # writer is busy until 18 cycles after A's last byte, so a PHR of B in
    # cycle E + 18 or E + 19 may find it either way.
    phr_b = gap + 1 if gap is not None else None
    if phr_b is None:
        b_delivered = [None]
    elif phr_b <= WRITER_BUSY - 1:
        b_delivered = [False]
    elif phr_b <= WRITER_BUSY + 1:
        b_delivered = [False, True]
    else:
        b_delivered = [True]
    full = await node.read("RX_FULL")
    irq = await node.irq_status()
    overflow = bool(irq & irq_mask("RX_OVERFLOW"))
    seen = {0x1: None if gap is None else False, 0x3: True}.get(full, "other")
    if seen not in b_delivered or overflow != (seen is False) or irq & ~irq_mask("RX_READY", "RX_OVERFLOW") \
            or not irq & irq_mask("RX_READY"):
        names = {None: "no B", False: "B with RX_OVERFLOW", True: "B in buffer 1"}
        problems.append(f"RX_FULL {full:#x} and IRQ_STATUS {irq:#x}, expected A in buffer 0 and "
                        f"{' or '.join(names[d] for d in b_delivered)}")

    # A delivered once with its metadata, B as a frame outside the cell
    meta, data = await node.read_rx(0)
    got = (data, meta["length"], meta["ack"], meta["nack"], meta["slotframe"], meta["channel"], meta["scan"],
           meta["asn"], meta["sfd_time"])
    if got != (body_a, len(body_a), 1, 0, 0, 4, 0, asn, sfd_time):
        problems.append(f"buffer 0 {data.hex()} with {({k: v for k, v in meta.items() if k != 'words'})}, "
                        f"expected A with ACK 1, ASN {asn:#x}, SFD_TIME {sfd_time:#x}")
    if full & 2:
        sfd_time_b = (node.nt_in_cycle(last_a + gap) - RX_LATENCY) & NT_MASK
        meta, data = await node.read_rx(1)
        got = (data, meta["ack"], meta["nack"], meta["channel"], meta["asn"], meta["sfd_time"])
        if got != (body_b, 0, 0, 4, asn, sfd_time_b):
            problems.append(f"buffer 1 {data.hex()} with {({k: v for k, v in meta.items() if k != 'words'})}, "
                            f"expected B with ACK 0, ASN {asn:#x}, SFD_TIME {sfd_time_b:#x}")
    await node.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await node.clear_irq()
    return problems


@cocotb.test(**TIMEOUT)
async def test_ack_with_frame_after(dut):
    """A broadcast whose SFD follows the last byte of an RX cell's frame by 1 to 24 cycles leaves its ACK alone."""
    tmpl = template(lead=58)
    net = await make_net(dut, 43, nodes=1, ppm=[0], tmpl=tmpl)
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, rx=True)])
    rng = random.Random(43)
    body_a = build_frame(DATA, dsn=0x11, dst_pan=PAN, dst=ADDR[0], src=0x0033, ar=True, version=2,
                         payload=bytes(rng.getrandbits(8) for _ in range(19)))
    body_b = build_frame(DATA, dsn=0x22, dst_pan=PAN, dst=0xFFFF, src=0x0044, version=2,
                         payload=bytes(rng.getrandbits(8) for _ in range(12)))
    rules = Filter(PAN, ADDR[0])
    assert verdict(with_fcs(body_a), rules).needs_ack and not verdict(with_fcs(body_b), rules).needs_ack
    start_asn = 0x900
    await net.start(start_asn)
    await net.wait_slot(start_asn, 100)
    await node.clear_irq()

    # check the bench on A alone
    problems = await cell_frame_and_follower(net, node, start_asn + 1, body_a, body_b, None)
    assert not problems, f"frame A alone: {'; '.join(problems)}"
    dut._log.info("frame A alone: acknowledged and delivered")
    failures = []
    for index, gap in enumerate(range(1, 25)):
        problems = await cell_frame_and_follower(net, node, start_asn + 2 + index, body_a, body_b, gap)
        for problem in problems:
            dut._log.error("B's SFD %d cycles after A's last byte: %s", gap, problem)
        if not problems:
            dut._log.info("B's SFD %d cycles after A's last byte: A acknowledged and delivered", gap)
        failures += [f"gap {gap}: {problem}" for problem in problems]
    assert not failures, "; ".join(failures)
    net.env.check_clean()


# Unicast frames with AR after the cell's frame, frames around an ACK wait, SFD strobes at the RX window edges
def strobe_frame(net, node, edge, psdu, byte_periods, forced=True):
    """Frame from a virtual sender on channel 4 with its SFD strobe in the cycle that ends at edge."""
    sfd_fs = node.edge_time(edge) - node.tick_fs // 4 - RX_LATENCY * node.tick_fs
    return net.env.air.inject(node.index, psdu, 4, sfd_fs, byte_periods=byte_periods, forced=forced)


def last_byte_cycle(edge, psdu, byte_periods):
    return edge + byte_periods * (len(psdu) + 1)


def driven(node, frame, sfd_edge, byte_periods):
    """True when the RX driver gave frame its SFD in sfd_edge and its last byte in the planned cycle."""
    reception = next((r for r in node.rx.received if r.frame is frame), None)
    return reception is not None and reception.sfd_edge == sfd_edge \
        and reception.strobes[-1][0] == last_byte_cycle(sfd_edge, frame.psdu, byte_periods)


def sfd_time_of(node, sfd_edge):
    return (node.nt_in_cycle(sfd_edge) - RX_LATENCY) & NT_MASK


def cell_ack(net, node, begin, sfd_edge, psdu, byte_periods, nack=False):
    """Valid rise cycle and PSDU of the Enhanced ACK of a frame received in the slot that begins at begin."""
    tmpl = net.tmpl
    sfd_time = sfd_time_of(node, sfd_edge)
    end = tmpl.frame_end(sfd_time, len(psdu))
    rise = first_cycle_reached(node, (tmpl.ack_sfd(end) - tmpl.tx_lead) & NT_MASK) + 2

    # keep the rise after the latest end of the preparation, which is only bounded
    prepared = max(last_byte_cycle(sfd_edge, psdu, byte_periods) + 30,
                   first_cycle_reached(node, tmpl.tx_sfd(begin)) + 51, sfd_edge + 72)
    assert rise > prepared, f"ACK valid instant in cycle {rise}, before the preparation bound {prepared}"
    header = parse_header(psdu[:-2])
    correction = time_correction(tmpl.tx_sfd(begin), sfd_time, tmpl.us_ticks)
    return rise, enhanced_ack(header.dsn, header.src_addr, correction, nack)


def sent_since(node, count):
    return [(a.rise_edge, a.frame.psdu if a.frame is not None else b"") for a in node.radio.attempts[count:]]


def describe_sent(sent, reference):
    return ", ".join(f"valid at {edge - reference:+d} with {psdu.hex()}" for edge, psdu in sent) or "nothing"


def writer_choices(phr, busy):
    """Whether a PHR phr cycles after a frame's last byte gets a buffer, the writer being busy busy cycles after it."""
    if phr <= busy - 1:
        return [False]
    if phr <= busy + 1:
        return [False, True]
    return [True]


class Levels:
    """Cycles in which rx_on and the interrupt line of a node change."""

    def __init__(self, node):
        self.rx_on, self.irq = [], []
        self.previous = (0, 0)
        node.on_edge.append(self)

    def __call__(self, node, edge):
        now = (node.radio.rx_on, node.irq_value)
        for index, changes in enumerate((self.rx_on, self.irq)):
            if now[index] != self.previous[index]:
                changes.append((edge, now[index]))
        self.previous = now

    @staticmethod
    def after(changes, edge):
        return [change for change in changes if change[0] > edge]


class Receiver:
    """The node's neighbor table and ACK decisions as the model keeps them."""

    def __init__(self, senders):
        self.queue = TxQueue()
        for index, key in senders.items():
            self.queue.write_neighbor(index, key, True)
        self.filter = Filter(PAN, ADDR[0])

    def decide(self, psdu, buffer):
        result = decide(verdict(psdu, self.filter), buffer, self.queue.neighbors, True)
        apply_record(self.queue.neighbors, result)
        return result

    def record_valid(self, index):
        return int(self.queue.neighbors[index].record_valid)


async def check_delivered(net, node, asn, deliveries):
    """Mismatches of the buffers of deliveries, a list of (buffer, psdu, SFD strobe cycle, RxResult)."""
    problems = []
    for buffer, psdu, sfd_edge, result in deliveries:
        meta, data = await node.read_rx(buffer)
        got = (data, meta["length"], meta["ack"], meta["nack"], meta["slotframe"], meta["channel"], meta["scan"],
               meta["asn"], meta["sfd_time"])
        want = (psdu[:-2], len(psdu) - 2, int(result.ack), int(result.nack), 0, 4, 0, asn,
                sfd_time_of(node, sfd_edge))
        if got != want:
            problems.append(f"buffer {buffer} holds {data.hex()} with "
                            f"{({k: hex(v) for k, v in meta.items() if k != 'words'})}, expected "
                            f"{psdu[:-2].hex()} with ACK {want[2]}, NACK {want[3]}, ASN {asn:#x}, "
                            f"SFD_TIME {want[8]:#x}")
    return problems


async def cell_frame_and_unicast(net, node, asn, psdu_a, psdu_b, gap, receiver):
    """Frame A in the RX cell of slot asn and unicast B with AR whose SFD comes gap cycles after A's last byte.

    With gap None, A comes alone. receiver is the model of the node's decisions and records. Returns the
    mismatches.
    """
    tmpl = net.tmpl
    begin = net.slot_start(asn)
    await node.wait_nt(begin, 100)
    attempts = len(node.radio.attempts)

    # send A 50 cycles after the RX open instant at the air rate, and B at one byte a cycle
    sfd_a = first_cycle_reached(node, tmpl.rx_open(begin)) + 50
    last_a = last_byte_cycle(sfd_a, psdu_a, tmpl.byte_ticks)
    frame_a = strobe_frame(net, node, sfd_a, psdu_a, tmpl.byte_ticks, forced=False)
    if gap is not None:
        sfd_b = last_a + gap
        frame_b = strobe_frame(net, node, sfd_b, psdu_b, 1)
    await node.wait_nt(begin, 4500)
    assert driven(node, frame_a, sfd_a, tmpl.byte_ticks), f"frame A not driven with its SFD in cycle {sfd_a}"
    assert gap is None or driven(node, frame_b, sfd_b, 1), f"frame B not driven with its SFD in cycle {sfd_b}"

    # give A buffer 0, and B the lowest free buffer if the writer is free at its PHR
    full = await node.read("RX_FULL")
    irq = await node.irq_status()
    result_a = receiver.decide(psdu_a, 0)
    deliveries = [(0, psdu_a, sfd_a, result_a)] if result_a.deliver else []
    overflow = False
    if gap is not None:
        choices = writer_choices(gap + 1, WRITER_BUSY if result_a.deliver else 2)

        # A frame that is not delivered frees its buffer in a cycle that is not stated, so B may take
        # buffer 0 or 1.
        buffers_b = [1] if result_a.deliver else [0, 1]
        buffer_b = next((b for b in buffers_b if full >> b & 1), buffers_b[0])
        reserved = choices[0] if len(choices) == 1 else bool(full >> buffer_b & 1)
        result_b = receiver.decide(psdu_b, buffer_b if reserved else None)
        deliveries += [(buffer_b, psdu_b, sfd_b, result_b)] if result_b.deliver else []
        overflow = result_b.overflow
        net.log.info("B %s", f"delivered in buffer {buffer_b}" if result_b.deliver else "with RX_OVERFLOW")

    # expect A's Enhanced ACK alone on air, at A's own instant
    problems = []
    rise, ack = cell_ack(net, node, begin, sfd_a, psdu_a, tmpl.byte_ticks, result_a.nack)
    sent = sent_since(node, attempts)
    if sent != [(rise, ack)]:
        problems.append(f"sent {describe_sent(sent, last_a)}, expected A's ACK alone, "
                        f"{describe_sent([(rise, ack)], last_a)} (edges from A's last byte)")

    # check the decisions, deliveries and records of both frames
    expected_full = sum(1 << buffer for buffer, *_ in deliveries)
    expected_irq = (irq_mask("RX_READY") if deliveries else 0) | (irq_mask("RX_OVERFLOW") if overflow else 0)
    if full != expected_full or irq != expected_irq:
        problems.append(f"RX_FULL {full:#x} and IRQ_STATUS {irq:#x}, expected {expected_full:#x} and "
                        f"{expected_irq:#x}")
    problems += await check_delivered(net, node, asn, deliveries)
    for index in (0, 1):
        entry = await nbr_status(node, index)
        if entry["record_valid"] != receiver.record_valid(index):
            problems.append(f"NBR{index} RECORD_VALID {entry['record_valid']}, expected "
                            f"{receiver.record_valid(index)}")
    await node.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await node.clear_irq()
    return problems


async def unicast_after_cell_frame(dut, seed, cases):
    """RX cell frames A from neighbor 0 and unicast B from neighbor 1, both with AR, for cases of (A's DSN, gap)."""
    tmpl = template(lead=58)
    net = await make_net(dut, seed, nodes=1, ppm=[0], tmpl=tmpl)
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, rx=True)])
    senders = {0: 0x0033, 1: 0x0044}
    for index, key in senders.items():
        await node.write(f"NBR{index}", nbr_word(key))
    receiver = Receiver(senders)
    rng = random.Random(seed)
    start_asn = 0x980
    await net.start(start_asn)
    await net.wait_slot(start_asn, 100)
    await node.clear_irq()

    failures = []
    for index, (dsn_a, gap) in enumerate(cases):
        body_a = build_frame(DATA, dsn=dsn_a, dst_pan=PAN, dst=ADDR[0], src=senders[0], ar=True, version=2,
                             payload=bytes(rng.getrandbits(8) for _ in range(19)))
        body_b = build_frame(DATA, dsn=0xB0 + index, dst_pan=PAN, dst=ADDR[0], src=senders[1], ar=True,
                             payload=bytes(rng.getrandbits(8) for _ in range(40 + index)))
        psdu_a, psdu_b = with_fcs(body_a), with_fcs(body_b)
        assert verdict(psdu_a, receiver.filter).needs_ack and verdict(psdu_b, receiver.filter).needs_ack
        what = f"A with DSN {dsn_a:#x}" + (" alone" if gap is None else f", B {gap} cycles after its last byte")
        problems = await cell_frame_and_unicast(net, node, start_asn + 1 + index, psdu_a, psdu_b, gap, receiver)
        for problem in problems:
            dut._log.error("%s: %s", what, problem)
        if not problems:
            dut._log.info("%s: as the model says", what)
        failures += [f"{what}: {problem}" for problem in problems]
    assert not failures, "; ".join(failures)
    net.env.check_clean()


@cocotb.test(**TIMEOUT)
async def test_ack_kept_unicast_overflow(dut):
    """Unicast B with AR 1 to 4 cycles after a delivered cell frame finds the writer busy and gets RX_OVERFLOW."""
    await unicast_after_cell_frame(dut, 44, [(0x10, None)] + [(0x10 + gap, gap) for gap in range(1, 5)])


@cocotb.test(**TIMEOUT)
async def test_ack_kept_unicast_delivered(dut):
    """Unicast B with AR 1 to 4 cycles after a duplicate cell frame, and 20 after a delivered one, is delivered."""
    await unicast_after_cell_frame(dut, 45, [(0x21, None)] + [(0x21, gap) for gap in range(1, 5)] + [(0x26, 20)])


async def ack_wait_case(net, node, levels, asn, body, correction, before=None, after=None):
    """TX cell of slot asn sending body with AR, and its Enhanced ACK 100 cycles into the ACK window.

    before is a frame and the cycle of its SFD strobe relative to the rise of rx_on for the window, after a
    frame whose SFD strobe comes in the cycle after the ACK's last byte. Returns the mismatches.
    """
    tmpl = net.tmpl
    begin = net.slot_start(asn)
    await node.wait_nt(begin, 100)
    begin_edge = first_cycle_reached(node, begin)
    attempts = len(node.radio.attempts)

    # find the ACK window of the frame as sent
    end = tmpl.frame_end(tmpl.tx_sfd(begin), len(body) + 2)
    rise = first_cycle_reached(node, tmpl.ack_open(end)) + 2
    ack = enhanced_ack(body[2], ADDR[0].to_bytes(2, "little"), correction)
    sfd_ack = rise + 100
    last_ack = last_byte_cycle(sfd_ack, ack, tmpl.byte_ticks)
    frames = []
    taken = (ack, last_ack)
    if before is not None:
        psdu, offset = before
        frames.append((strobe_frame(net, node, rise + offset, psdu, 1), rise + offset, 1))

        # expect a frame whose strobe is judged with rx_on high two cycles later to be taken, ending
        # the wait with NO_ACK
        if offset + 2 >= 0:
            taken = (psdu, last_byte_cycle(rise + offset, psdu, 1))
    frames.append((strobe_frame(net, node, sfd_ack, ack, tmpl.byte_ticks, forced=False), sfd_ack,
                   tmpl.byte_ticks))
    if after is not None:
        frames.append((strobe_frame(net, node, last_ack + 1, after, 1), last_ack + 1, 1))
    await node.wait_nt(begin, 6000)
    problems = []
    for frame, sfd_edge, byte_periods in frames:
        heard = driven(node, frame, sfd_edge, byte_periods)
        if frame.psdu == ack and taken[0] == ack and not heard:
            problems.append("the radio did not receive the ACK, rx_on was low at its SFD")
        elif frame.psdu != ack:
            assert heard, f"frame not driven with its SFD in cycle {sfd_edge}"

    # check the frame on air, rx_on over the window, and the outcome in E + 3 of the taken frame
    psdu, last = taken
    sent = sent_since(node, attempts)
    if [sent_psdu for _, sent_psdu in sent] != [with_fcs(body)]:
        problems.append(f"sent {describe_sent(sent, begin_edge)}, expected the frame alone")
    seen = Levels.after(levels.rx_on, begin_edge)
    if seen != [(rise, 1), (last + 3, 0)]:
        problems.append(f"rx_on changes {[(edge - last, value) for edge, value in seen]} from the taken frame's "
                        f"last byte, expected [({rise - last}, 1), (3, 0)]")
    seen = Levels.after(levels.irq, begin_edge)[:1]
    if seen != [(last + 4, 1)]:
        problems.append(f"TX_DONE interrupt {[(edge - last, value) for edge, value in seen]} from the taken "
                        "frame's last byte, expected [(4, 1)] after the outcome in E + 3")
    status = await desc_status(node, 0)
    expected = (DONE, OK, 0, correction) if psdu == ack else (DONE, NO_ACK, 1, 0)
    if (status["state"], status["result"], status["retries"], status["correction"]) != expected:
        problems.append(f"descriptor {status}, expected state, result, retries and correction {expected}")

    # expect a broadcast to be delivered and an ACK frame to be left alone
    full = await node.read("RX_FULL")
    irq = await node.irq_status()
    receiver = Receiver({})
    deliveries = []
    expected_irq = irq_mask("TX_DONE")
    for frame, sfd_edge, _ in frames:
        if verdict(frame.psdu, receiver.filter).header.frame_type == ACK:
            continue
        buffer = len(deliveries)
        if sfd_edge == last_ack + 1 and not full >> buffer & 1:
            # The ACK frame keeps the writer busy to about two cycles after its last byte, so a broadcast
            # right after it may find no buffer.
            expected_irq |= irq_mask("RX_OVERFLOW")
            continue
        deliveries.append((buffer, frame.psdu, sfd_edge, receiver.decide(frame.psdu, buffer)))
        expected_irq |= irq_mask("RX_READY")
    expected_full = sum(1 << buffer for buffer, *_ in deliveries)
    if full != expected_full or irq != expected_irq:
        problems.append(f"RX_FULL {full:#x} and IRQ_STATUS {irq:#x}, expected {expected_full:#x} and "
                        f"{expected_irq:#x}")
    problems += await check_delivered(net, node, asn, deliveries)
    await node.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await node.clear_irq()
    await node.write("DESC0_STATUS", 1 << 31)
    return problems


async def ack_wait_cases(dut, seed, cases):
    """One TX cell with a frame with AR to neighbor 0 every other slot, for cases of (name, before, after)."""
    tmpl = template(lead=58)
    net = await make_net(dut, seed, nodes=1, ppm=[0], tmpl=tmpl, csma=csma_word(max_retries=0))
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node.write("IRQ_ENABLE", irq_mask("TX_DONE"))
    levels = Levels(node)
    rng = random.Random(seed)
    start_asn = 0xA80
    await net.start(start_asn)
    failures = []
    for index, (what, before, after) in enumerate(cases):
        # queue in the slot before, so that its prefetch plans the frame
        asn = start_asn + 1 + 2 * index
        await net.wait_slot(asn - 1, 100)
        await node.clear_irq()
        dsn = 0x71 + index
        body = data_body(dsn, ADDR[0], ADDR[1], 30, rng)
        await queue_frame(node, 0, body, 0)
        if after == "nack":
            after = enhanced_ack(dsn, ADDR[0].to_bytes(2, "little"), -300, nack=True)
        problems = await ack_wait_case(net, node, levels, asn, body, 37 - 20 * index, before, after)
        for problem in problems:
            dut._log.error("%s: %s", what, problem)
        if not problems:
            dut._log.info("%s: the outcome in the cycle the model gives", what)
        failures += [f"{what}: {problem}" for problem in problems]
    assert not failures, "; ".join(failures)
    net.env.check_clean()


def foreign_broadcast(seed):
    rng = random.Random(seed)
    return with_fcs(build_frame(DATA, dsn=0x5A, dst_pan=PAN, dst=0xFFFF, src=0x0066, version=2,
                                payload=bytes(rng.getrandbits(8) for _ in range(15))))


@cocotb.test(**TIMEOUT)
async def test_ack_wait_frames_around(dut):
    """A frame that began before the ACK window and ends in it, and a frame right after the ACK, leave ACK_OK."""
    foreign = foreign_broadcast(46)
    await ack_wait_cases(dut, 46, [
        ("frame alone", None, None),
        ("broadcast from 6 cycles before rx_on rises to 21 after", (foreign, -6), None),
        ("ACK with NACK set in the cycle after the ACK", None, "nack"),
        ("broadcast in the cycle after the ACK", None, foreign),
        ("broadcast across the rise of rx_on and one after the ACK", (foreign, -6), foreign),
    ])


@cocotb.test(**TIMEOUT)
async def test_ack_wait_open_edge(dut):
    """A broadcast with its SFD strobe from 3 cycles before to 1 after the rise of rx_on for an ACK window."""
    foreign = foreign_broadcast(48)
    await ack_wait_cases(dut, 48, [(f"broadcast with its SFD strobe {offset:+d} cycles from the rise of rx_on",
                                    (foreign, offset), None) for offset in range(-3, 2)])


async def strobe_at_window_edge(net, node, levels, asn, edge_name, offset, psdu, receiver):
    """Frame with AR whose SFD strobe comes offset cycles from the rise or the fall of rx_on in slot asn."""
    tmpl = net.tmpl
    begin = net.slot_start(asn)
    await node.wait_nt(begin, 100)
    begin_edge = first_cycle_reached(node, begin)
    attempts = len(node.radio.attempts)

    # expect rx_on from the RX open to the RX close instant, each acted on two cycles late
    rise = first_cycle_reached(node, tmpl.rx_open(begin)) + 2
    fall = first_cycle_reached(node, tmpl.rx_close(begin)) + 2
    sfd = (rise if edge_name == "open" else fall) + offset
    last = last_byte_cycle(sfd, psdu, tmpl.byte_ticks)
    frame = strobe_frame(net, node, sfd, psdu, tmpl.byte_ticks)
    await node.wait_nt(begin, 6000)
    assert driven(node, frame, sfd, tmpl.byte_ticks), f"frame not driven with its SFD in cycle {sfd}"

    # take the frame as the cell's when rx_on is high two cycles after its strobe
    cell = rise <= sfd + 2 < fall
    problems = []
    expected = [cell_ack(net, node, begin, sfd, psdu, tmpl.byte_ticks)] if cell else []
    sent = sent_since(node, attempts)
    if sent != expected:
        problems.append(f"sent {describe_sent(sent, sfd)}, expected {describe_sent(expected, sfd)} "
                        "(edges from the SFD strobe)")
    expected = [(rise, 1), (last + 3 if cell else fall, 0)]
    seen = Levels.after(levels.rx_on, begin_edge)
    if seen != expected:
        problems.append(f"rx_on changes {[(edge - sfd, value) for edge, value in seen]}, expected "
                        f"{[(edge - sfd, value) for edge, value in expected]} (edges from the SFD strobe)")

    # check the decision and delivery, which do not depend on the cell
    full = await node.read("RX_FULL")
    irq = await node.irq_status()
    deliveries = [(0, psdu, sfd, receiver.decide(psdu, 0))]
    if full != 1 or irq != irq_mask("RX_READY"):
        problems.append(f"RX_FULL {full:#x} and IRQ_STATUS {irq:#x}, expected 0x1 and {irq_mask('RX_READY'):#x}")
    problems += await check_delivered(net, node, asn, deliveries)
    await node.write_raw(REGISTERS["RX_FULL"].offset, 0x7F)
    await node.clear_irq()
    return cell, problems


@cocotb.test(**TIMEOUT)
async def test_rx_cell_frame_window_edges(dut):
    """SFD strobes from 3 cycles before to 3 after the rise and the fall of an RX cell's rx_on."""
    tmpl = template(lead=58)
    net = await make_net(dut, 47, nodes=1, ppm=[0], tmpl=tmpl)
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, rx=True)])
    levels = Levels(node)
    receiver = Receiver({})
    rng = random.Random(47)
    start_asn = 0xB80
    await net.start(start_asn)
    await net.wait_slot(start_asn, 100)
    await node.clear_irq()
    failures = []
    cases = [(edge_name, offset) for edge_name in ("open", "close") for offset in range(-3, 4)]
    for index, (edge_name, offset) in enumerate(cases):
        body = build_frame(DATA, dsn=0x30 + index, dst_pan=PAN, dst=ADDR[0], src=0x0055, ar=True, version=2,
                           payload=bytes(rng.getrandbits(8) for _ in range(40)))
        what = f"SFD strobe {offset:+d} cycles from the {'rise' if edge_name == 'open' else 'fall'} of rx_on"
        cell, problems = await strobe_at_window_edge(net, node, levels, start_asn + 1 + index, edge_name, offset,
                                                     with_fcs(body), receiver)
        for problem in problems:
            dut._log.error("%s: %s", what, problem)
        if not problems:
            dut._log.info("%s: %s, as the specification says", what,
                          "the cell's frame" if cell else "not the cell's frame")
        failures += [f"{what}: {problem}" for problem in problems]
    assert not failures, "; ".join(failures)
    net.env.check_clean()


# A time step during the CCA of a frame: the busy CCA ends the frame, which goes after a restart
@cocotb.test(**TIMEOUT)
async def test_step_during_cca(dut):
    net = await make_net(dut, 41, nodes=1, csma=csma_word(1, 3, 3))
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, tx=True, shared=True)])
    await node.write("CCA_EN", 1)
    node.radio.busy_next(1)
    body = data_body(0x61, ADDR[0], ADDR[1], 30, random.Random(41), ar=False)
    await queue_frame(node, 0, body, 2)
    await net.start(0x140)

    # step the network time after valid rose and before the CCA decision
    while not node.radio.attempts:
        await node.cycles(1)
    attempt = node.radio.attempts[0]
    assert attempt.cca and attempt.busy, "the first attempt is not a busy CCA"
    node.step(5000)
    dut._log.info("time step in the CCA of the attempt that rose at edge %d", attempt.rise_edge)
    await node.cycles(node.radio.cca_time + 20)
    assert attempt.abort_edge is not None, "no cca_abort"
    assert await node.irq_status() & irq_mask("TIME_LOST"), "TIME_LOST not raised"
    await node.cycles(200)
    assert await node.read("STATUS") & 3 == 0, "schedule still running after the time step"
    assert not net.env.air.frames, "a frame went on air"

    # restart: the frame goes in a later slot
    node.values["CTRL"] &= ~1
    await net.start(0x180)
    status = await wait_done(node, 0)
    expect_status(status, DONE, OK, 1, what="frame after the busy CCA")
    assert [f.psdu[:-2] for f in net.frames(0)] == [body]
    net.env.check_clean()


# Planned frames that do not go: stop, time step and sync loss after the prefetch
@cocotb.test(**TIMEOUT)
async def test_not_sent_paths(dut):
    net = await make_net(dut, 30, nodes=1)
    node = net.nodes[0]
    rng = random.Random(30)
    await node.set_slotframe(0, 1, [Link(0, tx=True)])
    start_asn = 0xA00
    await net.start(start_asn)
    await wait_irq_bit(node, "STARTED")
    for path in ("stop", "step", "sync"):
        await node.clear_irq()
        asn = net.asn_at(node.nt_of_fs(now_fs())) + 1
        await net.wait_slot(asn, 2000)
        bodies = [data_body(0x90 + 2 * len(path) + k, ADDR[0], ADDR[1], 30 + k, rng, ar=False) for k in range(2)]
        for d, body in enumerate(bodies):
            await queue_frame(node, d, body, 0)
        sent_before = len(net.frames(0))
        p_cycle = net.prefetch_cycle(node, asn)
        await node.wait_edge(p_cycle + 20)
        status = await desc_status(node, 0)
        expect_status(status, LOCKED, what=f"{path}: descriptor 0 after the prefetch")
        dut._log.info("%s: descriptor 0 locked by the prefetch of ASN %#x", path, asn + 1)

        # take the schedule off the plan
        if path == "stop":
            await node.write("RUN", 0)
        elif path == "step":
            node.step(5000)
        else:
            node.set_sync(0)
        await node.cycles(16)
        await net.wait_slot(asn + 1, 2500)
        statuses = [await desc_status(node, d) for d in range(2)]
        dut._log.info("%s: descriptors after the cut plan: %s", path, statuses)
        for d in range(2):
            expect_status(statuses[d], QUEUED, what=f"{path}: descriptor {d} after NOT_SENT")
        assert len(net.frames(0)) == sent_before, f"{path}: a frame went on air"
        irq = await node.irq_status()
        if path == "stop":
            expected_irq = 0
        elif path == "step":
            expected_irq = irq_mask("TIME_LOST")
        else:
            expected_irq = irq_mask("SYNC_LOST")
        assert irq & ~irq_mask("SLOT_CUT") == expected_irq, f"{path}: IRQ_STATUS {irq:#x}"

        # resume and send both in queue order
        if path == "sync":
            node.set_sync(1)
            first = asn + 2
        else:
            await node.cycles(200)
            assert await node.read("STATUS") & 3 == 0, f"{path}: schedule still running"
            assert await node.read("RUN") == 0 or path == "stop"
            node.values["CTRL"] &= ~1
            first = asn + 0x40
            await net.start(first)
        for d in range(2):
            status = await wait_done(node, d)
            expect_status(status, DONE, OK, 0, 0, f"{path}: descriptor {d} after resuming")
        sent = net.frames(0)[sent_before:]
        assert [f.psdu[:-2] for f in sent] == bodies, f"{path}: frames left out of queue order"
        assert [net.frame_asn(f) for f in sent] == [first, first + 1], \
            f"{path}: sent in {[hex(net.frame_asn(f)) for f in sent]}, expected {first:#x} and {first + 1:#x}"
        for d in range(2):
            await node.write(f"DESC{d}_STATUS", 1 << 31)
    net.env.check_clean()


# A frame held on air past its slot end: its ACK window is cut, the next plan is not sent
@cocotb.test(**TIMEOUT)
async def test_slot_cut_not_sent(dut):
    net = await make_net(dut, 31)
    rng = random.Random(31)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    bodies = [data_body(0xC0 + d, ADDR[0], ADDR[1], 40 - 5 * d, rng) for d in range(2)]
    for d, body in enumerate(bodies):
        await queue_frame(node0, d, body, d)
    start_asn = 0xB00
    await net.start(start_asn)

    # stall the radio from the middle of the first frame until after the slot end
    stall_from = (net.slot_start(start_asn) + net.tmpl.tx_offset + 150 - node0.offset) * TICK_FS
    stall_to = (net.slot_start(start_asn + 1) + 300 - node0.offset) * TICK_FS
    node0.radio.stall = lambda edge: stall_from <= node0.edge_time(edge) < stall_to
    await net.wait_slot(start_asn, net.tmpl.slot_ticks - 60)
    planned = await desc_status(node0, 1)
    expect_status(planned, LOCKED, what="descriptor 1 planned while descriptor 0 is held on air")
    await net.wait_slot(start_asn + 1)
    statuses = [await desc_status(node0, d) for d in range(2)]
    dut._log.info("after the held frame and the slot it overran: %s", statuses)
    expect_status(statuses[0], QUEUED, OK, 1, what="frame whose ACK window was cut")
    expect_status(statuses[1], QUEUED, OK, 0, what="plan of the overrun slot")
    assert await node0.irq_status() & irq_mask("SLOT_CUT"), "SLOT_CUT not raised"
    for d in range(2):
        status = await wait_done(node0, d)
        expect_status(status, DONE, OK, 1 - d, what=f"descriptor {d} after the cut")
    sent = net.frames(0)
    assert [(net.frame_asn(f), f.psdu[:-2]) for f in sent] == \
        [(start_asn, bodies[0]), (start_asn + 2, bodies[0]), (start_asn + 3, bodies[1])]
    held_end = node0.nt_in_cycle(node0.radio.attempts[0].end_edge)
    assert reached(held_end, net.slot_start(start_asn + 1)), "the held frame ended before the slot end"

    # receiver: the held frame is delivered with its ACK decided, its retry is a duplicate
    acks = net.frames(1)
    assert [net.frame_asn(a) for a in acks] == [start_asn + 2, start_asn + 3], "ACKs on air"
    assert await node1.read("RX_FULL") == 0b11
    for buffer, body in enumerate(bodies):
        meta, data = await node1.read_rx(buffer)
        assert data == body and meta["ack"] == 1, f"buffer {buffer}: {meta}"
    net.env.check_clean()


async def at_cycle(node, cycle, name, value):
    """Write a register so that its command reaches the unit in the cycle that ends at edge cycle."""
    assert node.last_edge() < cycle - 3, f"cycle {cycle} already too close"
    await node.wait_edge(cycle - 3)
    _, error, waits = await node.access(REGISTERS[name].offset, True, value, now=True)
    assert not error and waits == 0 and node.access_edge == cycle - 1, \
        f"{name} write reached the unit after edge {node.access_edge + 1}, not in cycle {cycle}"


# QUEUE and FREE commands in the cycles around the prefetch
@cocotb.test(**TIMEOUT)
async def test_prefetch_host_commands(dut):
    net = await make_net(dut, 32, nodes=1)
    node = net.nodes[0]
    rng = random.Random(32)
    await node.set_slotframe(0, 1, [Link(0, tx=True)])
    await net.start(0xC00)
    await wait_irq_bit(node, "STARTED")
    dsn = [0x10]
    problems = []

    def body(length):
        dsn[0] += 1
        return data_body(dsn[0], ADDR[0], ADDR[1], length, rng, ar=False)

    def check(ok, text):
        if not ok:
            problems.append(text)
            dut._log.error(text)

    async def next_slot():
        asn = net.asn_at(node.nt_of_fs(now_fs())) + 1
        await net.wait_slot(asn, 1000)
        await node.clear_irq()
        return asn, net.prefetch_cycle(node, asn)

    async def check_sent(expected, first, what):
        """expected: bodies sent in the slots from first on, None for a slot without a frame."""
        await net.wait_slot(first + len(expected) - 1)
        sent = {net.frame_asn(f): f.psdu[:-2] for f in net.env.air.frames if net.frame_asn(f) >= first}
        seen = [sent.get(first + offset) for offset in range(len(expected))]
        check(seen == expected, f"{what}: slots {first:#x} on carried {[x is not None for x in seen]}, expected "
                                f"{[x is not None for x in expected]}")

    async def release(index):
        await wait_done(node, index)
        await node.write(f"DESC{index}_STATUS", 1 << 31)

    # QUEUE reaching in P waits for the next prefetch, in P - 1 it is planned
    for delta in (0, -1):
        asn, p_cycle = await next_slot()
        frame = body(20)
        await node.write_frame(0, frame)
        await at_cycle(node, p_cycle + delta, "DESC0_QUEUE", queue_word(len(frame), 0))
        await node.wait_edge(p_cycle + 4)
        state = (await desc_status(node, 0))["state"]
        what = f"QUEUE reaching in P{delta:+d}"
        dut._log.info("%s: %s after P", what, STATE_NAMES[state])
        check(state == (LOCKED if delta < 0 else QUEUED), f"{what}: {STATE_NAMES[state]} after P")
        await check_sent([frame, None] if delta < 0 else [None, frame], asn + 1, what)
        await release(0)

    # FREE of another descriptor in P applies and leaves the plan
    asn, p_cycle = await next_slot()
    planned, other = body(26), body(27)
    await queue_frame(node, 2, planned, 5)
    await queue_frame(node, 3, other, 5)
    await at_cycle(node, p_cycle, "DESC3_STATUS", 1 << 31)
    await node.wait_edge(p_cycle + 4)
    states = [(await desc_status(node, d))["state"] for d in (2, 3)]
    irq = await node.irq_status()
    dut._log.info("FREE of another descriptor in P: planned %s, freed %s", *[STATE_NAMES[x] for x in states])
    check(states == [LOCKED, FREE] and not irq & irq_mask("DESC_REFUSED"),
          f"FREE of another descriptor in P: states {states}, IRQ_STATUS {irq:#x}")
    await check_sent([planned, None], asn + 1, "FREE of another descriptor in P")
    await release(2)

    # FREE of the planned descriptor in P is refused, in P - 1 it frees it
    for delta in (0, -1):
        asn, p_cycle = await next_slot()
        frame = body(24)
        await queue_frame(node, 1, frame, 3)
        await at_cycle(node, p_cycle + delta, "DESC1_STATUS", 1 << 31)
        await node.wait_edge(p_cycle + 4)
        status = await desc_status(node, 1)
        irq = await node.irq_status()
        what = f"FREE reaching in P{delta:+d}"
        dut._log.info("%s: %s, IRQ_STATUS %#x", what, STATE_NAMES[status["state"]], irq)
        if delta < 0:
            check(status["state"] == FREE and not irq & irq_mask("DESC_REFUSED"),
                  f"{what}: {STATE_NAMES[status['state']]}, IRQ_STATUS {irq:#x}, expected FREE without DESC_REFUSED")
            await check_sent([None, None], asn + 1, what)
        else:
            check(status["state"] == LOCKED and irq & irq_mask("DESC_REFUSED"),
                  f"{what}: {STATE_NAMES[status['state']]}, IRQ_STATUS {irq:#x}, expected LOCKED and DESC_REFUSED")
            await check_sent([frame], asn + 1, what)
        if (await desc_status(node, 1))["state"] != FREE:
            await release(1)
    assert not problems, "; ".join(problems)
    net.env.check_clean()


# Neighbor writes just before and in the prefetch on a shared cell
@cocotb.test(**TIMEOUT)
async def test_prefetch_neighbor_write(dut):
    csma = Csma(min_be=4, max_be=7, max_retries=15)
    net = await make_net(dut, 33, nodes=1, csma=csma_word(4, 7, 15))
    node = net.nodes[0]
    rng = random.Random(33)
    link = Link(0, tx=True, shared=True)
    await node.set_slotframe(0, 1, [link])
    await node.write("NBR0", nbr_word(ADDR[1]))
    queue = TxQueue(csma=csma)
    queue.write_neighbor(0, ADDR[1], True)
    frame = data_body(0x44, ADDR[0], ADDR[1], 30, rng)
    await queue_frame(node, 0, frame, 0)
    queue.queue(0, len(frame), 0)
    start_asn = 0xD00
    modeled = [start_asn - 1]

    def model_until(asn):
        """Apply the model's prefetches and outcomes up to the plan of slot asn; returns the last entry."""
        history = run_shared_model(queue, link, modeled[0] + 1, asn - modeled[0], OUT_NO_ACK)
        modeled[0] = asn
        return history[-1] if history else None

    await net.start(start_asn)

    # first attempt, no ACK, a nonzero window
    last = model_until(start_asn)
    await net.wait_slot(start_asn)
    entry = await nbr_status(node, 0)
    dut._log.info("after the first attempt: BE %d window %d", entry["be"], entry["window"])
    assert (entry["be"], entry["window"]) == last[2][0] and entry["window"] > 2
    asn = start_asn
    for delta in (0, -1):
        # let the window count down, then write the entry around the prefetch of slot asn
        asn += 2
        model_until(asn)
        await net.wait_slot(asn, 1000)
        p_cycle = net.prefetch_cycle(node, asn)
        before = await nbr_status(node, 0)
        assert (before["be"], before["window"]) == (queue.neighbors[0].be, queue.neighbors[0].window), \
            f"entry before the write {before}, model {queue.neighbors[0]}"
        await at_cycle(node, p_cycle + delta, "NBR0", nbr_word(ADDR[1]))
        await node.wait_edge(p_cycle + 4)
        after = await nbr_status(node, 0)
        state = (await desc_status(node, 0))["state"]
        dut._log.info("neighbor write in P%+d: window %d before, BE %d window %d after, descriptor %s", delta,
                      before["window"], after["be"], after["window"], STATE_NAMES[state])
        assert before["window"] > 0
        assert (after["be"], after["window"]) == (csma.min_be, 0), f"entry after the write in P{delta:+d}: {after}"

        # model: a write in P - 1 comes before P, a write in P overrides the countdown of P
        if delta < 0:
            queue.write_neighbor(0, ADDR[1], True)
            last = model_until(asn + 1)
            assert state == LOCKED, "the prefetch after the write did not plan the frame"
        else:
            model_until(asn + 1)
            queue.write_neighbor(0, ADDR[1], True)
            last = model_until(asn + 2)
            asn += 1
            assert state == QUEUED, "the prefetch planned the frame on its old window"
        await net.wait_slot(asn + 1)
        attempts = [net.frame_asn(f) for f in net.frames(0)]
        assert attempts[-1] == asn + 1 and (delta < 0 or asn not in attempts), \
            f"write in P{delta:+d}: attempts in {[hex(a) for a in attempts]}"
        entry = await nbr_status(node, 0)
        assert (entry["be"], entry["window"]) == last[2][0], f"entry {entry}, model {last[2][0]}"
        assert await node.read("DESC0_STATUS") == last[3][0]
    net.env.check_clean()


def offer_in_cycle(net, node, cycle, body):
    """Offer a TSU frame whose first valid cycle ends at edge cycle; returns a dict that gets the offer."""
    holder = {}
    data = air_bytes(with_fcs(body))

    def hook(each, edge):
        if edge == cycle - 1 and "offer" not in holder:
            holder["offer"] = each.tsu.offer(data)
            each.on_edge.remove(hook)

    node.on_edge.append(hook)
    return holder


# A TSU frame offered in and just before the prefetch
@cocotb.test(**TIMEOUT)
async def test_prefetch_tsu_offer(dut):
    net = await make_net(dut, 34, nodes=1, csma=csma_word(sync_be=0))
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, tx=True, sync=True)])
    await net.start(0xE00)
    await wait_irq_bit(node, "STARTED")
    problems = []
    for delta in (0, -1):
        asn = net.asn_at(node.nt_of_fs(now_fs())) + 1
        await net.wait_slot(asn, 1000)
        p_cycle = net.prefetch_cycle(node, asn)
        body = build_frame(DATA, dsn=0x60 - delta, dst_pan=PAN, dst=0xFFFF, src=ADDR[0], payload=bytes(12))
        holder = offer_in_cycle(net, node, p_cycle + delta, body)
        await net.wait_slot(asn + 2)
        offer = holder["offer"]
        frames = [f for f in net.frames(0) if f.psdu[:-2] == body]
        slots = [net.frame_asn(f) for f in frames]
        expected = asn + (1 if delta < 0 else 2)
        dut._log.info("TSU offer in P%+d (cycle %s, P %d): sent in %s, expected %#x", delta, offer.offer_edge,
                      p_cycle, [hex(a) for a in slots], expected)
        assert offer.offer_edge == p_cycle + delta
        if offer.abort_edge is not None or slots != [expected]:
            problems.append(f"TSU offer in P{delta:+d}: sent in {[hex(a) for a in slots]}, expected {expected:#x}")
        if node.tsu.current is not None:
            await node.tsu.wait_done()
    assert not problems, "; ".join(problems)
    net.env.check_clean()


# TSU frames granted one after another in SYNC TX cells
@cocotb.test(**TIMEOUT)
async def test_tsu_frames_repeated(dut):
    net = await make_net(dut, 38, nodes=1, csma=csma_word(sync_be=0))
    node = net.nodes[0]
    await node.set_slotframe(0, 1, [Link(0, tx=True, sync=True)])
    await net.start(0x1200)
    await wait_irq_bit(node, "STARTED")
    for index in range(5):
        asn = net.asn_at(node.nt_of_fs(now_fs())) + 1
        await net.wait_slot(asn, 3000)
        body = build_frame(DATA, dsn=0x80 + index, dst_pan=PAN, dst=0xFFFF, src=ADDR[0], payload=bytes(10 + index))
        offer = node.tsu.offer(air_bytes(with_fcs(body)))
        await node.tsu.wait_done()
        await node.cycles(100)
        frames = [f for f in net.frames(0) if f.psdu[:-2] == body]
        dut._log.info("TSU frame %d offered in ASN %#x: sent in %s", index, asn,
                      [hex(net.frame_asn(f)) for f in frames])
        assert offer.abort_edge is None and [net.frame_asn(f) for f in frames] == [asn + 1], \
            f"TSU frame {index} offered in ASN {asn:#x}"
        assert bytes(frames[0].data) == air_bytes(with_fcs(body))
    net.env.check_clean()


async def burst_reads(node, words, until_fs):
    """Read the RAM window back to back until until_fs; returns the waits and the wrong words."""
    h = node.h
    waits, wrong = [], []
    async with node.lock:
        await RisingEdge(node.clk)
        index = 0
        while now_fs() < until_fs:
            word = index % len(words)
            h["psel"].value = 1
            h["penable"].value = 0
            h["pwrite"].value = 0
            h["paddr"].value = RAM_BASE + 4 * word
            await RisingEdge(node.clk)
            h["penable"].value = 1
            wait = 0
            while True:
                await FallingEdge(node.clk)
                await ReadOnly()
                if int(h["pready"].value):
                    value = int(h["prdata"].value)
                    break
                wait += 1
                assert wait < 64, "pready low for 64 cycles"
                await RisingEdge(node.clk)
            await RisingEdge(node.clk)
            waits.append(wait)
            if value != words[word]:
                wrong.append((word, value))
            index += 1
        h["psel"].value = 0
        h["penable"].value = 0
    return waits, wrong


# Back-to-back maximum-size frames while the host reads the RAM window every cycle
GAP_AFTER_DELIVERY = 24


@cocotb.test(**TIMEOUT)
async def test_rx_back_to_back_host_wait(dut):
    net = await make_net(dut, 35, nodes=1, ppm=[0])
    node = net.nodes[0]
    rng = random.Random(35)
    words = [rng.getrandbits(32) for _ in range(128)]
    dut._log.info("writing the TX buffers with known words")
    for index, word in enumerate(words):
        await node.ram_write(index, word)
    await node.write("SCAN_CHANNEL", 5)
    await node.write("SCAN", 1)
    await node.cycles(4)
    bodies = []
    sfd = now_fs() + 300 * TICK_FS
    for index in range(7):
        header = build_frame(DATA, dsn=index, dst_pan=PAN, dst=ADDR[0], src=0x0555)
        body = header + bytes(rng.getrandbits(8) for _ in range(125 - len(header)))
        bodies.append(body)
        net.env.air.inject(0, with_fcs(body), 5, sfd, byte_periods=1)
        # The buffer writer is busy for 18 cycles after a delivered frame's
        # last byte, so the next PHR must come later to get a buffer
        sfd += (128 + GAP_AFTER_DELIVERY) * TICK_FS
    dut._log.info("seven 127-byte frames at one byte per cycle, %d cycles apart, host reading every cycle",
                  GAP_AFTER_DELIVERY)
    waits, wrong = await burst_reads(node, words, sfd + (RX_LATENCY + 40) * TICK_FS)
    dut._log.info("host read waits: %d accesses, min %d, max %d", len(waits), min(waits), max(waits))
    assert not wrong, f"wrong RAM reads under RX traffic: {wrong[:4]}"
    assert 1 <= min(waits) and max(waits) <= 4, f"RAM window read waits {min(waits)} to {max(waits)}, not 1 to 4"

    # every frame delivered in order
    await node.cycles(200)
    full = await node.read("RX_FULL")
    irq = await node.irq_status()
    dut._log.info("RX_FULL %#x, IRQ_STATUS %#x", full, irq)
    assert (full, irq) == (0x7F, irq_mask("RX_READY")), \
        f"seven frames gave RX_FULL {full:#x} and IRQ_STATUS {irq:#x}, expected 0x7f and RX_READY alone"
    for buffer, body in enumerate(bodies):
        meta, data = await node.read_rx(buffer)
        assert data == body, f"buffer {buffer} differs"
        assert meta["length"] == 125 and meta["scan"] == 1 and meta["channel"] == 5
    net.env.check_clean()


# Radio backpressure in bursts on maximum-size TX frames
@cocotb.test(**TIMEOUT)
async def test_tx_backpressure(dut):
    net = await make_net(dut, 36)
    rng = random.Random(36)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    bodies = [data_body(0xD0 + d, ADDR[0], ADDR[1], 125, rng) for d in range(4)]
    for d, body in enumerate(bodies):
        await queue_frame(node0, d, body, 0)
    burst = {"left": 0, "stalled": 0}

    def stall(edge):
        if burst["left"] == 0 and rng.random() < 0.1:
            burst["left"] = rng.randrange(1, 16)
        if burst["left"]:
            burst["left"] -= 1
            burst["stalled"] += 1
            return True
        return False

    node0.radio.stall = stall
    await net.start(0xF00)
    for d in range(4):
        status = await wait_done(node0, d)
        expect_status(status, DONE, OK, 0, what=f"descriptor {d} under backpressure")
    dut._log.info("ready held low for %d cycles over four frames", burst["stalled"])
    assert burst["stalled"] > 50
    sent = net.frames(0)
    assert [bytes(f.data) for f in sent] == [host_air_bytes(b, len(b)) for b in bodies]
    assert [net.frame_asn(f) for f in sent] == [0xF00 + d for d in range(4)]
    for buffer, body in enumerate(bodies):
        meta, data = await node1.read_rx(buffer)
        assert data == body and meta["ack"] == 1
    net.env.check_clean()


# FCS failure at the receiver: dropped, no ACK, and the retry is delivered
@cocotb.test(**TIMEOUT)
async def test_fcs_failure(dut):
    net = await make_net(dut, 37)
    rng = random.Random(37)
    node0, node1 = net.nodes
    await node0.set_slotframe(0, 1, [Link(0, tx=True, neighbor=0)])
    await node1.set_slotframe(0, 1, [Link(0, rx=True)])
    body = data_body(0xE1, ADDR[0], ADDR[1], 50, rng)
    await queue_frame(node0, 0, body, 0)
    net.env.air.corrupt_next(0, 1, 12, 3)
    await net.start(0x1100)
    await net.wait_slot(0x1100)
    expect_status(await desc_status(node0, 0), QUEUED, OK, 1, what="after the corrupted attempt")
    assert not net.frames(1), "an ACK followed a frame with an FCS failure"
    irq = await node1.irq_status()
    assert irq & irq_mask("RX_DROP") and not irq & irq_mask("RX_READY"), f"node 1 IRQ_STATUS {irq:#x}"
    assert await node1.read("RX_FULL") == 0
    status = await wait_done(node0, 0)
    expect_status(status, DONE, OK, 1, what="after the retry")
    assert [net.frame_asn(a) for a in net.frames(1)] == [0x1101]
    assert await node1.read("RX_FULL") == 1
    meta, data = await node1.read_rx(0)
    assert data == body and meta["ack"] == 1 and meta["asn"] == 0x1101
    net.env.check_clean()


# Random traffic over a lossy link, every slot checked against the model
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random_lossy_traffic(dut):
    seed = 38 + cocotb.RANDOM_SEED
    rng = random.Random(seed)
    csma = Csma(min_be=1, max_be=3, max_retries=3)
    net = await make_net(dut, seed, csma=csma_word(1, 3, 3), hops=(3, 8, 12, 15))
    node0, node1 = net.nodes
    links = [Link(0, tx=True, neighbor=0), Link(1, tx=True, shared=True)]
    await node0.set_slotframe(0, 2, links)
    await node1.set_slotframe(0, 2, [Link(0, rx=True), Link(1, rx=True)])
    net.env.air.loss[(0, 1)] = 0.15
    net.env.air.loss[(1, 0)] = 0.25
    model = TxQueue(csma=csma)
    model.write_neighbor(0, ADDR[1], True)
    rx_side = RxSide(node1, {0: ADDR[0]})
    bodies, held, delivered = {}, {}, []
    state = {"dsn": 240, "queued": 0}
    total, slots, start_asn = 24, 80, 0x2000

    async def queue_random(d):
        neighbor = rng.choice([0, 0, 1, 2])
        body = data_body(state["dsn"] & 0xFF, ADDR[0], ADDR[1], rng.randrange(12, 126), rng)
        state["dsn"] += 1
        state["queued"] += 1
        bodies[d] = body
        await queue_frame(node0, d, body, neighbor)
        assert model.queue(d, len(body), neighbor)

    for d in range(4):
        await queue_random(d)
    await net.start(start_asn)
    outcomes = {"ACK_OK": 0, "NO_ACK": 0, "delivered": 0, "duplicate": 0}
    for asn in range(start_asn, start_asn + slots):
        link = links[asn % 2]
        plan, _ = prefetch([(0, link, 0)], model)
        descriptor = plan.descriptor if plan.kind == "tx" else None
        await net.wait_slot(asn, 5000)

        # the frame of the slot and its ACK
        sent = [f for f in net.frames(0) if net.frame_asn(f) == asn]
        acks = [f for f in net.frames(1) if net.frame_asn(f) == asn]
        assert [f.psdu[:-2] for f in sent] == ([] if descriptor is None else [bodies[descriptor]]), \
            f"ASN {asn:#x}: sent {len(sent)} frames, model plans descriptor {descriptor}"
        if descriptor is not None:
            frame = sent[0]
            heard = any(r.frame is frame for r in node1.rx.received)
            result = rx_side.receive(frame.psdu)[0] if heard else None
            assert len(acks) == int(bool(result and result.ack)), f"ASN {asn:#x}: {len(acks)} ACKs"
            if result is not None and result.deliver:
                delivered.append(frame.psdu[:-2])
            if result is not None:
                outcomes["delivered" if result.deliver else "duplicate"] += int(result.ack or result.deliver)
            got_ack = bool(acks) and any(r.frame is acks[0] for r in node0.rx.received) and not result.nack
            correction = 0
            if got_ack:
                reception = next(r for r in node1.rx.received if r.frame is frame)
                rx_sfd = (node1.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK
                correction = time_correction(net.tmpl.tx_sfd(net.slot_start(asn)), rx_sfd, 1)
            model.outcome(descriptor, ACK_OK if got_ack else OUT_NO_ACK, shared=link.shared, correction=correction)
            outcomes["ACK_OK" if got_ack else "NO_ACK"] += 1
        else:
            assert not acks

        # registers against the model
        for index in (0, 1, 2, NBR_ANY):
            entry = await nbr_status(node0, index)
            expected = (model.neighbors[index].be, model.neighbors[index].window)
            assert (entry["be"], entry["window"]) == expected, \
                f"ASN {asn:#x}: neighbor {index} BE/window {entry['be']}/{entry['window']}, model {expected}"
        for d in range(4):
            word = await node0.read(f"DESC{d}_STATUS")
            assert word == model.descriptors[d].status_word(), \
                f"ASN {asn:#x}: DESC{d}_STATUS {word:#x}, model {model.descriptors[d].status_word():#x}"

        # receiver host: read and release every delivered frame
        full = await node1.read("RX_FULL")
        assert full == rx_side.buffers.full_word, f"ASN {asn:#x}: RX_FULL {full:#x}, model " \
                                                  f"{rx_side.buffers.full_word:#x}"
        for buffer in range(7):
            if full >> buffer & 1:
                meta, data = await node1.read_rx(buffer)
                held.setdefault("order", []).append(data)
        if full:
            await node1.write_raw(REGISTERS["RX_FULL"].offset, full)
            rx_side.buffers.release(full)

        # sender host: free finished descriptors and queue new frames
        for d in range(4):
            if model.descriptors[d].state == DONE:
                await node0.write(f"DESC{d}_STATUS", 1 << 31)
                model.free(d)
                if state["queued"] < total:
                    await queue_random(d)
        if state["queued"] >= total and all(desc.state == FREE for desc in model.descriptors):
            break
    dut._log.info("stopped at ASN %#x: %s", asn, outcomes)
    assert all(desc.state == FREE for desc in model.descriptors), "frames left after the last slot"
    assert sorted(held.get("order", [])) == sorted(delivered), "delivered frames differ from the model"
    # one DSN record per sender: a retry is delivered again only after another frame of that sender
    for first, frame in enumerate(delivered):
        again = [index for index in range(first + 1, len(delivered)) if delivered[index] == frame]
        if again:
            assert any(delivered[index] != frame for index in range(first + 1, again[0])), \
                "a retry was delivered twice with no other frame in between"
    assert outcomes["ACK_OK"] and outcomes["NO_ACK"]
    net.env.check_clean()
