"""Corner cases of cty_tsu."""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer  # noqa: E402
from fractions import Fraction  # noqa: E402

from dv.model.crc import fcs_ok  # noqa: E402
from dv.model.flood import (  # noqa: E402
    APPLY_LATENCY,
    NT_FRAC_BITS,
    START_UP_STEPS,
    Lfsr,
    compare_fires,
    timer_expiry,
)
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
    LONG_TIMER,
    NO_RELAY_HOP,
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


# CTRL writes that leave enable as it was
@cocotb.test(**TIMEOUT)
async def test_ctrl_write_keeps_enable(dut):
    """A ROOT_ELIGIBLE change and a relock while enabled keep the epoch, a NODE_ID write while disabled is silent."""
    env, node = await start_node(dut, 321, -17.0, watchdog_cycles=200_000)
    await configure_follower(node, irq_enable=ALL_IRQ)
    snap = await node.snapshot()
    sender = Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER)
    offset = ticks16(Fraction(70_001, 4))

    # Lock on two points of the virtual root
    for _ in range(2):
        point = sender.send(offset)
        await node.wait_edge(point.apply + 10)
    status = await read_status(node)
    assert status["LOCKED"] and status["TABLE_POINTS"] == 2, f"not locked on two points: {status}"

    # Set ROOT_ELIGIBLE with a sync classified 22 cycles after the write
    await clear_irq(node)
    write = node.last_edge() + 50
    point = sender.send(offset, sfd_edge=write - 10)
    control = node.model.values["CTRL"] | place("ROOT_ELIGIBLE", 1)
    await access_at(node, write, "CTRL", write=True, data=control)
    await node.wait_edge(point.apply + 10)
    irq = await node.read("IRQ_STATUS")
    status = await read_status(node)
    dut._log.info("ROOT_ELIGIBLE set while enabled: IRQ_STATUS %#x, %s", irq, status)
    assert irq & irq_mask("SYNC_ACCEPT"), f"sync after the ROOT_ELIGIBLE write not accepted, IRQ_STATUS {irq:#x}"
    assert not irq & irq_mask("ROOT_CHANGE", "TIME_STEP"), f"ROOT_ELIGIBLE write: IRQ_STATUS {irq:#x}"
    wanted = {"LOCKED": 1, "IN_SYNC": 1, "ROLE": ROLE_FOLLOWER, "TABLE_POINTS": 3, "ROOT_ID": VIRTUAL_ROOT}
    assert status == wanted, f"ROOT_ELIGIBLE write: STATUS {status}, expected {wanted}"

    # Relock with the other fields as read, again with a sync right after the write
    await clear_irq(node)
    control = await node.read("CTRL")
    write = node.last_edge() + 50
    point = sender.send(offset, sfd_edge=write - 10)
    await access_at(node, write, "CTRL", write=True, data=control | place("RELOCK", 1))
    await node.wait_edge(write + 60)
    status = await read_status(node)
    dut._log.info("after the relock write: %s", status)
    wanted = {"LOCKED": 0, "IN_SYNC": 0, "ROLE": ROLE_FOLLOWER, "TABLE_POINTS": 4, "ROOT_ID": VIRTUAL_ROOT}
    assert status == wanted, f"relock: STATUS {status}, expected {wanted}"
    await node.wait_edge(point.apply + 10)
    irq = await node.read("IRQ_STATUS")
    status = await read_status(node)
    current = await node.snapshot()
    dut._log.info("fit after the relock: IRQ_STATUS %#x, %s", irq, status)
    assert irq & irq_mask("SYNC_ACCEPT", "TIME_STEP", "LOCK") == irq_mask("SYNC_ACCEPT", "TIME_STEP", "LOCK"), (
        f"fit after the relock did not step and lock, IRQ_STATUS {irq:#x}")
    assert not irq & irq_mask("ROOT_CHANGE"), f"relock: ROOT_CHANGE raised, IRQ_STATUS {irq:#x}"
    wanted = {"LOCKED": 1, "IN_SYNC": 1, "ROLE": ROLE_FOLLOWER, "TABLE_POINTS": 4, "ROOT_ID": VIRTUAL_ROOT}
    assert status == wanted, f"after the relock fit: STATUS {status}, expected {wanted}"
    assert current.nt == nt_after_step(current.local, offset), f"NT {current.nt:#x} off the line after the step"

    # Clear ROOT_ELIGIBLE while enabled
    await clear_irq(node)
    await node.write_field("ROOT_ELIGIBLE", 0)
    await node.cycles(80)
    irq = await node.read("IRQ_STATUS")
    status = await read_status(node)
    dut._log.info("ROOT_ELIGIBLE cleared while enabled: IRQ_STATUS %#x, %s", irq, status)
    assert irq == 0, f"ROOT_ELIGIBLE cleared: IRQ_STATUS {irq:#x}"
    assert status == wanted, f"ROOT_ELIGIBLE cleared: STATUS {status}, expected {wanted}"

    # Change NODE_ID while disabled
    await node.disable()
    await node.cycles(20)
    await clear_irq(node)
    control = (node.model.values["CTRL"] & ~place("NODE_ID", 0xFFFF)) | place("NODE_ID", 0x0123)
    await node.write("CTRL", control)
    await node.cycles(80)
    irq = await node.read("IRQ_STATUS")
    status = await read_status(node)
    readback = await node.read("CTRL")
    dut._log.info("NODE_ID written while disabled: CTRL %#x, IRQ_STATUS %#x, %s", readback, irq, status)
    assert readback == control, f"CTRL reads {readback:#x}, expected {control:#x}"
    assert irq == 0, f"NODE_ID write while disabled raised IRQ_STATUS {irq:#x}"
    assert status["ROLE"] == ROLE_UNSYNCED, f"NODE_ID write while disabled: STATUS {status}"
    assert not node.radio.attempts, f"{len(node.radio.attempts)} frames offered"


# Access phases of another slave on a shared bus
SNAPSHOT_REGISTERS = ("NT_LO", "NT_HI", "LOCAL_LO", "LOCAL_HI")


async def other_slave_transfer(node, rng, offsets):
    """One transfer to another slave: psel stays low, penable is high for one to three cycles."""
    dut, i = node.dut, node.index
    dut.psel[i].value = 0
    dut.penable[i].value = 0
    dut.pwrite[i].value = rng.getrandbits(1)
    if rng.random() < 0.7:
        dut.paddr[i].value = rng.choice(offsets) | rng.randrange(4)
    else:
        dut.paddr[i].value = rng.randrange(0x1000)
    dut.pwdata[i].value = rng.getrandbits(32)
    await RisingEdge(node.clk)
    dut.penable[i].value = 1
    for _ in range(rng.randrange(1, 4)):
        await FallingEdge(node.clk)
        await ReadOnly()
        outputs = (int(dut.prdata[i].value), int(dut.pslverr[i].value), int(dut.pready[i].value))
        assert outputs == (0, 0, 1), (
            f"prdata, pslverr, pready {outputs} in another slave's access phase at edge {node.last_edge() + 1}")
        await RisingEdge(node.clk)
    dut.penable[i].value = 0
    dut.pwrite[i].value = 0


@cocotb.test(**TIMEOUT)
async def test_shared_bus_other_slave(dut):
    """Cycles with psel low and penable high between this block's accesses change nothing and read zero."""
    env, node = await start_node(dut, 331, 23.0, watchdog_cycles=200_000)
    rng = random.Random(331)
    offsets = [reg.offset for reg in REGISTERS.values()]
    command_bits = place("ENABLE", 1) | place("RELOCK", 1)
    writable = [name for name, reg in REGISTERS.items() if reg.access == "RW" and name != "CMP_CTRL"]
    readable = [name for name in REGISTERS if name != "NT_LO"]
    before = await node.snapshot()

    # Take a snapshot that the other slave's NT_LO reads must leave alone
    await node.cycles(1)
    await node.apb_direct(REGISTERS["NT_LO"].offset)
    local = node.local_at(node.last_edge(), before)
    expected = {"NT_HI": (local << 16) >> 32, "LOCAL_LO": local & 0xFFFFFFFF, "LOCAL_HI": local >> 32}
    dut._log.info("snapshot of local time %#x at edge %d", local, node.last_edge())

    # Interleave own accesses with the other slave's transfers
    counts = {"write": 0, "read": 0, "other": 0}
    for _ in range(300):
        for _ in range(rng.randrange(4)):
            await other_slave_transfer(node, rng, offsets)
            counts["other"] += 1
        if rng.random() < 0.5:
            name = rng.choice(writable)
            data = rng.getrandbits(32) & ~(command_bits if name == "CTRL" else 0)
            node.model.write(name, data)
            _, error = await node.apb_direct(REGISTERS[name].offset, write=True, data=data)
            assert not error, f"PSLVERR on a write of {name}"
            counts["write"] += 1
        else:
            name = rng.choice(readable)
            wanted = expected.get(name)
            if wanted is None:
                wanted = node.model.read(name)
            if wanted is None:
                wanted = REGISTERS[name].reset
            value, error = await node.apb_direct(REGISTERS[name].offset)
            assert not error and value == wanted, f"{name} reads {value:#x}, expected {wanted:#x}"
            counts["read"] += 1
    dut._log.info("%d writes and %d reads among %d transfers to another slave", counts["write"],
                  counts["read"], counts["other"])

    # Check every register, and that the local counter was never preset
    for name in readable:
        wanted = expected.get(name)
        if wanted is None:
            wanted = node.model.read(name)
        if wanted is None:
            wanted = REGISTERS[name].reset
        value = await node.read_raw(REGISTERS[name].offset)
        assert value == wanted, f"{name} reads {value:#x} at the end, expected {wanted:#x}"
    after = await node.snapshot()
    assert after.local == node.local_at(after.edge, before), (
        f"local time {after.local:#x} at edge {after.edge}, expected {node.local_at(after.edge, before):#x}")
    assert not node.radio.attempts and not node.radio.errors, "the radio saw a frame"
    dut._log.info("registers, snapshot and local time unchanged by the other slave's transfers")


# Flood timer after a lowered limit or a late eligibility
LONG_PERIOD_UNITS = 1000
SHORT_PERIOD_UNITS = 4
ELECTION_UNITS = 8


@cocotb.test(**TIMEOUT)
async def test_lowered_limit_expires_at_once(dut):
    """SYNC_PERIOD lowered below a root's count requests a sync at once, and late ROOT_ELIGIBLE elects at once."""
    env, node = await start_node(dut, 322, 12.0, watchdog_cycles=200_000)
    await node.configure(node_id=NODE_ID, template=Template.default(), tx_latency=TX_LATENCY,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP, backoff=ROOT_BACKOFF,
                         SYNC_PERIOD=LONG_PERIOD_UNITS, ROOT_TIMEOUT=ELECTION_UNITS)
    snap = await plain_timebase(node)
    await node.enable(root_eligible=True)

    # Wait for the first sync of the elected root
    first = await wait_offer(node, 0, 20_000)
    request = first.first_edge - 2
    dut._log.info("first root sync requested at edge %d", request)

    # Lower SYNC_PERIOD about 11 units into the long period
    write = request + 3000
    await access_at(node, write, "SYNC_PERIOD", write=True, data=SHORT_PERIOD_UNITS)
    expected = [write + 1]
    for _ in range(2):
        local = timer_expiry(node.local_at(expected[-1], snap), SHORT_PERIOD_UNITS)
        expected.append(node.edge_of_local(local, snap))
    attempts = [await wait_offer(node, 1 + index, 20_000) for index in range(3)]
    await wait_end(node, attempts[-1])
    seen = [attempt.first_edge - 2 for attempt in attempts]
    dut._log.info("SYNC_PERIOD written at edge %d: requests at %s, expected %s", write, seen, expected)
    assert seen == expected, f"root syncs requested at {seen}, expected {expected} after the write at {write}"
    sequences = [check_sync_tx(node, attempt.frame, snap)[0].seq for attempt in [first] + attempts]
    assert sequences == list(range(sequences[0], sequences[0] + 4)), f"sequences {sequences}"

    # Enable without ROOT_ELIGIBLE and let the election time pass
    await node.disable()
    await node.write_field("ROOT_ELIGIBLE", 0)
    await node.enable(root_eligible=False)
    await node.cycles(ELECTION_UNITS * 256 + 2000)
    count = len(node.radio.attempts)
    status = await read_status(node)
    assert count == 4 and status["ROLE"] == ROLE_UNSYNCED, f"{count} frames, STATUS {status} before eligibility"

    # Make the node root-eligible late
    await clear_irq(node)
    write = node.last_edge() + 10
    await access_at(node, write, "CTRL", write=True, data=node.model.values["CTRL"] | place("ROOT_ELIGIBLE", 1))
    attempt = await wait_offer(node, count, 5000)
    await wait_end(node, attempt)
    status = await read_status(node)
    fields, _ = check_sync_tx(node, attempt.frame, snap)
    dut._log.info("ROOT_ELIGIBLE written at edge %d: sync seq %d requested at edge %d, %s", write, fields.seq,
                  attempt.first_edge - 2, status)
    assert attempt.first_edge - 2 == write + 1, (
        f"first sync requested at edge {attempt.first_edge - 2}, expected {write + 1}")
    assert fields.seq == sequences[-1] + 1, f"sequence {fields.seq} after {sequences[-1]}"
    assert status["ROLE"] == ROLE_ROOT and status["LOCKED"], f"STATUS {status}"


# Syncs classified at the end of the start-up
START_UP_SWEEP = range(START_UP_STEPS - 2, START_UP_STEPS + 4)


@cocotb.test(**TIMEOUT)
async def test_start_up_window_sweep(dut):
    """A sync classified in E to E + 34 is ignored without a count, one classified after E + 34 is adopted."""
    env, node = await start_node(dut, 323, 29.0, watchdog_cycles=200_000)
    await configure_follower(node, enable=False)
    snap = await node.snapshot()
    sender = Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER)
    length = len(air_bytes(sender.psdu(1, NO_RELAY_HOP, 0)))
    outcomes = {}
    for delay in START_UP_SWEEP:
        await node.disable()
        await node.cycles(10)
        await clear_irq(node)

        # Place the SFD so that the sync is classified `delay` cycles after E
        access = node.last_edge() + 20
        enabled = access + 1
        point = sender.send(ticks16(5000 + delay), sfd_edge=enabled + delay - 2 - length)
        assert point.last + 2 - enabled == delay and point.sfd >= enabled, "sweep frame misplaced"
        await access_at(node, access, "CTRL", write=True, data=node.model.values["CTRL"] | place("ENABLE", 1))
        await node.wait_edge(point.last + 30)
        irq = await node.read("IRQ_STATUS")
        status = await read_status(node)
        taken = bool(irq & irq_mask("SYNC_ACCEPT"))
        outcomes[delay] = taken
        dut._log.info("sync classified at E + %d: IRQ_STATUS %#x, %s", delay, irq, status)
        assert not irq & irq_mask("SYNC_DROP"), f"E + {delay}: SYNC_DROP raised, IRQ_STATUS {irq:#x}"
        if delay <= START_UP_STEPS:
            assert status["ROLE"] == ROLE_UNSYNCED and status["TABLE_POINTS"] == 0, f"E + {delay}: STATUS {status}"
        else:
            assert status["ROLE"] == ROLE_FOLLOWER and status["ROOT_ID"] == VIRTUAL_ROOT, (
                f"E + {delay}: STATUS {status}")
            assert status["TABLE_POINTS"] == 1, f"E + {delay}: STATUS {status}"
        await drain_queue(node)

    expected = {delay: delay > START_UP_STEPS for delay in START_UP_SWEEP}
    assert outcomes == expected, f"sync taken by classification cycle {outcomes}, expected {expected}"


# Committed frame aborted in the cycle its send slot ends
LOWER_ROOT = 0x0003
LOWER_SENDER = 0x0103
FOLLOWER_ID = 0x0040
DEMOTED_ID = 0x0022
RELAY_HOP = 1
RELAY_TIMEOUT_UNITS = 20
DRAW_BACKOFF = (8, 4, 3)


def offered_fields(node, attempt):
    """Root, sequence and hop of an offered sync frame, from the bytes taken before the time field."""
    data = attempt.data()
    start = 1 + node.model.values["TMPL_LEN"]
    payload = data[start:start + 5]
    assert len(payload) == 5, f"attempt at edge {attempt.first_edge} took {len(data)} bytes only"
    return int.from_bytes(payload[0:2], "little"), int.from_bytes(payload[2:4], "little"), payload[4]


async def wait_header(node, attempt, limit=200):
    """Wait until a held attempt has given every byte before its time field."""
    deadline = node.last_edge() + limit
    while len(attempt.taken) < 1 + node.model.values["TMPL_LEN"] + 5:
        assert node.last_edge() < deadline, f"attempt at edge {attempt.first_edge} stalled before its time field"
        await node.cycles(1)


def relay_offer(point, lfsr):
    """Edge of the first tx_valid cycle of the relay of a point, with its backoff drawn now."""
    unit, exponent, _ = DRAW_BACKOFF
    return point.apply + lfsr.draw(exponent) * unit + 3


async def held_relay(node, base_seq, timeout_units):
    """A locked follower whose relay of a hop-1 sync is committed and held before tx_start."""
    await node.reset()
    await configure_follower(node, node_id=FOLLOWER_ID, irq_enable=ALL_IRQ, backoff=DRAW_BACKOFF,
                             ROOT_TIMEOUT=timeout_units)
    lfsr = Lfsr(FOLLOWER_ID)
    lfsr.start_up(DRAW_BACKOFF[1])
    snap = await node.snapshot()
    sender = Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER)
    sender.seq = base_seq
    offset = ticks16(12_345)
    for _ in range(2):
        point = sender.send(offset)
        await node.wait_edge(point.apply + 10)
    node.radio.plan(AttemptPlan(start=False))
    point = sender.send(offset, hop=RELAY_HOP)
    offer = relay_offer(point, lfsr)
    attempt = await wait_offer(node, len(node.radio.attempts), APPLY_LATENCY + 2000)
    await wait_header(node, attempt)
    assert offered_fields(node, attempt) == (VIRTUAL_ROOT, sender.seq, RELAY_HOP + 1), (
        f"offered {offered_fields(node, attempt)}")
    assert attempt.first_edge == offer, f"relay offered at edge {attempt.first_edge}, expected {offer}"
    return snap, sender, offset, point, attempt, lfsr


async def abort_and_follow(node, attempt, abort_edge, until_edge, label):
    """Abort the held frame at abort_edge; returns every later attempt up to until_edge and the status."""
    count = len(node.radio.attempts)
    node.radio.pulse(abort_edge, cca_abort=True)
    await node.wait_edge(until_edge)
    assert attempt.aborted and attempt.abort_edge == abort_edge, (
        f"{label}: held frame not aborted at edge {abort_edge} (aborted {attempt.aborted} at {attempt.abort_edge})")
    later = node.radio.attempts[count:]
    for other in later:
        await wait_end(node, other)
    fields = [(offered_fields(node, other), other.first_edge) for other in later]
    irq = await node.read("IRQ_STATUS")
    status = await read_status(node)
    node.log.info("%s: abort at edge %d, later attempts %s, IRQ_STATUS %#x, %s", label, abort_edge,
                  [(hex(root), seq, hop, edge) for (root, seq, hop), edge in fields], irq, status)
    assert irq & irq_mask("CCA_ABORT"), f"{label}: CCA_ABORT not raised"
    assert not irq & irq_mask("TX_FAIL"), f"{label}: TX_FAIL raised"
    return fields, status


async def aborts_around_slot_end(node, early):
    """Abort committed frames in the cycle their slot ends, or `early` cycles before it.

    The retry is decided in the cycle after the abort strobe. An abort two or
    more cycles early still has its slot then, so it takes a retry draw that
    the slot end cancels, and the new relay's backoff is the draw after it.
    An abort one cycle early is decided in the cycle the slot ends, so it
    takes no draw.
    """
    def retry_draw(lfsr):
        if early > 1:
            lfsr.draw(DRAW_BACKOFF[1])

    # Adopt a lower-ID root in the abort cycle of a committed relay
    label = f"lower root, abort {early} cycles early"
    snap, sender, offset, point, attempt, lfsr = await held_relay(node, 100, LONG_TIMER // 256)
    lower = Sender(node, snap, root=LOWER_ROOT, address=LOWER_SENDER)
    lower.seq = 150
    adopted = lower.send(offset, hop=RELAY_HOP)
    retry_draw(lfsr)
    offer = relay_offer(adopted, lfsr)
    fields, status = await abort_and_follow(node, attempt, adopted.last + 2 - early, adopted.apply + 3000, label)
    assert fields == [((LOWER_ROOT, lower.seq, RELAY_HOP + 1), offer)], (
        f"{label}: attempts {fields}, expected the new relay at edge {offer}")
    assert status["ROLE"] == ROLE_FOLLOWER and status["ROOT_ID"] == LOWER_ROOT, f"{label}: STATUS {status}"

    # Accept a newer sequence in the abort cycle
    label = f"newer sequence, abort {early} cycles early"
    snap, sender, offset, point, attempt, lfsr = await held_relay(node, 200, LONG_TIMER // 256)
    newer = sender.send(offset, hop=RELAY_HOP)
    retry_draw(lfsr)
    offer = relay_offer(newer, lfsr)
    fields, status = await abort_and_follow(node, attempt, newer.last + 2 - early, newer.apply + 3000, label)
    assert fields == [((VIRTUAL_ROOT, sender.seq, RELAY_HOP + 1), offer)], (
        f"{label}: attempts {fields}, expected the new relay at edge {offer}")
    assert status["ROLE"] == ROLE_FOLLOWER and status["ROOT_ID"] == VIRTUAL_ROOT, f"{label}: STATUS {status}"

    # Time out to unsynced in the abort cycle, then take a new sync to see the next draw
    label = f"timeout, abort {early} cycles early"
    snap, sender, offset, point, attempt, lfsr = await held_relay(node, 300, RELAY_TIMEOUT_UNITS)
    timeout = node.edge_of_local(timer_expiry(node.local_at(point.last + 2, snap), RELAY_TIMEOUT_UNITS), snap)
    assert timeout > node.last_edge() + 4 + early, f"timeout at edge {timeout} comes before the abort can be placed"
    fields, status = await abort_and_follow(node, attempt, timeout - early, timeout + 3000, label)
    assert fields == [], f"{label}: attempts {fields}"
    assert status["ROLE"] == ROLE_UNSYNCED, f"{label}: STATUS {status}"
    retry_draw(lfsr)
    lfsr.draw(DRAW_BACKOFF[1])
    again = sender.send(offset, hop=RELAY_HOP)
    offer = relay_offer(again, lfsr)
    attempt = await wait_offer(node, len(node.radio.attempts), APPLY_LATENCY + 2000)
    await wait_end(node, attempt)
    node.log.info("%s: relay after the timeout offered at edge %d, expected %d", label, attempt.first_edge, offer)
    assert (offered_fields(node, attempt), attempt.first_edge) == ((VIRTUAL_ROOT, sender.seq, RELAY_HOP + 1), offer), (
        f"{label}: relay {offered_fields(node, attempt)} at edge {attempt.first_edge}, expected {offer}")

    # Adopt a lower-ID root in the abort cycle of the node's own root sync
    label = f"root demoted, abort {early} cycles early"
    await node.reset()
    await node.configure(node_id=DEMOTED_ID, template=Template.default(), tx_latency=TX_LATENCY,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP, backoff=DRAW_BACKOFF, hop_limit=8,
                         irq_enable=ALL_IRQ, SYNC_PERIOD=LONG_TIMER // 256, ROOT_TIMEOUT=ELECTION_UNITS)
    lfsr = Lfsr(DEMOTED_ID)
    lfsr.start_up(DRAW_BACKOFF[1])
    snap = await plain_timebase(node)
    node.radio.plan(AttemptPlan(start=False))
    await node.enable(root_eligible=True)
    attempt = await wait_offer(node, len(node.radio.attempts), 20_000)
    await wait_header(node, attempt)
    own = offered_fields(node, attempt)
    assert own[0] == DEMOTED_ID and own[2] == 0, f"{label}: root sync offered as {own}"

    # Lengthen ROOT_TIMEOUT so that the demoted node stays a follower
    await node.write("ROOT_TIMEOUT", LONG_TIMER // 256)
    lower = Sender(node, snap, root=VIRTUAL_ROOT, address=VIRTUAL_SENDER)
    lower.seq = 400
    adopted = lower.send(0, hop=RELAY_HOP)
    retry_draw(lfsr)
    offer = relay_offer(adopted, lfsr)
    fields, status = await abort_and_follow(node, attempt, adopted.last + 2 - early, adopted.apply + 3000, label)
    assert fields == [((VIRTUAL_ROOT, lower.seq, RELAY_HOP + 1), offer)], (
        f"{label}: attempts {fields}, own sync {own}, expected the new relay at edge {offer}")
    assert status["ROLE"] == ROLE_FOLLOWER and status["ROOT_ID"] == VIRTUAL_ROOT, f"{label}: STATUS {status}"


@cocotb.test(**TIMEOUT)
async def test_abort_meets_slot_end(dut):
    """A cca_abort in the cycle a committed frame's slot is replaced or dropped gives no retry and no draw."""
    env, node = await start_node(dut, 324, -23.0, watchdog_cycles=400_000)
    await aborts_around_slot_end(node, 0)


@cocotb.test(**TIMEOUT)
async def test_abort_before_slot_end(dut):
    """A cca_abort one cycle before the slot ends takes no retry draw, two cycles before takes one."""
    env, node = await start_node(dut, 326, 17.0, watchdog_cycles=800_000)
    for early in (1, 2):
        await aborts_around_slot_end(node, early)


# Stamp queue under back-to-back SFD strobes
# Ready entries before the burst, SFD strobes in consecutive cycles, cycles from the last strobe to the good SFD
SFD_BURSTS = ((0, 5, 2), (2, 4, 2), (3, 5, 3), (4, 5, 2), (4, 4, 4))


def burst_model(queue, strobes, good_last):
    """Apply strobes (edge, tag, stamp), the last one a good frame ending at good_last, to the model queue.

    Each frame but the last is truncated by the next strobe and freed in the cycle after it.
    """
    frees = {strobes[index + 1][0] + 1: strobes[index][1] for index in range(len(strobes) - 1)}
    allocations = {edge: (tag, stamp) for edge, tag, stamp in strobes}
    for edge in range(strobes[0][0], good_last + 2):
        free = [(False, frees[edge])] if edge in frees else []
        ready = [(False, strobes[-1][1])] if edge == good_last + 1 else []
        queue.cycle(ready=ready, free=free, rx_alloc=allocations.get(edge))


@cocotb.test(**TIMEOUT)
async def test_stamp_queue_sfd_burst(dut):
    """SFD strobes two cycles apart, the closest the radio may send, truncate each other, and the queue matches the model."""
    env, node = await start_node(dut, 325, -41.0, watchdog_cycles=200_000)
    rng = random.Random(325)
    await configure_follower(node, irq_enable=ALL_IRQ)
    snap = await node.snapshot()

    async def good_frame():
        sfd = node.last_edge() + 6
        phase = rng.randrange(64)
        last = node.rx.send_frame(sfd, air_bytes(data_frame(20, rng.randrange(256))), phase)
        await node.wait_edge(last + 6)
        return rx_stamp(node.local_at(sfd, snap), phase, RX_LATENCY)

    for ready_count, burst, gap in SFD_BURSTS:
        label = f"{ready_count} ready, {burst} strobes, good SFD {gap} after"

        # Learn the tag counter from one frame
        stamp = await good_frame()
        entries = await drain_queue(node)
        assert [(is_tx, value) for is_tx, _, value in entries] == [(0, stamp)], f"{label}: queue {entries}"
        tag = entries[0][1]

        # Fill the queue with ready entries
        queue = StampQueue()
        for _ in range(ready_count):
            tag = (tag + 1) % 16
            stamp = await good_frame()
            queue.cycle(rx_alloc=(tag, stamp))
            queue.cycle(ready=[(False, tag)])
        await clear_irq(node)

        # Drive the strobes, then a good frame
        first = node.last_edge() + 8
        strobes = []
        for index in range(burst + 1):
            edge = first + 2 * index if index < burst else first + 2 * (burst - 1) + gap
            phase = rng.randrange(64)
            tag = (tag + 1) % 16
            strobes.append((edge, tag, rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)))
            if index < burst:
                node.rx.schedule(edge, sfd=True, phase=phase)
            else:
                last = node.rx.send_frame(edge, air_bytes(data_frame(24, rng.randrange(256))), phase)
        burst_model(queue, strobes, last)
        await node.wait_edge(last + 8)

        # Check the head, the interrupt bits and every entry
        head = (await node.read("STAMP_LO"), await node.read("STAMP_HI"))
        irq = await node.read("IRQ_STATUS")
        entries = await drain_queue(node)
        wanted = [(int(entry.is_tx), entry.tag, entry.stamp) for entry in queue.entries]
        dut._log.info("%s: head %#x %#x, IRQ_STATUS %#x, entries %s", label, head[0], head[1], irq,
                      [(is_tx, value, hex(stamp)) for is_tx, value, stamp in entries])
        assert head == queue.head_registers(), (
            f"{label}: head {head[0]:#x} {head[1]:#x}, model {queue.head_registers()[0]:#x} "
            f"{queue.head_registers()[1]:#x}")
        assert entries == wanted, f"{label}: entries {entries}, model {wanted}"
        assert irq & irq_mask("FCS_ERROR", "STAMP_READY") == irq_mask("FCS_ERROR", "STAMP_READY"), (
            f"{label}: IRQ_STATUS {irq:#x}")
        assert bool(irq & irq_mask("STAMP_OVERFLOW")) == bool(queue.overflows), (
            f"{label}: STAMP_OVERFLOW {bool(irq & irq_mask('STAMP_OVERFLOW'))}, model overflows {queue.overflows}")
