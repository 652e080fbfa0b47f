"""Corner cases of cty_tsu."""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402
from cocotb.triggers import Timer  # noqa: E402
from fractions import Fraction  # noqa: E402

from dv.model.crc import fcs_ok  # noqa: E402
from dv.model.flood import APPLY_LATENCY, NT_FRAC_BITS, START_UP_STEPS, compare_fires  # noqa: E402
from dv.model.frames import PAYLOAD_BYTES, SyncFields, Template, air_bytes, build_sync_psdu, with_fcs  # noqa: E402
from dv.model.regmap import FIELDS, REGISTERS, ROLE_FOLLOWER, ROLE_ROOT, ROLE_UNSYNCED, irq_mask, place  # noqa: E402
from dv.model.stampq import StampQueue  # noqa: E402
from dv.model.timing import (  # noqa: E402
    AIR_MASK,
    LOCAL_MASK,
    inserted_correction,
    inserted_time,
    rx_stamp,
    tx_capture_local,
    tx_stamp,
    tx_time,
)
from dv.tb.env import AttemptPlan, TsuEnv  # noqa: E402
from test_collision_cases import (  # noqa: E402
    ALL_IRQ,
    RX_LATENCY,
    Probe,
    Sender,
    arm_channel,
    clear_irq,
    configure_follower,
    data_frame,
    flush_and_relock,
    nt_after_step,
    plain_timebase,
    read_status,
    ticks16,
)
from test_radio_cases import HOP_COMP, NODE_ID, check_sync_tx, drain_queue  # noqa: E402

TIMEOUT = {"timeout_time": 200, "timeout_unit": "ms"}
VIRTUAL_ROOT = 0x0005
VIRTUAL_SENDER = 0x0105
TX_LATENCY = 200
ROOT_TIMEOUT = 1500
SYNC_PERIOD = 4000
ROOT_BACKOFF = (8, 2, 3)
QUIET_PERIODS = 5
PHASE_ALARM = 80
TICKS_PER_SECOND = 80_000_000
IDLE_PERIOD = 2344 * 256
IDLE_MINIMUM = (1 << 18) + 10_000
IDLE_TX_LATENCY = 30 * 64 + 17
SLEW_SETTINGS = ((12, 0xFFFF), (4, 0x0100))
SLEW_ERRORS = (("+2^24", 1 << 24), ("-2^24", -(1 << 24)), ("+2^30", 1 << 30))
# TX latency, SYNC_PERIOD - 2^18 in whole 256-tick units, and tx_start delays (None for
# random ones). The last setting offers the second frame 31 cycles before the first
# frame's capture plus 2^18 and holds its tx_start until 45 cycles after the offer.
SPAN_SETTINGS = ((30 * 64 + 17, -256, None), (5 * 64 + 3, 0, None), (30 * 64 + 17, 256, None),
                 (30 * 64 + 17, 0, (1, 45, 1)))
SPAN_FRAMES = 3
SPAN_MAX_START_DELAY = 50
OFFER_PERIOD = 5000
STEP_PERIOD = 1000
EVENT_NAMES = ("SYNC_ACCEPT", "SYNC_DROP", "FIT_DROP", "FCS_ERROR", "TX_DONE", "CCA_ABORT", "RADIO_ERROR")


# Setup
async def start_node(dut, seed, ppm, watchdog_cycles):
    env = TsuEnv(dut, nodes=1, ppm=[ppm], seed=seed, watchdog_cycles=watchdog_cycles)
    await env.start()
    dut._log.info("seed %d, clock at %+.1f ppm", seed, ppm)
    return env, env.nodes[0]


async def access_at(node, edge, name, write=False, data=0):
    """One APB access whose access phase ends at `edge`; returns the read data."""
    await node.wait_edge(edge - 2)
    if write:
        node.model.write(name, data)
    value, error = await node.apb_direct(REGISTERS[name].offset, write=write, data=data)
    assert not error, f"PSLVERR on {name}"
    return value


async def read_counters(node):
    """Host counts of the event bits since the last clear_counts."""
    return dict(await node.event_counts())


async def clear_counts(node):
    """Count every pending event, then restart the host counts from zero."""
    await node.event_counts()
    node.events.reset()


class TxWatch:
    """Records every edge whose cycle had tsu_radio_tx_valid high."""

    def __init__(self, node):
        self.edges = []
        node.on_edge.append(self._sample)

    def _sample(self, node, edge):
        if node.radio.previous is not None and node.radio.previous[0]:
            self.edges.append(edge)

    def since(self, edge):
        return [value for value in self.edges if value >= edge]


# Template length limits
FULL_HEADER = bytes([0x41, 0x88, 0x00, 0xFE, 0xCA, 0xFF, 0xFF, 0x01, 0x00, 0x3A,
                     0x17, 0x2B, 0x4C, 0x6D, 0x8E, 0x5C])
SOURCE_OFFSET = 7


def template_of(length):
    """Template of a given TMPL_LEN that compares every header byte but the MAC sequence and source."""
    stored = min(length, len(FULL_HEADER))
    src_offset = SOURCE_OFFSET if length >= SOURCE_OFFSET + 2 else 0
    mask = (1 << stored) - 1
    mask &= ~(1 << 2)
    if src_offset:
        mask &= ~(0b11 << src_offset)
    return Template(header=FULL_HEADER[:stored], mask=mask, length=length, src_offset=src_offset)


def matching_psdu(template, seq, hop, time):
    """PSDU that passes the template, whatever TMPL_LEN says, with the PHR length TMPL_LEN + 19."""
    header = bytearray(template.padded()[: template.length].ljust(template.length, b"\x77"))
    if template.length > 2:
        header[2] = seq & 0xFF
    offset = template.src_offset
    if template.length >= offset + 2 and not (template.mask >> offset) & 0b11:
        header[offset: offset + 2] = VIRTUAL_SENDER.to_bytes(2, "little")
    fields = SyncFields(root=VIRTUAL_ROOT, seq=seq, hop=hop, time=time, corr=0)
    return with_fcs(bytes(header) + fields.payload())


def check_root_frame(node, frame, snap, template, tx_latency, hop_comp):
    """Check a root sync sent with any valid template; returns its sequence."""
    data = frame.data
    psdu = data[1:]
    assert data[0] == template.sync_length(), f"PHR {data[0]}, expected {template.sync_length()}"
    assert fcs_ok(psdu), "bad FCS on a sent frame"
    fields = SyncFields.from_payload(psdu[template.length: template.length + PAYLOAD_BYTES])
    start_local = node.local_at(frame.attempt.start_edge, snap)
    capture_local = tx_capture_local(start_local, tx_latency)
    nt_capture = (snap.nt + ((capture_local - snap.local) << 16)) & AIR_MASK
    expected = SyncFields(root=node.model.values["NODE_ID"], seq=fields.seq, hop=0,
                          time=inserted_time(tx_time(nt_capture, tx_latency), hop_comp),
                          corr=inserted_correction(0, hop_comp))
    wanted = build_sync_psdu(template, expected)
    assert psdu == wanted, f"sent {psdu.hex()}\nexpected {wanted.hex()}"
    return fields.seq


async def rx_with_template(node, template, rng):
    """Send one matching sync frame; returns True when the node took it as a sync frame."""
    await node.disable()
    await node.configure(template=template, root_timeout=50_000_000, sync_period=50_000_000)
    await node.relock()
    await node.enable()
    snap = await node.snapshot()
    await clear_irq(node)
    before = await read_counters(node)

    # Send the frame with a time field 5000 ticks ahead
    sfd = node.last_edge() + 10
    phase = rng.randrange(64)
    x = rx_stamp(node.local_at(sfd, snap), phase, RX_LATENCY)
    offset = ticks16(5000 + 100 * template.length)
    psdu = matching_psdu(template, seq=0x0101, hop=1, time=(x * 1024 + offset) & AIR_MASK)
    last = node.rx.send_frame(sfd, air_bytes(psdu), phase)
    await node.wait_edge(last + 8)

    # Check the stamp, which is kept either way
    entries = await drain_queue(node)
    assert [(entry[0], entry[2]) for entry in entries] == [(0, x)], (
        f"TMPL_LEN {template.length}: queue {entries}, expected one RX stamp {x:#x}")
    after = await read_counters(node)
    status = await read_status(node)
    accepted = after["SYNC_ACCEPT"] - before["SYNC_ACCEPT"]

    # Wait past the apply instant of a fit
    await node.wait_edge(last + APPLY_LATENCY + 20)
    irq = await node.read("IRQ_STATUS")
    current = await node.snapshot()
    unchanged = current.nt == (snap.nt + ((current.local - snap.local) << 16)) & AIR_MASK
    stepped = current.nt == nt_after_step(current.local, offset)
    node.log.info("TMPL_LEN %d RX: SYNC_ACCEPT +%d, role %d, root %#x, IRQ_STATUS %#x, stepped %s",
                 template.length, accepted, status["ROLE"], status["ROOT_ID"], irq, stepped)
    assert after["SYNC_DROP"] == before["SYNC_DROP"] and after["FCS_ERROR"] == before["FCS_ERROR"], (
        f"TMPL_LEN {template.length}: counters {before} -> {after}")
    if template.valid():
        assert accepted == 1, f"TMPL_LEN {template.length}: sync frame not accepted"
        assert status["ROLE"] == ROLE_FOLLOWER and status["ROOT_ID"] == VIRTUAL_ROOT, f"STATUS {status}"
        wanted = irq_mask("SYNC_ACCEPT", "ROOT_CHANGE", "TIME_STEP", "STAMP_READY")
        assert irq & wanted == wanted, f"TMPL_LEN {template.length}: IRQ_STATUS {irq:#x}"
        assert stepped, f"TMPL_LEN {template.length}: the one-point fit did not step"
    else:
        assert accepted == 0, f"TMPL_LEN {template.length}: frame accepted as a sync frame"
        assert status["ROLE"] == ROLE_UNSYNCED, f"TMPL_LEN {template.length}: STATUS {status}"
        assert irq & irq_mask("SYNC_ACCEPT", "ROOT_CHANGE", "TIME_STEP") == 0, (
            f"TMPL_LEN {template.length}: IRQ_STATUS {irq:#x}")
        assert irq & irq_mask("STAMP_READY"), "no STAMP_READY for the frame"
        assert unchanged, f"TMPL_LEN {template.length}: network time moved"
    return accepted == 1


async def tx_with_template(node, template, watch):
    """Make the node root; returns the sync frames it sent over QUIET_PERIODS sync periods."""
    await node.disable()
    await node.configure(root_timeout=ROOT_TIMEOUT, sync_period=SYNC_PERIOD, backoff=ROOT_BACKOFF)
    snap = await node.snapshot()
    assert await node.read("RATE") == 0, "rate not zero before the root run"
    sent = len(node.radio.frames)
    await clear_irq(node)
    await clear_counts(node)
    start = node.last_edge()
    await node.enable(root_eligible=True)

    # Wait for the election, then for several sync periods
    await node.cycles(ROOT_TIMEOUT + 200)
    status = await read_status(node)
    assert status["ROLE"] == ROLE_ROOT and status["LOCKED"], f"TMPL_LEN {template.length}: STATUS {status}"
    await node.cycles(QUIET_PERIODS * SYNC_PERIOD)
    frames = node.radio.frames[sent:]
    valid_edges = watch.since(start)
    counters = await read_counters(node)
    irq = await node.read("IRQ_STATUS")
    entries = await drain_queue(node)
    node.log.info("TMPL_LEN %d TX: %d frames, tx_valid high in %d cycles, TX_DONE %d, RADIO_ERROR %d",
                  template.length, len(frames), len(valid_edges), counters["TX_DONE"],
                  counters["RADIO_ERROR"])
    assert counters["RADIO_ERROR"] == 0 and counters["CCA_ABORT"] == 0, f"counters {counters}"
    assert not irq & irq_mask("TX_FAIL"), f"TMPL_LEN {template.length}: TX_FAIL raised"
    if template.valid():
        assert len(frames) >= QUIET_PERIODS, f"TMPL_LEN {template.length}: {len(frames)} frames sent"
        sequences = [check_root_frame(node, frame, snap, template, TX_LATENCY, HOP_COMP) for frame in frames]
        assert all((b - a) & 0xFFFF == 1 for a, b in zip(sequences, sequences[1:])), f"sequences {sequences}"
        assert counters["TX_DONE"] == len(frames)
        assert [entry[0] for entry in entries] == [1] * len(entries) and len(entries) == min(len(frames), 4)
    else:
        assert not valid_edges, f"TMPL_LEN {template.length}: tx_valid high at edges {valid_edges[:8]}"
        assert not frames and counters["TX_DONE"] == 0, f"TMPL_LEN {template.length}: frame sent"
        assert not entries, f"TMPL_LEN {template.length}: stamps {entries}"
    return len(frames)


@cocotb.test(**TIMEOUT)
async def test_template_length_limits(dut):
    """TMPL_LEN 0, 2 and 17 send and accept no sync frame, 3 and 16 do."""
    env, node = await start_node(dut, 301, 23.0, watchdog_cycles=1_000_000)
    node.count_events()
    rng = random.Random(301)
    watch = TxWatch(node)
    await node.configure(node_id=NODE_ID, tx_latency=TX_LATENCY, rx_latency=RX_LATENCY, hop_comp=HOP_COMP,
                         hop_limit=8)
    for length in (0, 2, 17, 3, 16):
        template = template_of(length)
        accepted = await rx_with_template(node, template, rng)
        sent = await tx_with_template(node, template, watch)
        dut._log.info("TMPL_LEN %d: accepted %s, %d frames sent", length, accepted, sent)


# Phase error saturation
class LockedFollower:
    """A follower locked on a virtual root, stepped onto an exact line at rate zero."""

    def __init__(self, node, sender):
        self.node = node
        self.sender = sender
        self.base = 0

    async def lock(self, base):
        node = self.node
        await flush_and_relock(node)
        for _ in range(2):
            point = self.sender.send(base)
            await node.wait_edge(point.apply + 10)
        status = await read_status(node)
        assert status["LOCKED"] and status["IN_SYNC"], f"not locked: {status}"
        assert await node.read("RATE") == 0, "two points on one offset gave a rate"
        snap = await node.snapshot()
        assert snap.nt == nt_after_step(snap.local, base), f"NT {snap.nt:#x} not on the stepped line"
        self.base = base

    async def fit(self, offset, line, label):
        """Flush the table, send one point at `offset` and check that the apply does not step."""
        node = self.node
        await node.disable()
        await node.enable()
        assert (await read_status(node))["LOCKED"], "lock lost by the enable toggle"
        await clear_irq(node)
        point = self.sender.send(offset)
        before = await access_at(node, point.apply, "NT_LO")
        after = await access_at(node, point.apply + 3, "NT_LO")
        expected_before = nt_after_step(self.sender.local(point.apply), line) & 0xFFFFFFFF
        expected_after = nt_after_step(self.sender.local(point.apply + 3), line) & 0xFFFFFFFF
        assert (before, after) == (expected_before, expected_after), (
            f"{label}: NT_LO {before:#010x} {after:#010x} at A and A + 3, "
            f"expected {expected_before:#010x} {expected_after:#010x}")
        await node.wait_edge(point.apply + 20)
        return point

    async def check(self, label, error, expected):
        node = self.node
        value = await node.read("PHASE_ERR")
        irq = await node.read("IRQ_STATUS")
        status = await read_status(node)
        alarm = abs(error) > PHASE_ALARM * 64
        node.log.info("%s: e %d/64 tick, PHASE_ERR %#010x, IRQ_STATUS %#x, %s", label, error, value, irq, status)
        assert value == expected, f"{label}: PHASE_ERR {value:#010x}, expected {expected:#010x}"
        assert not irq & irq_mask("TIME_STEP"), f"{label}: a locked fit stepped"
        assert bool(irq & irq_mask("PHASE_ALARM")) == alarm, f"{label}: PHASE_ALARM {irq:#x}"
        assert status["LOCKED"] and status["IN_SYNC"] == (not alarm), f"{label}: STATUS {status}"


@cocotb.test(**TIMEOUT)
async def test_phase_error_saturation(dut):
    """PHASE_ERR reads e exactly in range and saturates beyond 32 bits, without a step."""
    env, node = await start_node(dut, 302, -61.0, watchdog_cycles=1_000_000)
    await configure_follower(node, irq_enable=ALL_IRQ, PHASE_ALARM=PHASE_ALARM)
    snap = await node.snapshot()
    follower = LockedFollower(node, Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER))

    # Run exact errors in range and at both saturation limits
    cases = [
        ("in range, positive", 700),
        ("in range, negative", -4321),
        ("above the alarm", 100 * 64 + 5),
        ("largest positive", (1 << 31) - 2),
        ("first saturated positive", 1 << 31),
        ("smallest negative", -(1 << 31) + 1),
        ("first saturated negative", -(1 << 31) - 1),
    ]
    for index, (label, error) in enumerate(cases):
        base = ticks16(2000 + 1111 * index) + 0x2A5
        await follower.lock(base)
        await follower.fit(base + error * 1024, base, label)
        expected = min(max(error, -(1 << 31)), (1 << 31) - 1) & 0xFFFFFFFF
        await follower.check(label, error, expected)

    # Move the root three seconds ahead of the locked follower
    far = 3 * TICKS_PER_SECOND * 64
    base = ticks16(-98_765) + 0x400
    await follower.lock(base)
    await follower.fit(base + far * 1024, base, "root ahead")
    await follower.check("root ahead", far, 0x7FFF_FFFF)

    # Check the clamped slew of the saturated fit
    await node.cycles((1 << 12) + 200)
    slew = 0xFFFF * 16
    snap = await node.snapshot()
    line = (snap.nt - (snap.local << 16)) & AIR_MASK
    shift = ((line - base + (1 << 63)) & AIR_MASK) - (1 << 63)
    dut._log.info("line moved %+d/65536 tick by the clamped slew, clamp predicts %+d", shift, slew)
    assert line == (base + slew) & AIR_MASK, f"line {line:#x} after the slew, expected {base + slew:#x}"

    # Move the root three seconds behind, without a relock
    await follower.fit(line - far * 1024, line, "root behind")
    await follower.check("root behind", -far, 0x8000_0000)
    await node.cycles((1 << 12) + 200)
    snap = await node.snapshot()
    final = (snap.nt - (snap.local << 16)) & AIR_MASK
    assert final == base & AIR_MASK, f"line {final:#x} after the second slew, expected {base:#x}"
    dut._log.info("both saturated fits slewed by the clamp and never stepped")


# Long idle after a transmission
class RxTraffic:
    """Good non-sync frames with their expected stamps and tags."""

    def __init__(self, node, snap, rng):
        self.node = node
        self.snap = snap
        self.rng = rng
        self.expected = []
        self.tag = None
        self.sent = 0
        self.last_edge = None

    async def frame(self, gap):
        node = self.node
        sfd = node.last_edge() + gap
        phase = self.rng.randrange(64)
        length = self.rng.choice([length for length in range(8, 40) if length != 29])
        last = node.rx.send_frame(sfd, air_bytes(data_frame(length, self.rng.randrange(256))), phase)
        stamp = rx_stamp(node.local_at(sfd, self.snap), phase, RX_LATENCY)
        self.expected.append(("rx", sfd, stamp))
        self.sent += 1
        self.last_edge = last
        await node.wait_edge(last + 6)

    async def drain(self, label):
        entries = await drain_queue(self.node)
        assert len(entries) == len(self.expected), (
            f"{label}: {len(entries)} stamps, expected {len(self.expected)}: {entries}")
        for entry, (kind, edge, stamp) in zip(entries, self.expected):
            is_tx, tag, value = entry
            if kind == "tx":
                assert (is_tx, tag, value) == (1, 0, stamp), (
                    f"{label}: entry {entry}, expected TX stamp {stamp:#x} started at edge {edge}")
                continue
            assert not is_tx and value == stamp, (
                f"{label}: entry {entry}, expected RX stamp {stamp:#x} of the SFD at edge {edge}")
            if self.tag is not None:
                assert tag == (self.tag + 1) % 16, f"{label}: tag {tag} after {self.tag}"
            self.tag = tag
        self.expected.clear()
        return len(entries)


@cocotb.test(**TIMEOUT)
async def test_long_idle_after_transmission(dut):
    """A root stays idle for over 2^18 cycles of RX traffic after one sync, then sends the next."""
    env, node = await start_node(dut, 303, 45.0, watchdog_cycles=1_500_000)
    node.count_events()
    rng = random.Random(303)
    await node.configure(node_id=NODE_ID, template=Template.default(), tx_latency=IDLE_TX_LATENCY,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP, sync_period=IDLE_PERIOD,
                         root_timeout=ROOT_TIMEOUT, backoff=ROOT_BACKOFF)
    snap = await plain_timebase(node)
    traffic = RxTraffic(node, snap, rng)
    await node.enable(root_eligible=True)

    # Send the first sync
    first = await env.air.wait_frame(tx=0, timeout_cycles=20_000)
    fields, stamp = check_sync_tx(node, first, snap, tx_latency=IDLE_TX_LATENCY, hop_comp=HOP_COMP)
    traffic.expected.append(("tx", first.attempt.start_edge, stamp))
    dut._log.info("first sync seq %d sent from edge %d, time %#x", fields.seq, first.attempt.first_edge,
                  fields.time)

    # Receive frames through the idle time, draining the queue after every third
    next_request = first.attempt.first_edge + IDLE_PERIOD
    quiet_from = next_request - 6000
    stamps = 0
    drains = 0
    while node.last_edge() + 6000 < quiet_from:
        await traffic.frame(rng.randrange(2000, 5000))
        if len(traffic.expected) >= 3:
            stamps += await traffic.drain(f"idle, frame {traffic.sent}")
            drains += 1
            if drains % 10 == 0:
                dut._log.info("idle: %d RX frames, %d cycles after the first sync", traffic.sent,
                              node.last_edge() - first.end_edge)
    stamps += await traffic.drain("end of idle")
    idle = traffic.last_edge - first.end_edge
    assert idle > IDLE_MINIMUM, f"idle for {idle} cycles only"
    assert len(node.radio.attempts) == 1, f"{len(node.radio.attempts)} attempts during the idle time"
    counters = await read_counters(node)
    assert counters["RADIO_ERROR"] == 0 and counters["FCS_ERROR"] == 0, f"counters {counters}"
    dut._log.info("idle for %d cycles with %d RX frames, %d stamps read", idle, traffic.sent, stamps)

    # Send the second sync and receive frames after it
    second = await env.air.wait_frame(tx=0, timeout_cycles=20_000)
    spacing = second.attempt.first_edge - first.attempt.first_edge
    fields, stamp = check_sync_tx(node, second, snap, seq=fields.seq + 1, tx_latency=IDLE_TX_LATENCY,
                                  hop_comp=HOP_COMP)
    dut._log.info("second sync seq %d offered %d cycles after the first, time %#x", fields.seq, spacing,
                  fields.time)
    assert abs(spacing - IDLE_PERIOD) <= 4, f"syncs offered {spacing} cycles apart"
    traffic.expected.append(("tx", second.attempt.start_edge, stamp))
    for _ in range(3):
        await traffic.frame(rng.randrange(200, 2000))
    await traffic.drain("after the second sync")

    # Check the final state
    await node.cycles(50)
    assert not await drain_queue(node), "extra stamp"
    counters = await read_counters(node)
    irq = await node.read("IRQ_STATUS")
    dut._log.info("counters %s, IRQ_STATUS %#x", counters, irq)
    assert counters["RADIO_ERROR"] == 0, "RADIO_ERROR counted"
    assert counters["TX_DONE"] == 2 and counters["CCA_ABORT"] == 0, f"counters {counters}"
    assert counters["SYNC_ACCEPT"] == 0 and counters["FCS_ERROR"] == 0, f"counters {counters}"
    assert not irq & irq_mask("STAMP_OVERFLOW", "TX_FAIL"), f"IRQ_STATUS {irq:#x}"
    assert len(node.radio.attempts) == 2, f"{len(node.radio.attempts)} TX attempts"


# Clamped slew
def clamped_shift(shift, limit):
    """Line shift in 48.16 of one slew held at the clamp for its whole window."""
    total = limit << shift
    assert total % 256 == 0, f"SLEW_MAX {limit:#x} << {shift} is not a whole 2^-16 tick"
    return total >> 8


async def slew_fit(follower, line, error, shift, limit, label):
    """Apply a locked fit with phase error `error` ticks and check the clamped slew; returns the new line."""
    node = follower.node
    await node.disable()
    await node.enable()
    await clear_irq(node)
    shift16 = clamped_shift(shift, limit) * (1 if error > 0 else -1)

    # Send a point whose target is exactly e ahead of the predicted network time
    point = follower.sender.send(line + ticks16(error))
    apply_local = follower.sender.local(point.apply)
    node.log.info("%s: A local %#x, predicted NT %#x, target %#x", label, apply_local,
                  nt_after_step(apply_local, line), nt_after_step(apply_local, line + ticks16(error)))

    # Sample NT_LO at the apply, at the slew start and at the slew end
    start = point.apply + 2 + shift
    end = start + (1 << shift)
    samples = [(point.apply, line), (start, line), (end, line + shift16)]
    for edge, offset in samples:
        value = await access_at(node, edge, "NT_LO")
        expected = nt_after_step(follower.sender.local(edge), offset) & 0xFFFFFFFF
        assert value == expected, (
            f"{label}: NT_LO {value:#010x} at A + {edge - point.apply}, expected {expected:#010x}")

    # Check that the slew stopped at the end of its window
    await node.cycles(40)
    snap = await node.snapshot()
    assert snap.nt == nt_after_step(snap.local, line + shift16), (
        f"{label}: NT {snap.nt:#x} at local {snap.local:#x} off the slewed line {(line + shift16) & AIR_MASK:#x}")
    node.log.info("%s: line moved %+d/65536 tick in %d ticks from A + %d", label, shift16, 1 << shift,
                  2 + shift)

    expected = min(max(error * 64, -(1 << 31)), (1 << 31) - 1) & 0xFFFFFFFF
    await follower.check(label, error * 64, expected)
    return (line + shift16) & AIR_MASK


@cocotb.test(**TIMEOUT)
async def test_slew_clamp_exact_powers(dut):
    """Locked fits with e = +2^24, -2^24 and +2^30 ticks slew by exactly the clamp and never step."""
    env, node = await start_node(dut, 304, 37.0, watchdog_cycles=600_000)
    await configure_follower(node, irq_enable=ALL_IRQ, PHASE_ALARM=PHASE_ALARM)
    snap = await node.snapshot()
    follower = LockedFollower(node, Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER))

    for index, (shift, limit) in enumerate(SLEW_SETTINGS):
        dut._log.info("SLEW_SHIFT %d, SLEW_MAX %#06x: clamp moves the line by %d/65536 tick",
                      shift, limit, clamped_shift(shift, limit))
        await node.write("SLEW", place("SLEW_SHIFT", shift) | place("SLEW_MAX", limit))
        line = ticks16(3000 + 777 * index) + 0x1C3
        await follower.lock(line)
        for label, error in SLEW_ERRORS:
            line = await slew_fit(follower, line, error, shift, limit, f"SLEW_SHIFT {shift}, e {label}")


# Sync period near the local counter span
async def span_run(env, node, rng, tx_latency, period, planned=None):
    """Run a root for SPAN_FRAMES syncs with random tx_start delays and check every frame and stamp."""
    await node.disable()
    await node.configure(tx_latency=tx_latency, sync_period=period)
    await clear_counts(node)
    snap = await node.snapshot()
    node.radio.plans.clear()

    # Plan random tx_start delays, the first two putting their tx_starts 2^18 cycles apart where they can.
    # The radio model gives tx_start one cycle after the first offered byte at the earliest, so a
    # planned delay of 0 acts as 1.
    delays = [rng.randrange(SPAN_MAX_START_DELAY + 1) for _ in range(SPAN_FRAMES)]
    delta = period - (1 << 18)
    choices = [delay for delay in range(1, SPAN_MAX_START_DELAY + 1)
               if 1 <= delay + delta <= SPAN_MAX_START_DELAY]
    if choices:
        delays[1] = rng.choice(choices)
        delays[0] = delays[1] + delta
    if planned is not None:
        delays = list(planned)
    for delay in delays:
        node.radio.plan(AttemptPlan(start_delay=delay))
    await node.enable(root_eligible=True)

    # Check each frame, its stamp and its spacing from the previous offer
    sequences = []
    previous_offer = None
    previous_start = None
    for index in range(SPAN_FRAMES):
        if previous_offer is not None:
            await Timer(node.tick_fs * (previous_offer + period - 200 - node.last_edge()), unit="fs")
        frame = await env.air.wait_frame(tx=0, timeout_cycles=period + 20_000)
        attempt = frame.attempt
        label = f"TX_LATENCY {tx_latency}, SYNC_PERIOD {period}, frame {index}"
        sequences.append(check_root_frame(node, frame, snap, Template.default(), tx_latency, HOP_COMP))
        await node.cycles(6)
        stamp = tx_stamp(node.local_at(attempt.start_edge, snap), tx_latency)
        entries = await drain_queue(node)
        assert entries == [(1, 0, stamp)], f"{label}: queue {entries}, expected TX stamp {stamp:#x}"
        gap = "first" if previous_start is None else f"2^18 {attempt.start_edge - previous_start - (1 << 18):+d}"
        node.log.info("%s: seq %d offered at edge %d, tx_start after %d cycles (planned %d, %s), "
                      "frame took %d cycles", label, sequences[-1], attempt.first_edge,
                      attempt.start_edge - attempt.first_edge, delays[index], gap,
                      attempt.end_edge - attempt.first_edge)
        if previous_offer is not None:
            spacing = attempt.first_edge - previous_offer
            assert spacing == period, f"{label}: offered {spacing} cycles after the previous sync"
        previous_offer = attempt.first_edge
        previous_start = attempt.start_edge

    # Check the sequences and counters of the run
    assert all((b - a) & 0xFFFF == 1 for a, b in zip(sequences, sequences[1:])), f"sequences {sequences}"
    counters = await read_counters(node)
    assert counters["RADIO_ERROR"] == 0, f"TX_LATENCY {tx_latency}, SYNC_PERIOD {period}: counters {counters}"
    assert counters["TX_DONE"] == SPAN_FRAMES and counters["CCA_ABORT"] == 0, (
        f"TX_LATENCY {tx_latency}, SYNC_PERIOD {period}: counters {counters}")


@cocotb.test(**TIMEOUT)
async def test_transmit_near_counter_span(dut):
    """A root with SYNC_PERIOD near 2^18 inserts exact times and stamps whatever the tx_start delay."""
    settings = [(latency, (1 << 18) + delta, planned) for latency, delta, planned in SPAN_SETTINGS]
    cycles = len(settings) * ((SPAN_FRAMES - 1) * (1 << 18) + 30_000)
    env, node = await start_node(dut, 305, -17.0, watchdog_cycles=cycles)
    node.count_events()
    rng = random.Random(305)
    node.radio.ready_mode = "toggle"
    await node.configure(node_id=NODE_ID, template=Template.default(), hop_comp=HOP_COMP, root_timeout=ROOT_TIMEOUT,
                         backoff=ROOT_BACKOFF)
    await plain_timebase(node)
    for latency, period, planned in settings:
        start = node.last_edge()
        await span_run(env, node, rng, latency, period, planned)
        dut._log.info("TX_LATENCY %d, SYNC_PERIOD 2^18 %+d: %d frames checked in %d cycles", latency,
                      period - (1 << 18), SPAN_FRAMES, node.last_edge() - start)
    assert not node.radio.errors, f"radio handshake errors {node.radio.errors}"


@cocotb.test(**TIMEOUT)
async def test_tx_ready_long_stall(dut):
    """The radio holds tx_ready low for more than 2^18 cycles after the capture; time and stamp stay exact."""
    tx_latency = 30 * 64 + 17
    period = 3 << 18
    env, node = await start_node(dut, 307, 23.0, watchdog_cycles=period + (1 << 18) + 80_000)
    node.count_events()
    await node.configure(node_id=NODE_ID, template=Template.default(), hop_comp=HOP_COMP, root_timeout=ROOT_TIMEOUT,
                         backoff=ROOT_BACKOFF)
    await plain_timebase(node)
    await node.disable()
    await node.configure(tx_latency=tx_latency, sync_period=period)
    await clear_counts(node)
    snap = await node.snapshot()
    node.radio.plans.clear()
    node.radio.plan(AttemptPlan(start_delay=3))
    await node.enable(root_eligible=True)

    # Stall the radio from just after the TX time capture
    while node.radio.attempt is None or node.radio.attempt.start_edge is None:
        await node.cycles(1)
    attempt = node.radio.attempt
    await node.wait_edge(attempt.start_edge + tx_latency // 64 + 4)
    node.radio.ready_mode = "toggle"
    node.radio.ready_probability = 0.0
    dut._log.info("tx_ready held low from edge %d for %d cycles", node.last_edge(), (1 << 18) + 5_000)
    await node.cycles((1 << 18) + 5_000)
    node.radio.ready_mode = "always"

    # Check the frame, its stamp and the counters
    frame = await env.air.wait_frame(tx=0, timeout_cycles=20_000)
    check_root_frame(node, frame, snap, Template.default(), tx_latency, HOP_COMP)
    await node.cycles(6)
    stamp = tx_stamp(node.local_at(attempt.start_edge, snap), tx_latency)
    entries = await drain_queue(node)
    assert entries == [(1, 0, stamp)], f"queue {entries}, expected TX stamp {stamp:#x}"
    counters = await read_counters(node)
    assert counters["RADIO_ERROR"] == 0 and counters["TX_DONE"] == 1, f"counters {counters}"


# Event reads that hold for a counter map and for a status-bit map
async def events(node, *names):
    """Count of each event, or 1 when only its IRQ_STATUS bit exists and is set."""
    result = {}
    status = None
    for name in names:
        if name in FIELDS:
            result[name] = await node.read_field(name)
            continue
        if status is None:
            status = await node.read("IRQ_STATUS")
        result[name] = int(bool(status & irq_mask(name)))
    return result


async def clear_events(node):
    """Clear every interrupt bit and every event counter the map has."""
    await clear_irq(node)
    for register in sorted({FIELDS[name][0] for name in EVENT_NAMES if name in FIELDS}):
        await node.write(register, 0)


# Enable cleared while a frame waits for its first byte
async def start_root(node, tx_latency, sync_period):
    await node.disable()
    node.radio.ready_mode = "always"
    await node.configure(node_id=NODE_ID, template=Template.default(), tx_latency=tx_latency,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP, sync_period=sync_period,
                         root_timeout=ROOT_TIMEOUT, backoff=ROOT_BACKOFF)
    await clear_events(node)
    await node.enable(root_eligible=True)


async def wait_offer(node, count, limit):
    """Wait for the attempt after `count` attempts; returns it."""
    deadline = node.last_edge() + limit
    while len(node.radio.attempts) <= count:
        assert node.last_edge() < deadline, f"no TX frame offered within {limit} cycles"
        await node.cycles(1)
    return node.radio.attempts[count]


async def wait_end(node, attempt, limit=20_000):
    deadline = node.last_edge() + limit
    while not (attempt.completed or attempt.aborted):
        assert node.last_edge() < deadline, f"attempt offered at edge {attempt.first_edge} never ended"
        await node.cycles(1)


async def check_quiet_after_disable(node, count, label, cycles):
    """Nothing is offered while disabled and no radio error was counted."""
    await node.cycles(cycles)
    assert len(node.radio.attempts) == count, (
        f"{label}: {len(node.radio.attempts) - count} frames offered while disabled")
    seen = await events(node, "RADIO_ERROR", "TX_FAIL")
    assert not any(seen.values()), f"{label}: events {seen}"
    assert not await drain_queue(node), f"{label}: stamp left in the queue after disable"
    assert not node.radio.errors, f"{label}: radio handshake errors {node.radio.errors}"


@cocotb.test(**TIMEOUT)
async def test_enable_cleared_before_first_byte(dut):
    """Enable cleared while a frame is offered and no byte was taken: the frame completes or aborts."""
    env, node = await start_node(dut, 308, -83.0, watchdog_cycles=1_500_000)
    latency = 30 * 64 + 5
    period = OFFER_PERIOD

    # Hold tx_ready low across the offer, clear enable, then let the frame go
    for label, start_delay, abort in (("tx_start after the disable", 40, False),
                                      ("tx_start before the disable", 1, False),
                                      ("cca_abort after the disable", None, True)):
        await start_root(node, latency, period)
        snap = await node.snapshot()
        node.radio.ready_mode = "toggle"
        node.radio.ready_probability = 0.0
        count = len(node.radio.attempts)
        if abort:
            node.radio.plan(AttemptPlan(start=False))
        else:
            node.radio.plan(AttemptPlan(start_delay=start_delay))
        attempt = await wait_offer(node, count, ROOT_TIMEOUT + 4 * period)
        await node.disable()
        disabled = node.last_edge()
        assert not attempt.taken, f"{label}: a byte was taken before the disable"
        node.log.info("%s: offered at edge %d, enable cleared at edge %d, tx_start at %s", label,
                      attempt.first_edge, disabled, attempt.start_edge)
        if abort:
            node.radio.pulse(node.last_edge() + 4, cca_abort=True)
            await wait_end(node, attempt)
            assert attempt.aborted and not attempt.taken, f"{label}: attempt {attempt}"
            assert (await events(node, "CCA_ABORT"))["CCA_ABORT"] == 1, f"{label}: CCA_ABORT not raised"
        else:
            if start_delay > 1:
                while attempt.start_edge is None:
                    await node.cycles(1)
                assert attempt.start_edge > disabled, f"{label}: tx_start at {attempt.start_edge}"
            else:
                assert attempt.start_edge is not None and attempt.start_edge < disabled, (
                    f"{label}: tx_start at {attempt.start_edge}, disable at {disabled}")
            await node.cycles(3 * latency // 64)
            assert not attempt.taken and not attempt.aborted, f"{label}: attempt {attempt}"
            node.radio.ready_mode = "always"
            await wait_end(node, attempt)
            assert attempt.completed, f"{label}: frame did not complete"
            check_sync_tx(node, attempt.frame, snap, tx_latency=latency)
        node.radio.ready_mode = "always"
        await check_quiet_after_disable(node, count + 1, label, ROOT_TIMEOUT + 3 * period)
        dut._log.info("%s: frame %s, nothing followed", label, "aborted" if abort else "completed")

    # Clear enable with its access phase ending around the first valid cycle of a predicted offer
    for relative in (-1, 0, 1):
        label = f"disable at offer {relative:+d}"
        await start_root(node, latency, period)
        snap = await node.snapshot()
        count = len(node.radio.attempts)
        first = await wait_offer(node, count, ROOT_TIMEOUT + 4 * period)
        second = await wait_offer(node, count + 1, 2 * period + 20_000)
        spacing = second.first_edge - first.first_edge
        predicted = second.first_edge + spacing
        await wait_end(node, second)
        node.radio.ready_mode = "toggle"
        node.radio.ready_probability = 0.0
        node.radio.plan(AttemptPlan(start_delay=20))
        await access_at(node, predicted + relative, "CTRL", write=True,
                        data=node.model.values["CTRL"] & ~1)
        await node.cycles(10)
        offered = len(node.radio.attempts) > count + 2
        if offered:
            attempt = node.radio.attempts[count + 2]
            assert attempt.first_edge == predicted, (
                f"{label}: offered at edge {attempt.first_edge}, predicted {predicted} from spacing {spacing}")
            assert not attempt.taken, f"{label}: byte taken while tx_ready was low"
            node.radio.ready_mode = "always"
            await wait_end(node, attempt)
            assert attempt.completed, f"{label}: frame did not complete"
            check_sync_tx(node, attempt.frame, snap, tx_latency=latency)
        else:
            node.radio.plans.clear()
            assert relative < 0, f"{label}: no frame offered although valid was due before the disable"
        node.radio.ready_mode = "always"
        await check_quiet_after_disable(node, len(node.radio.attempts), label, ROOT_TIMEOUT + 3 * period)
        dut._log.info("%s: offers %d apart, frame %s", label, spacing,
                      "completed" if offered else "never offered")


# Back-to-back frames with the shortest template
def burst_plan(rng, kinds):
    """PSDU lengths of the non-sync frames of a burst, two to five bytes."""
    return [rng.randrange(2, 6) if kind == "data" else None for kind in kinds]


def short_data_frame(length, fill):
    return with_fcs(bytes((fill + 17 * index) & 0xFF for index in range(length - 2)))


@cocotb.test(**TIMEOUT)
async def test_back_to_back_shortest_template(dut):
    """Frames back to back with TMPL_LEN 3: queue stamps and fitted points are the corrected stamps."""
    env, node = await start_node(dut, 309, 117.0, watchdog_cycles=1_000_000)
    rng = random.Random(309)
    template = template_of(3)
    await configure_follower(node, enable=False, irq_enable=ALL_IRQ)
    await node.configure(template=template)
    snap = await node.snapshot()
    await node.enable()
    # Wait out the start-up after enable, which ignores syncs
    await node.wait_edge(node.last_edge() + START_UP_STEPS + 1)
    await clear_events(node)
    offset = ticks16(Fraction(-31_337, 8)) + 0x1234
    sequence = 0x7FF0
    bursts = (
        ("sync", "data", "data", "sync", "data", "sync"),
        ("data", "sync", "sync", "data", "data", "data", "sync", "data"),
        ("sync", "sync", "sync"),
    )
    points = 0
    for index, kinds in enumerate(bursts):
        # Send one burst, each SFD in the cycle after the previous frame's last byte
        queue = StampQueue()
        lengths = burst_plan(rng, kinds)
        edge = node.last_edge() + 8
        expected = []
        last_sync = None
        for kind, length in zip(kinds, lengths):
            phase = rng.choice([0, 63, rng.randrange(64)])
            x = rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)
            if kind == "sync":
                sequence = (sequence + 1) & 0xFFFF
                psdu = matching_psdu(template, seq=sequence, hop=7, time=(x * 1024 + offset) & AIR_MASK)
            else:
                psdu = short_data_frame(length, rng.randrange(256))
            assert fcs_ok(psdu) and len(psdu) != template.sync_length() or kind == "sync"
            for entry in queue.entries[:-1]:
                entry.state = "ready"
            queue.cycle(rx_alloc=(0, x))
            expected.append((kind, edge, phase, x))
            last = node.rx.send_frame(edge, air_bytes(psdu), phase)
            if kind == "sync":
                last_sync = last
                points += 1
            edge = last + 1
        for entry in queue.entries:
            entry.state = "ready"
        await node.wait_edge(last + 10)

        # Check the queue against the model
        entries = await drain_queue(node)
        wanted = [entry.stamp for entry in queue.entries]
        node.log.info("burst %d: %s, %d frames in %d cycles, %d stamps kept", index, "/".join(kinds),
                      len(kinds), last - expected[0][1] + 1, len(entries))
        assert [value for is_tx, _, value in entries] == wanted and not any(e[0] for e in entries), (
            f"burst {index}: queue {[hex(e[2]) for e in entries]}, expected {[hex(s) for s in wanted]}")
        tags = [tag for _, tag, _ in entries]
        assert all((b - a) % 16 == 1 for a, b in zip(tags, tags[1:])), f"burst {index}: tags {tags}"
        overflow = bool(await node.read("IRQ_STATUS") & irq_mask("STAMP_OVERFLOW"))
        assert overflow == (queue.overflows > 0), (
            f"burst {index}: STAMP_OVERFLOW {overflow}, model overwrote {queue.overflows} entries")
        seen = await events(node, "FCS_ERROR", "SYNC_DROP", "FIT_DROP")
        assert not any(seen.values()), f"burst {index}: events {seen}"

        # Check the fit of the points against the line they were put on
        await node.wait_edge(last_sync + APPLY_LATENCY + 12)
        current = await node.snapshot()
        status = await read_status(node)
        rate = await node.read("RATE")
        phase_error = await node.read("PHASE_ERR")
        node.log.info("burst %d: STATUS %s, RATE %d, PHASE_ERR %#x", index, status, rate, phase_error)
        assert current.nt == nt_after_step(current.local, offset), (
            f"burst {index}: NT {current.nt:#x} at local {current.local:#x} is off the line of the points")
        assert rate == 0, f"burst {index}: RATE {rate:#x} from points on one offset"
        assert status["LOCKED"] and status["ROLE"] == ROLE_FOLLOWER, f"burst {index}: STATUS {status}"
        assert status["TABLE_POINTS"] == min(points, 8), f"burst {index}: {status['TABLE_POINTS']} points"
        if index > 0:
            assert phase_error == 0, f"burst {index}: PHASE_ERR {phase_error:#x} from points on the line"
        await clear_events(node)


# Relock step while a periodic compare channel runs
def channel_fires(node, snap, lines, compare, period, first_edge, last_edge):
    """Fire edges of a periodic channel; lines maps a start edge to the 48.16 offset from then on."""
    starts = sorted(lines)
    fires = []
    for edge in range(first_edge, last_edge + 1):
        offset = lines[max(start for start in starts if start <= edge)]
        nt40 = nt_after_step(node.local_at(edge, snap), offset) << (NT_FRAC_BITS - 16)
        if compare_fires(nt40, compare):
            fires.append(edge)
            if not period:
                break
            compare = (compare + period) & LOCAL_MASK
    return fires, compare


async def rearm_and_check(node, probe, snap, offset, channel, period, label):
    """Arm a channel in the current network time and check four fires at the model's edges."""
    current = await node.snapshot()
    assert current.nt == nt_after_step(current.local, offset), f"{label}: NT off the stepped line"
    compare = (current.nt >> 16) + 600
    await clear_irq(node)
    await arm_channel(node, channel, compare, period, arm=1 << channel)
    start = node.last_edge()
    fires, _ = channel_fires(node, snap, {0: offset}, compare, period, current.edge, current.edge + 5 * period)
    fires = fires[:4]
    await node.wait_edge(fires[-1] + 3)
    await node.write("CMP_CTRL", 0)
    if channel == 0:
        pulses = [edge - 1 for edge in probe.rises("pulse", since=start)]
        assert pulses[:4] == fires, f"{label}: channel fires at {pulses[:6]}, model {fires}"
    assert await node.read("IRQ_STATUS") & irq_mask(f"CMP{channel}"), f"{label}: CMP{channel} not raised"
    node.log.info("%s: channel %d re-armed at C %#x, fires at %s", label, channel, compare, fires)


@cocotb.test(**TIMEOUT)
async def test_relock_step_with_periodic_compare(dut):
    """A relock step of seconds disarms both running channels, raises TIME_STEP, and never storms."""
    env, node = await start_node(dut, 310, -143.0, watchdog_cycles=1_000_000)
    probe = Probe(node)
    await configure_follower(node, irq_enable=ALL_IRQ, PULSE_WIDTH=2)
    snap = await node.snapshot()
    sender = Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER)
    line = ticks16(Fraction(40_001, 4))
    for _ in range(2):
        point = sender.send(line)
        await node.wait_edge(point.apply + 10)
    status = await read_status(node)
    assert status["LOCKED"], f"not locked: {status}"

    for label, step_seconds in (("forward 3 s", 3), ("back 2 s", -2)):
        # Run both channels with a period on the old line
        current = await node.snapshot()
        assert current.nt == nt_after_step(current.local, line), f"{label}: NT off the line before the step"
        compare0 = (current.nt >> 16) + 500
        compare1 = (current.nt >> 16) + 777
        await arm_channel(node, 0, compare0, STEP_PERIOD)
        await arm_channel(node, 1, compare1, STEP_PERIOD + 123)
        await node.write("CMP_CTRL", 3)
        armed = node.last_edge()

        # Relock and step by seconds with a one-point fit
        await flush_and_relock(node)
        stepped = (line + ticks16(step_seconds * TICKS_PER_SECOND)) & AIR_MASK
        point = sender.send(stepped)
        await node.wait_edge(point.apply - 40)
        await clear_irq(node)
        await node.wait_edge(point.apply + 6)
        irq = await node.read("IRQ_STATUS")
        await clear_irq(node)
        await node.wait_edge(point.apply + 3 * STEP_PERIOD)
        after = await node.snapshot()
        assert after.nt == nt_after_step(after.local, stepped), (
            f"{label}: NT {after.nt:#x} at local {after.local:#x}, expected a step onto {stepped:#x}")
        arm = await node.read("CMP_CTRL")
        node.log.info("%s: step at edge %d, IRQ_STATUS %#x, CMP_CTRL %d", label, point.apply, irq, arm)
        assert irq & irq_mask("TIME_STEP"), f"{label}: TIME_STEP not raised"
        assert arm == 0, f"{label}: CMP_CTRL {arm} after the step"
        irq = await node.read("IRQ_STATUS")

        # Check every fire up to the step against the model, and none after it
        window_end = node.last_edge()
        wanted, _ = channel_fires(node, snap, {0: line, point.apply + 1: stepped}, compare0, STEP_PERIOD,
                                  armed - 10, point.apply)
        pulses = [edge - 1 for edge in probe.rises("pulse", since=armed - 10) if edge <= window_end]
        node.log.info("%s: %d fires of channel 0 before the step, pulses %d", label, len(wanted), len(pulses))
        assert pulses == wanted, f"{label}: channel 0 fired at {pulses[-8:]}, model {wanted[-8:]}"
        assert irq & irq_mask("CMP0", "CMP1") == 0, f"{label}: a channel fired after the step, IRQ_STATUS {irq:#x}"

        # Re-arm in the new time, then lock with a second point, whose step disarms again
        await rearm_and_check(node, probe, snap, stepped, 0, STEP_PERIOD, f"{label}, after the step")
        await rearm_and_check(node, probe, snap, stepped, 1, STEP_PERIOD, f"{label}, after the step")
        await arm_channel(node, 0, 1 << 46, STEP_PERIOD, arm=3)
        await arm_channel(node, 1, 1 << 46, STEP_PERIOD, arm=3)
        point = sender.send(stepped)
        await node.wait_edge(point.apply + 10)
        status = await read_status(node)
        assert status["LOCKED"], f"{label}: second point did not lock: {status}"
        assert await node.read("CMP_CTRL") == 0, f"{label}: the locking step left a channel armed"
        await rearm_and_check(node, probe, snap, stepped, 0, STEP_PERIOD, f"{label}, locked")
        line = stepped


# Reset with frames in flight in both directions
@cocotb.test(**TIMEOUT)
async def test_reset_both_directions_first_cycle(dut):
    """Reset while a TX frame and an RX frame are in flight, then an APB write and an SFD in the first cycle."""
    env, node = await start_node(dut, 311, 66.0, watchdog_cycles=600_000)
    rng = random.Random(311)
    latency = 30 * 64 + 9
    for phase in ("time_field", "mid_payload"):
        # Offer a root sync slowly and start a long RX frame under it
        await start_root(node, latency, OFFER_PERIOD)
        node.radio.ready_mode = "toggle"
        node.radio.ready_probability = 0.25
        node.radio.plan(AttemptPlan(start_delay=150 if phase == "time_field" else 1))
        attempt = await wait_offer(node, len(node.radio.attempts), ROOT_TIMEOUT + 4 * OFFER_PERIOD)
        while not (attempt.stalled_at_time if phase == "time_field" else len(attempt.taken) >= 18):
            assert not (attempt.completed or attempt.aborted), f"{phase}: TX frame ended early"
            await node.cycles(1)
        sfd = node.last_edge() + 3
        last = node.rx.send_frame(sfd, air_bytes(data_frame(60, rng.randrange(256))), 11)
        await node.wait_edge(sfd + 12)
        assert not (attempt.completed or attempt.aborted), f"{phase}: TX frame ended before the reset"
        node.log.info("%s: reset with %d TX bytes taken and RX frame %d bytes in", phase, len(attempt.taken),
                      node.last_edge() - sfd - 1)

        # Reset, with an SFD in the first cycle after it while the old frame's bytes still flow
        def on_release(release_edge):
            node.rx.schedule(release_edge + 1, sfd=True, phase=29)

        release = await node.reset(on_release=on_release)
        assert last > release + 1, f"{phase}: RX frame ended before the reset was released"
        _, error = await node.apb_direct(REGISTERS["CTRL"].offset, write=True, data=place("NODE_ID", 0x0123))
        node.model.write("CTRL", place("NODE_ID", 0x0123))
        assert not error, f"{phase}: PSLVERR on the first-cycle write"
        assert await node.read("NODE_ID") == 0x0123, f"{phase}: first-cycle NODE_ID write lost"
        node.radio.ready_mode = "always"
        await node.wait_edge(last + 10)

        # Check the reset state and that nothing of the old frames survived
        for name, reg in REGISTERS.items():
            if name in ("NT_LO", "NT_HI", "LOCAL_LO", "LOCAL_HI") or reg.access == "WO":
                continue
            value = await node.read(name)
            wanted = place("NODE_ID", 0x0123) if name == "CTRL" else reg.reset
            assert value == wanted, f"{phase}: {name} reads {value:#x} after the reset, expected {wanted:#x}"
        snap = await node.snapshot()
        assert snap.local == (snap.edge - release - 1) & LOCAL_MASK, (
            f"{phase}: local {snap.local} at edge {snap.edge}, released at {release}")
        assert snap.nt == snap.local << 16, f"{phase}: network time {snap.nt:#x} after the reset"
        assert node.radio.attempt is None and not node.radio.errors, f"{phase}: TX side {node.radio.errors}"
        assert not await drain_queue(node), f"{phase}: a stamp survived the reset"

        # Check that both directions work again
        await node.configure(node_id=NODE_ID, template=Template.default(), tx_latency=latency,
                             rx_latency=RX_LATENCY, hop_comp=HOP_COMP)
        await node.enable()
        snap = await node.snapshot()
        sfd = node.last_edge() + 6
        last = node.rx.send_frame(sfd, air_bytes(data_frame(20, 0x11)), 40)
        await node.wait_edge(last + 6)
        entries = await drain_queue(node)
        wanted = rx_stamp(node.local_at(sfd, snap), 40, RX_LATENCY)
        assert [(is_tx, value) for is_tx, _, value in entries] == [(0, wanted)], (
            f"{phase}: queue {entries} after the reset, expected RX stamp {wanted:#x}")
        count = len(node.radio.attempts)
        await start_root(node, latency, OFFER_PERIOD)
        snap = await node.snapshot()
        attempt = await wait_offer(node, count, ROOT_TIMEOUT + 4 * OFFER_PERIOD)
        await wait_end(node, attempt)
        assert attempt.completed, f"{phase}: first frame after the reset did not complete"
        check_sync_tx(node, attempt.frame, snap, tx_latency=latency)
        await node.disable()
        dut._log.info("%s: reset state exact, RX stamp and TX frame exact after it", phase)
