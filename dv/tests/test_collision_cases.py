"""Same-cycle requests, interrupts, resets and compare channels of cty_tsu."""

import sys
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

import cocotb  # noqa: E402

from dv.model.flood import APPLY_LATENCY, NT_FRAC_BITS, UNIT_TICKS, compare_fires, draw_sequence  # noqa: E402
from dv.model.frames import SyncFields, Template, air_bytes, with_fcs  # noqa: E402
from dv.model.regmap import IRQ, REGISTERS, field, irq_mask, place  # noqa: E402
from dv.model.stampq import StampQueue  # noqa: E402
from dv.model.timing import (  # noqa: E402
    AIR_MASK,
    LOCAL_MASK,
    inserted_time,
    rx_stamp,
    tx_capture_local,
    tx_stamp,
    tx_time,
)
from dv.tb.env import AttemptPlan, TsuEnv  # noqa: E402

TEMPLATE = Template.default()
NODE_ID = 0x0040
ROOT_ID = 0x0005
SENDER_ADDRESS = 0x0105
RX_LATENCY = 130
TX_LATENCY = 200
LONG_TIMER = 195_313 * UNIT_TICKS
HOP_LIMIT = 8
NO_RELAY_HOP = HOP_LIMIT - 1
ALL_IRQ = (1 << len(IRQ)) - 1
TIMEOUT = {"timeout_time": 200, "timeout_unit": "ms"}


# Output recorder
class Probe:
    """Keeps every change of tsu_host_irq and tsu_pin_pulse, by the edge that ends the cycle."""

    def __init__(self, node):
        self.changes = {"irq": [], "pulse": []}
        self.last = {"irq": 0, "pulse": 0}
        node.on_edge.append(self._sample)

    def _sample(self, node, edge):
        for name, value in (("irq", node.irq_value), ("pulse", node.pulse_value)):
            if value != self.last[name]:
                self.changes[name].append((edge, value))
                self.last[name] = value

    def rises(self, name, since=0):
        return [edge for edge, value in self.changes[name] if value and edge >= since]

    def high(self, name, first, last):
        """Edges in [first, last] whose cycle had the output high."""
        value = 0
        result = []
        changes = iter(self.changes[name])
        pending = next(changes, None)
        for edge in range(first, last + 1):
            while pending is not None and pending[0] <= edge:
                value = pending[1]
                pending = next(changes, None)
            if value:
                result.append(edge)
        return result


# Setup
async def start_env(dut, seed, ppm=0.0, watchdog_cycles=400_000):
    env = TsuEnv(dut, nodes=1, ppm=[ppm], seed=seed, watchdog_cycles=watchdog_cycles)
    await env.start()
    node = env.nodes[0]
    dut._log.info("seed %d, clock at %+.1f ppm", seed, ppm)
    return env, node, Probe(node)


async def configure_follower(node, enable=True, node_id=NODE_ID, **registers):
    await node.configure(node_id=node_id, template=TEMPLATE, tx_latency=TX_LATENCY,
                         rx_latency=RX_LATENCY, hop_comp=0, sync_period=LONG_TIMER,
                         root_timeout=LONG_TIMER, hop_limit=HOP_LIMIT, **registers)
    if enable:
        await node.enable()


async def access_at(node, edge, name, write=False, data=0):
    """One APB access whose access phase ends at `edge`; returns the read data."""
    if node.events is not None:
        await node.events.pause()
    try:
        assert not node.lock.locked(), "APB master busy"
        await node.wait_edge(edge - 2)
        if write:
            node.model.write(name, data)
        value, error = await node.apb_direct(REGISTERS[name].offset, write=write, data=data)
    finally:
        if node.events is not None:
            node.events.resume()
    assert not error, f"PSLVERR on {name}"
    return value


async def relock_at(node, edge):
    await access_at(node, edge, "CTRL", write=True, data=node.model.values["CTRL"] | 4)


async def flush_and_relock(node):
    """Start a new epoch with an empty table and clear lock."""
    await node.disable()
    await node.relock()
    await node.enable()


async def clear_irq(node, mask=ALL_IRQ):
    await node.write("IRQ_STATUS", mask)


async def read_status(node):
    value = await node.read("STATUS")
    return {name: field(value, name) for name in ("LOCKED", "IN_SYNC", "ROLE", "TABLE_POINTS", "ROOT_ID")}


async def read_head(node):
    low = await node.read("STAMP_LO")
    high = await node.read("STAMP_HI")
    return field(high, "STAMP_VALID"), field(high, "STAMP_TX"), (field(high, "STAMP_HI_BITS") << 32) | low


async def drain_queue(node):
    """Pop every ready entry; returns (is_tx, stamp) in pop order."""
    entries = []
    while True:
        valid, is_tx, stamp = await read_head(node)
        if not valid:
            return entries
        entries.append((is_tx, stamp))
        await node.write("STAMP_POP", 0)


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def draws(node_id, exponent, count):
    """The first stagger and the backoff draws after it, from enable on."""
    return draw_sequence(node_id, exponent, count)


def ticks16(value):
    """A time in ticks as 48.16."""
    return round(Fraction(value) * (1 << 16))


def nt_after_step(local, offset):
    """48.16 network time of an edge after a step onto local + offset at rate zero."""
    return ((local << 16) + offset) & AIR_MASK


def data_frame(length=20, fill=0x3C):
    body = bytes([0x41, 0x88]) + bytes((fill + index) & 0xFF for index in range(length - 4))
    return with_fcs(body)


@dataclass
class Point:
    x: int
    time: int
    sfd: int
    last: int
    apply: int
    offset: int


class Sender:
    """Virtual sync sender whose time fields put every point at a chosen offset T - x."""

    def __init__(self, node, snap, root=ROOT_ID, address=SENDER_ADDRESS):
        self.node = node
        self.snap = snap
        self.root = root
        self.address = address
        self.seq = 0

    def local(self, edge):
        return self.node.local_at(edge, self.snap)

    def edge(self, local):
        return self.node.edge_of_local(local & LOCAL_MASK, self.snap)

    def psdu(self, seq, hop, time):
        header = bytearray(TEMPLATE.padded()[: TEMPLATE.length])
        header[2] = seq & 0xFF
        offset = TEMPLATE.src_offset
        header[offset: offset + 2] = self.address.to_bytes(2, "little")
        fields = SyncFields(root=self.root, seq=seq, hop=hop, time=time, corr=0)
        return with_fcs(bytes(header) + fields.payload())

    def send(self, offset, hop=NO_RELAY_HOP, phase=21, lead=6, sfd_edge=None, seq=None):
        """Schedule a sync frame; offset is T - x in 48.16."""
        node = self.node
        sfd_edge = node.last_edge() + lead if sfd_edge is None else sfd_edge
        if seq is None:
            self.seq = (self.seq + 1) & 0xFFFF
            seq = self.seq
        x = rx_stamp(self.local(sfd_edge), phase, RX_LATENCY)
        time = (x * 1024 + offset) & AIR_MASK
        last = node.rx.send_frame(sfd_edge, air_bytes(self.psdu(seq, hop, time)), phase)
        apply = self.edge(self.local(last) + APPLY_LATENCY)
        node.log.info("sync root %#x seq %d hop %d: SFD at edge %d, last byte %d, apply %d",
                      self.root, seq, hop, sfd_edge, last, apply)
        return Point(x, time, sfd_edge, last, apply, offset)


async def nt_lo_at(node, edge):
    return await access_at(node, edge, "NT_LO")


async def check_step_edges(node, sender, point, old_offset, what):
    """NT_LO still shows the old line in the apply cycle and the new one from A + 1."""
    before = await nt_lo_at(node, point.apply)
    after = await nt_lo_at(node, point.apply + 3)
    expected_before = nt_after_step(sender.local(point.apply), old_offset) & 0xFFFFFFFF
    expected_after = nt_after_step(sender.local(point.apply + 3), point.offset) & 0xFFFFFFFF
    assert before == expected_before, f"{what}: NT_LO {before:#010x} in the apply cycle, expected {expected_before:#010x}"
    assert after == expected_after, f"{what}: NT_LO {after:#010x} at A + 3, expected {expected_after:#010x}"


def first_fire(node, snap, offset, compare, start_edge, limit=1 << 16):
    """First edge from start_edge whose network time fires a channel at `compare`."""
    for edge in range(start_edge, start_edge + limit):
        nt40 = nt_after_step(node.local_at(edge, snap), offset) << (NT_FRAC_BITS - 16)
        if compare_fires(nt40, compare):
            return edge
    raise AssertionError("compare value never reached")


async def arm_channel(node, channel, value, period=0, arm=None):
    await node.write(f"CMP{channel}_LO", value & 0xFFFFFFFF)
    await node.write(f"CMP{channel}_HI", (value >> 32) & 0xFFFF)
    await node.write(f"CMP{channel}_PERIOD", period)
    if arm is not None:
        await node.write("CMP_CTRL", arm)


async def plain_timebase(node):
    """Snapshot of a node whose network time still equals its local time."""
    snap = await node.snapshot()
    assert snap.nt == snap.local << 16, f"NT {snap.nt:#x} differs from local {snap.local:#x}"
    return snap


# Requests that meet
@cocotb.test(**TIMEOUT)
async def test_relock_meets_apply(dut):
    """A relock in the apply cycle: the fit uses the old lock state, the node is unlocked after."""
    env, node, probe = await start_env(dut, 201, ppm=-20.0)
    await configure_follower(node, irq_enable=irq_mask("TIME_STEP"))
    snap = await node.snapshot()
    sender = Sender(node, snap)
    offset = ticks16(Fraction(50_003, 4))

    async def lock():
        point = sender.send(offset)
        await node.wait_edge(point.apply + 10)
        return point

    # Lock on two points
    await lock()
    await lock()
    assert (await read_status(node))["LOCKED"], "not locked after two points"

    # Move each point one tick off the line, so that every applied fit leaves a visible PHASE_ERR
    outcomes = {}
    for relative in (-1, 0, 1):
        await clear_irq(node)
        phase_err = signed32(await node.read("PHASE_ERR"))
        point = sender.send(offset + ticks16(1))
        await relock_at(node, point.apply + relative)
        await node.wait_edge(point.apply + 12)
        stepped = bool(await node.read("IRQ_STATUS") & irq_mask("TIME_STEP"))
        locked = bool((await read_status(node))["LOCKED"])
        outcomes[relative] = (stepped, locked)
        applied = signed32(await node.read("PHASE_ERR"))
        dut._log.info("relock at apply %+d: stepped %s, locked %s, PHASE_ERR %d/64 (before %d/64)",
                      relative, stepped, locked, applied, phase_err)
        assert applied != phase_err and abs(applied) >= 8, f"relock at apply {relative:+d}: fit not applied"
        if stepped:
            rises = probe.rises("irq", since=point.apply - 20)
            assert rises[:1] == [point.apply + 2], f"TIME_STEP irq at {rises}, apply {point.apply}"
        if not locked:
            await lock()
            assert (await read_status(node))["LOCKED"], "relocking fit did not lock"

    expected = {-1: (True, True), 0: (False, False), 1: (False, False)}
    assert outcomes == expected, f"(stepped, locked) by relock cycle {outcomes}, expected {expected}"


@cocotb.test(**TIMEOUT)
async def test_compare_write_meets_fire(dut):
    """CMPn_LO and CMPn_HI written in the fire cycle replace their half of the reloaded value."""
    env, node, probe = await start_env(dut, 202, ppm=31.0)
    snap = await plain_timebase(node)
    await node.write("PULSE_WIDTH", 1)
    await node.write("IRQ_ENABLE", irq_mask("CMP1"))

    # Write CMP0_LO in the fire cycle
    period = 300
    compare = node.local_at(node.last_edge() + 400, snap)
    await arm_channel(node, 0, compare, period, arm=1)
    fire = node.edge_of_local(compare, snap)
    reloaded = compare + period
    word = (reloaded + 100) & 0xFFFFFFFF
    await access_at(node, fire, "CMP0_LO", write=True, data=word)
    expected = (reloaded & ~0xFFFFFFFF) | word
    await node.wait_edge(fire + 5)
    value = await node.read("CMP0_LO") | (await node.read("CMP0_HI") << 32)
    dut._log.info("CMP0 after the LO write in the fire cycle: %#x, expected %#x", value, expected)
    assert value == expected, f"CMP0 {value:#x}, expected {expected:#x} (reload {reloaded:#x}, word {word:#x})"
    second = node.edge_of_local(expected, snap)
    await node.wait_edge(second + 4)
    await node.write("CMP_CTRL", 0)
    rises = probe.rises("pulse", since=fire - 10)
    assert rises == [fire + 1, second + 1], f"pulse rises {rises}, fires expected at {fire} and {second}"

    # Write CMP1_HI in the fire cycle, with a reload that carries into the high word
    period = 0xFFFFFFFF
    compare = node.local_at(node.last_edge() + 400, snap)
    await arm_channel(node, 1, compare, period, arm=2)
    fire = node.edge_of_local(compare, snap)
    reloaded = compare + period
    await access_at(node, fire, "CMP1_HI", write=True, data=5)
    expected = (5 << 32) | (reloaded & 0xFFFFFFFF)
    await node.wait_edge(fire + 5)
    value = await node.read("CMP1_LO") | (await node.read("CMP1_HI") << 32)
    dut._log.info("CMP1 after the HI write in the fire cycle: %#x, expected %#x", value, expected)
    assert value == expected, f"CMP1 {value:#x}, expected {expected:#x} (reload {reloaded:#x})"
    rises = probe.rises("irq", since=fire - 10)
    assert rises[:1] == [fire + 2], f"CMP1 irq at {rises}, fire at {fire}"
    assert await node.read("CMP_CTRL") == 2, "channel 1 disarmed by the HI write"


@cocotb.test(**TIMEOUT)
async def test_cmp_ctrl_meets_fire(dut):
    """A CMP_CTRL write in the fire cycle sets the armed bit to the written value."""
    env, node, probe = await start_env(dut, 203, ppm=-77.0)
    snap = await plain_timebase(node)
    width = 4
    await node.write("PULSE_WIDTH", width)

    # Disarm a periodic channel in its fire cycle
    period = 200
    compare = node.local_at(node.last_edge() + 400, snap)
    await arm_channel(node, 0, compare, period, arm=1)
    fire = node.edge_of_local(compare, snap)
    await access_at(node, fire, "CMP_CTRL", write=True, data=0)
    await node.wait_edge(fire + 2 * period)
    assert await node.read("CMP_CTRL") == 0, "ARM0 not cleared by the write"
    assert await node.read("CMP0_LO") == (compare + period) & 0xFFFFFFFF, "no reload at the fire"
    rises = probe.rises("pulse", since=fire - 10)
    assert rises == [fire + 1], f"pulse rises {rises}, one fire expected at {fire}"
    dut._log.info("periodic channel disarmed in its fire cycle")

    # Keep a one-shot channel armed in its fire cycle, so it fires again in the next cycle
    compare = node.local_at(node.last_edge() + 400, snap)
    await arm_channel(node, 1, compare + (1 << 40), 0)
    await arm_channel(node, 0, compare, 0, arm=1)
    fire = node.edge_of_local(compare, snap)
    await access_at(node, fire, "CMP_CTRL", write=True, data=3)
    await node.wait_edge(fire + 20)
    arm = await node.read("CMP_CTRL")
    high = probe.high("pulse", fire - 5, fire + 15)
    dut._log.info("one-shot kept armed: CMP_CTRL %d, pulse high at %s (fire %d)", arm, high, fire)
    assert arm == 2, f"CMP_CTRL {arm}, expected ARM1 only after the second one-shot fire"
    assert high == list(range(fire + 1, fire + width + 2)), (
        f"pulse high at {high}, expected fires at {fire} and {fire + 1}")


@cocotb.test(**TIMEOUT)
async def test_pop_meets_full_allocation(dut):
    """A pop in the cycle of an allocation into a full queue frees the head first."""
    env, node, probe = await start_env(dut, 204, ppm=12.0)
    await configure_follower(node)
    snap = await node.snapshot()
    outcomes = {}
    for relative in range(-2, 5):
        await clear_irq(node)
        stamps = []
        edge = node.last_edge() + 8
        for index in range(4):
            phase = 5 + 9 * index
            stamps.append(rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY))
            edge = node.rx.send_frame(edge, air_bytes(data_frame(16, index)), phase) + 3
        await node.wait_edge(edge + 6)
        assert not await node.read("IRQ_STATUS") & irq_mask("STAMP_OVERFLOW"), "overflow with four entries"

        # Send a fifth frame with the pop's access phase ending at sfd + relative
        sfd = node.last_edge() + 12
        stamps.append(rx_stamp(node.local_at(sfd, snap), 40, RX_LATENCY))
        last = node.rx.send_frame(sfd, air_bytes(data_frame(16, 9)), 40)
        await access_at(node, sfd + relative, "STAMP_POP", write=True)
        await node.wait_edge(last + 8)
        overflow = bool(await node.read("IRQ_STATUS") & irq_mask("STAMP_OVERFLOW"))
        entries = [stamp for _, stamp in await drain_queue(node)]
        if entries == stamps[1:] and not overflow:
            outcomes[relative] = "pop first"
        elif entries == stamps[2:] and overflow:
            outcomes[relative] = "overflow"
        else:
            outcomes[relative] = f"illegal: overflow {overflow}, queue {[hex(s) for s in entries]}"
        dut._log.info("pop at SFD %+d: %s", relative, outcomes[relative])

    assert not [r for r, o in outcomes.items() if o.startswith("illegal")], f"outcomes {outcomes}"
    assert all(outcomes[r] == "pop first" for r in (-2, -1, 0)), f"overflow with a pop at the SFD: {outcomes}"
    kinds = [outcomes[r] for r in sorted(outcomes)]
    assert kinds == sorted(kinds, key=lambda kind: kind == "overflow"), f"outcomes not monotonic {outcomes}"
    assert kinds[-1] == "overflow", f"no overflow even with a late pop: {outcomes}"


@cocotb.test(**TIMEOUT)
async def test_point_during_fit(dut):
    """Two sync frames back to back: only the newest fit applies, at its own instant."""
    env, node, probe = await start_env(dut, 205, ppm=45.0)
    await configure_follower(node, irq_enable=irq_mask("TIME_STEP", "LOCK"))
    snap = await node.snapshot()
    sender = Sender(node, snap)
    offset = ticks16(Fraction(72_001, 8))
    first = sender.send(offset)
    second = sender.send(offset, sfd_edge=first.last + 1, phase=50)
    dut._log.info("fits due at %d and %d", first.apply, second.apply)

    # Check that the first instant passes without a step
    old = await nt_lo_at(node, first.apply + 2)
    expected = nt_after_step(sender.local(first.apply + 2), 0) & 0xFFFFFFFF
    assert old == expected, f"NT_LO {old:#010x} after the replaced fit's instant, expected {expected:#010x}"
    await check_step_edges(node, sender, second, 0, "newest fit")
    await node.wait_edge(second.apply + 10)
    rises = probe.rises("irq")
    assert rises == [second.apply + 2], f"irq rises {rises}, expected one at {second.apply + 2}"
    current = await read_status(node)
    assert current["LOCKED"] and current["TABLE_POINTS"] == 2, f"STATUS {current}"


@cocotb.test(**TIMEOUT)
async def test_fit_meets_apply(dut):
    """A fit that arrives in the apply cycle of the pending fit: both apply, one after the other."""
    env, node, probe = await start_env(dut, 206, ppm=-60.0, watchdog_cycles=600_000)
    await configure_follower(node, irq_enable=irq_mask("LOCK"))
    snap = await node.snapshot()
    sender = Sender(node, snap)
    state = {"offset": 0, "trial": 0}

    async def trial(distance):
        """Send two points `distance` cycles apart; returns True if the first fit applied."""
        await flush_and_relock(node)
        await clear_irq(node)
        state["trial"] += 1
        old = state["offset"]
        offset = ticks16(2000 * state["trial"]) + 0x2A40
        first = sender.send(offset)
        second = sender.send(offset, sfd_edge=first.last + distance - 30)
        assert second.last - first.last == distance
        seen = await nt_lo_at(node, first.apply + 1)
        stepped = nt_after_step(sender.local(first.apply + 1), offset) & 0xFFFFFFFF
        kept = nt_after_step(sender.local(first.apply + 1), old) & 0xFFFFFFFF
        assert seen in (stepped, kept), f"distance {distance}: NT_LO {seen:#010x} after the first instant"
        await check_step_edges(node, sender, second, offset if seen == stepped else old,
                               f"distance {distance}, second fit")
        await node.wait_edge(second.apply + 8)
        rises = probe.rises("irq", since=first.last)
        assert rises == [second.apply + 2], f"distance {distance}: LOCK irq at {rises}, second fit at {second.apply}"
        state["offset"] = offset
        dut._log.info("points %d cycles apart: first fit %s", distance, "applied" if seen == stepped else "replaced")
        return seen == stepped

    # Bisect the distance at which the second fit arrives in the first fit's apply cycle
    low, high = 60, 3995
    assert not await trial(low), "first fit applied although the second point came 60 cycles later"
    assert await trial(high), "first fit replaced by a fit that must arrive after its instant"
    while high - low > 1:
        middle = (low + high) // 2
        if await trial(middle):
            high = middle
        else:
            low = middle
    dut._log.info("the first fit applies from a distance of %d cycles (fit time about %d cycles)",
                  high, APPLY_LATENCY - 3 - high)
    assert not await trial(low) and await trial(high), "outcome at the boundary not repeatable"


@cocotb.test(**TIMEOUT)
async def test_abort_meets_start(dut):
    """cca_abort in the tx_start cycle wins: no stamp, no radio error, and the retry is stamped."""
    env, node, probe = await start_env(dut, 207, ppm=80.0)
    node.count_events()
    await node.configure(node_id=NODE_ID, template=TEMPLATE, tx_latency=TX_LATENCY,
                         rx_latency=RX_LATENCY, sync_period=32 * UNIT_TICKS,
                         root_timeout=6 * UNIT_TICKS, backoff=(8, 2, 3))
    node.radio.plan(AttemptPlan(abort="with_start"))
    await node.enable(root_eligible=True)
    frame = await env.air.wait_frame(tx=0, timeout_cycles=20_000)
    snap = await node.snapshot()
    aborted, sent = node.radio.attempts[0], frame.attempt
    assert aborted.aborted and sent is node.radio.attempts[1], "abort with tx_start did not end the attempt"
    dut._log.info("abort with tx_start at edge %d, retry started at edge %d", aborted.abort_edge, sent.start_edge)
    assert frame.data[1 + 2] == 1, "the retry is not the same sync"

    counts = await node.event_counts()
    assert counts["CCA_ABORT"] == 1 and counts["TX_DONE"] == 1, f"events {counts}"
    assert counts["RADIO_ERROR"] == 0, "tx_start under an abort counted as a radio error"
    entries = [stamp for is_tx, stamp in await drain_queue(node) if is_tx]
    expected = tx_stamp(node.local_at(sent.start_edge, snap), TX_LATENCY)
    assert entries == [expected], f"TX stamps {[hex(s) for s in entries]}, expected only the retry's {expected:#x}"


@cocotb.test(**TIMEOUT)
async def test_sfd_meets_byte(dut):
    """A byte in the cycle of an SFD belongs to the frame before it."""
    env, node, probe = await start_env(dut, 208, ppm=-5.0)
    node.count_events()
    await configure_follower(node)
    snap = await node.snapshot()

    def stamp(edge, phase):
        return rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)

    # Put the next SFD on the last byte of a good frame
    first = air_bytes(data_frame(18, 1))
    second = air_bytes(data_frame(14, 2))
    start = node.last_edge() + 8
    last = node.rx.send_frame(start, first, 3)
    end = node.rx.send_frame(last, second, 60)
    await node.wait_edge(end + 8)
    entries = [value for _, value in await drain_queue(node)]
    errors = await node.read_field("FCS_ERROR")
    dut._log.info("SFD on the last byte: %d stamps, FCS_ERROR %d", len(entries), errors)
    assert entries == [stamp(start, 3), stamp(last, 60)] and errors == 0, (
        f"stamps {[hex(s) for s in entries]}, FCS_ERROR {errors}")

    # Put the next SFD on the first PSDU byte of a frame, two cycles after its SFD
    start = node.last_edge() + 8
    node.rx.schedule(start, sfd=True, phase=11)
    node.rx.schedule(start + 1, data=first[0], phr=True)
    node.rx.schedule(start + 2, data=first[1])
    end = node.rx.send_frame(start + 2, second, 22)
    await node.wait_edge(end + 8)
    entries = [value for _, value in await drain_queue(node)]
    errors = await node.read_field("FCS_ERROR")
    dut._log.info("SFD on the first PSDU byte: %d stamps, FCS_ERROR %d", len(entries), errors)
    assert entries == [stamp(start + 2, 22)] and errors == 1, (
        f"stamps {[hex(s) for s in entries]}, FCS_ERROR {errors}")

    # Drive a PHR-flagged byte with an SFD and no frame before it
    before = errors
    start = node.last_edge() + 8
    node.rx.schedule(start, data=5, phr=True)
    end = node.rx.send_frame(start, second, 33)
    await node.wait_edge(end + 8)
    entries = [value for _, value in await drain_queue(node)]
    errors = await node.read_field("FCS_ERROR") - before
    dut._log.info("stray PHR with an SFD: %d stamps, FCS_ERROR %d", len(entries), errors)
    assert entries == [stamp(start, 33)] and errors == 0, f"stamps {[hex(s) for s in entries]}, FCS_ERROR {errors}"


@cocotb.test(**TIMEOUT)
async def test_sfd_meets_tx_start(dut):
    """An RX SFD in the tx_start cycle allocates both entries, RX the older, with zero to four ready entries."""
    env, node, probe = await start_env(dut, 209, ppm=-33.0)
    # A whole-tick latency of one puts the TX capture in the cycle of the RX stamp write.
    latency = 64 + 19
    start_delay = 6
    await node.configure(node_id=NODE_ID, template=TEMPLATE, tx_latency=latency,
                         rx_latency=RX_LATENCY, hop_comp=0, sync_period=32 * UNIT_TICKS,
                         root_timeout=6 * UNIT_TICKS, backoff=(8, 2, 3))
    await node.enable(root_eligible=True)
    frame = await env.air.wait_frame(tx=0, timeout_cycles=20_000)
    snap = await plain_timebase(node)
    model = StampQueue()
    tag = 0
    for ready in range(5):
        # Empty the queue and fill it with ready RX entries
        await node.wait_edge(max(node.last_edge(), frame.end_edge) + 8)
        await drain_queue(node)
        await clear_irq(node)
        model.clear()
        edge = node.last_edge() + 8
        for index in range(ready):
            phase = 7 + 11 * index
            model.cycle(rx_alloc=(tag, rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)))
            model.cycle(ready=[(False, tag)])
            tag += 1
            edge = node.rx.send_frame(edge, air_bytes(data_frame(16, index)), phase) + 3
        await node.wait_edge(edge + 6)

        # Put an SFD in the tx_start cycle of the next root sync
        node.radio.plan(AttemptPlan(start_delay=start_delay))
        count = len(node.radio.attempts)
        while len(node.radio.attempts) == count:
            await node.cycles(1)
        attempt = node.radio.attempts[count]
        start = attempt.first_edge + start_delay
        phase = 45
        last = node.rx.send_frame(start, air_bytes(data_frame(16, 8 + ready)), phase)
        frame = await env.air.wait_frame(tx=0, timeout_cycles=200)
        await node.wait_edge(max(last, frame.end_edge) + 8)
        assert frame.attempt is attempt and attempt.start_edge == start, (
            f"tx_start at edge {attempt.start_edge}, SFD at {start}")
        start_local = node.local_at(start, snap)
        events = model.cycle(rx_alloc=(tag, rx_stamp(start_local, phase, RX_LATENCY)),
                             tx_alloc=tx_stamp(start_local, latency))
        model.cycle(ready=[(False, tag), (True, None)])
        tag += 1

        # Check the queue, the overflow bit and the inserted time against the models
        overflow = bool(await node.read("IRQ_STATUS") & irq_mask("STAMP_OVERFLOW"))
        entries = await drain_queue(node)
        expected = [(int(entry.is_tx), entry.stamp) for entry in model.entries]
        dut._log.info("%d ready entries, SFD and tx_start at edge %d: queue %s, overflow %s",
                      ready, start, [(is_tx, hex(stamp)) for is_tx, stamp in entries], overflow)
        assert entries == expected, f"queue {entries}, model {expected}"
        assert overflow == events["overflow"], f"STAMP_OVERFLOW {overflow}, model {events['overflow']}"
        psdu = frame.data[1:]
        fields = SyncFields.from_payload(psdu[TEMPLATE.length: TEMPLATE.length + 17])
        capture = tx_capture_local(start_local, latency)
        wanted = inserted_time(tx_time((capture << 16) & AIR_MASK, latency), 0)
        assert fields.time == wanted, f"time field {fields.time:#x}, expected {wanted:#x}"


@cocotb.test(**TIMEOUT)
async def test_step_meets_arm(dut):
    """A CMP_CTRL arm write in the step cycle leaves both channels disarmed."""
    env, node, probe = await start_env(dut, 209, ppm=150.0)
    await configure_follower(node)
    snap = await node.snapshot()
    sender = Sender(node, snap)
    offset = ticks16(Fraction(-90_001, 2))
    far = 1 << 46
    await arm_channel(node, 0, far)
    await arm_channel(node, 1, far)
    outcomes = {}
    for relative in (-1, 0, 1):
        await node.relock()
        point = sender.send(offset)
        await access_at(node, point.apply + relative, "CMP_CTRL", write=True, data=3)
        await node.wait_edge(point.apply + 10)
        outcomes[relative] = await node.read("CMP_CTRL")
        dut._log.info("arm write at step %+d: CMP_CTRL %d", relative, outcomes[relative])
        await node.write("CMP_CTRL", 0)
    expected = {-1: 0, 0: 0, 1: 3}
    assert outcomes == expected, f"CMP_CTRL by write cycle {outcomes}, expected {expected}"


# Interrupts
async def check_source(node, name):
    """Check a raised status bit on tsu_host_irq with its enable clear and set."""
    bit = irq_mask(name)
    await node.write("IRQ_ENABLE", 0)
    status = await node.read("IRQ_STATUS")
    assert status & bit, f"{name} not raised (IRQ_STATUS {status:#x})"
    await node.cycles(2)
    assert not node.irq_value, f"irq high with {name} set and IRQ_ENABLE clear"
    await node.write("IRQ_ENABLE", bit)
    await node.cycles(2)
    assert node.irq_value, f"irq low with {name} set and enabled"
    await node.write("IRQ_STATUS", bit)
    await node.cycles(2)
    assert not node.irq_value, f"irq high after {name} was cleared"
    await node.write("IRQ_ENABLE", 0)
    node.log.info("interrupt %s checked", name)


@cocotb.test(**TIMEOUT)
async def test_every_interrupt(dut):
    """Every interrupt source reaches tsu_host_irq only while enabled."""
    env, node, probe = await start_env(dut, 210, ppm=25.0)
    await configure_follower(node)
    snap = await node.snapshot()
    await clear_irq(node)

    # Fill the stamp queue
    edge = node.rx.send_frame(node.last_edge() + 8, air_bytes(data_frame(12)), 7)
    await node.wait_edge(edge + 6)
    await check_source(node, "STAMP_READY")
    edge = node.last_edge() + 5
    for index in range(4):
        edge = node.rx.send_frame(edge + 3, air_bytes(data_frame(12, index)), 7)
    await node.wait_edge(edge + 6)
    await check_source(node, "STAMP_OVERFLOW")
    await drain_queue(node)

    # Adopt a root, step, then lock
    sender = Sender(node, snap)
    offset = ticks16(3001)
    point = sender.send(offset)
    await node.wait_edge(point.last + 8)
    await check_source(node, "SYNC_ACCEPT")
    await check_source(node, "ROOT_CHANGE")
    await node.wait_edge(point.apply + 6)
    await check_source(node, "TIME_STEP")
    point = sender.send(offset)
    await node.wait_edge(point.apply + 6)
    await check_source(node, "LOCK")

    # Fire both compare channels
    now = (await node.snapshot()).nt >> 16
    await arm_channel(node, 0, now + 300)
    await arm_channel(node, 1, now + 320, arm=3)
    await node.cycles(400)
    await check_source(node, "CMP0")
    await check_source(node, "CMP1")

    # Adopt a lower root 300 ticks away, then imply a rate of 1000 ppm
    lower = Sender(node, snap, root=0x0003, address=0x0103)
    point = lower.send(offset + ticks16(300))
    await node.wait_edge(point.apply + 6)
    await check_source(node, "PHASE_ALARM")
    assert not await node.read("IRQ_STATUS") & irq_mask("FIT_DROP"), "fit dropped before the rate step"
    await node.cycles(4000)
    distance = lower.local(node.last_edge() + 6) - lower.local(point.sfd)
    point = lower.send(offset + ticks16(300) + ticks16(Fraction(distance, 1000)))
    await node.wait_edge(point.apply + 6)
    await check_source(node, "FIT_DROP")
    await node.cycles(APPLY_LATENCY)
    assert not await node.read("IRQ_STATUS") & irq_mask("FIT_DROP"), "a second fit was dropped"

    # Abort root syncs past MAX_RETRIES
    await node.disable()
    await node.configure(root_timeout=6 * UNIT_TICKS, sync_period=80 * UNIT_TICKS, backoff=(8, 2, 1))
    for _ in range(2):
        node.radio.plan(AttemptPlan(abort="first_byte"))
    await node.enable(root_eligible=True)
    while len(node.radio.attempts) < 2:
        await node.cycles(50)
    await node.cycles(200)
    await check_source(node, "TX_FAIL")


# Reset and mode changes
async def check_reset_values(node, what):
    for name, reg in REGISTERS.items():
        if name in ("NT_LO", "NT_HI", "LOCAL_LO", "LOCAL_HI") or reg.access == "WO":
            continue
        value = await node.read(name)
        assert value == reg.reset, f"after reset {what}: {name} reads {value:#x}, reset value {reg.reset:#x}"


async def check_no_stale_fit(node, until_edge, what):
    """Network time stays equal to local time past the instant of a fit lost in reset."""
    await node.wait_edge(until_edge)
    snap = await plain_timebase(node)
    status = await node.read("STATUS")
    assert status == 0 and await node.read("IRQ_STATUS") == 0, f"{what}: STATUS {status:#x}"
    assert not node.irq_value
    node.log.info("%s: no stale fit at edge %d", what, snap.edge)


@cocotb.test(**TIMEOUT)
async def test_reset_during_fit(dut):
    """Reset while a fit runs and while it is pending in the timebase."""
    env, node, probe = await start_env(dut, 211, ppm=-110.0)
    for phase, delay in (("running", 20), ("pending", APPLY_LATENCY - 120)):
        await configure_follower(node, irq_enable=ALL_IRQ)
        snap = await node.snapshot()
        sender = Sender(node, snap)
        point = sender.send(ticks16(40_000))
        await node.wait_edge(point.last + delay)
        dut._log.info("reset with the fit %s", phase)
        await node.reset()
        await check_reset_values(node, phase)
        await check_no_stale_fit(node, point.apply + 50, phase)
        assert not node.radio.attempts, "TX after reset"


@cocotb.test(**TIMEOUT)
async def test_reset_during_relay_backoff(dut):
    """Reset while a relay waits out its backoff: nothing goes out afterwards."""
    env, node, probe = await start_env(dut, 212, ppm=66.0)

    # Pick a node ID whose first draws are all nonzero
    unit, exponent = 600, 4
    node_id = next(value for value in range(0x41, 0x400) if all(draws(value, exponent, 5)))
    await configure_follower(node, enable=False, node_id=node_id, backoff=(unit, exponent, 3))
    await node.enable()
    snap = await node.snapshot()
    sender = Sender(node, snap)
    offset = ticks16(-7777)
    sender.send(offset, hop=0)
    await node.wait_edge(node.last_edge() + APPLY_LATENCY + 100)
    point = sender.send(offset, hop=0)
    await node.wait_edge(point.apply + 30)
    current = await read_status(node)
    assert current["LOCKED"] and current["IN_SYNC"], f"not in sync before the reset: {current}"
    assert not node.radio.attempts, "relay offered before the smallest backoff"
    dut._log.info("node %#x: reset in the relay backoff", node_id)
    await node.reset()
    await check_reset_values(node, "in the relay backoff")
    await node.cycles(((1 << exponent) - 1) * unit + 2000)
    assert not node.radio.attempts, "relay went out after reset"
    await check_no_stale_fit(node, node.last_edge() + 2, "after the backoff window")


@cocotb.test(**TIMEOUT)
async def test_enable_toggle_mid_traffic(dut):
    """Enable cleared and set with a fit pending: unsynced, flushed, timebase runs on with its lock."""
    env, node, probe = await start_env(dut, 213, ppm=-33.0)
    await configure_follower(node)
    snap = await node.snapshot()
    sender = Sender(node, snap)
    base = ticks16(12_345)
    first_sfd = None

    def offset_at(point_edge, extra=0):
        # Place the points on a line 20 ppm steep
        elapsed = sender.local(point_edge) - sender.local(first_sfd)
        return base + ticks16(Fraction(elapsed * 20, 1_000_000)) + extra

    # Lock on three points with a rate
    for index in range(3):
        sfd = node.last_edge() + 8
        first_sfd = sfd if first_sfd is None else first_sfd
        point = sender.send(offset_at(sfd), sfd_edge=sfd)
        await node.wait_edge(point.apply + 600)
    await node.cycles(5000)
    rate = await node.read("RATE")
    phase_err = await node.read("PHASE_ERR")
    assert (await read_status(node))["LOCKED"] and rate, f"not locked with a rate (RATE {rate:#x})"
    await arm_channel(node, 0, (1 << 46), arm=3)
    await arm_channel(node, 1, (1 << 46) + 5)
    await node.write("CMP_CTRL", 3)

    # Send a point off the line and a data frame, then toggle enable before the fit applies
    sfd = node.last_edge() + 8
    point = sender.send(offset_at(sfd, ticks16(3)), sfd_edge=sfd)
    node.rx.send_frame(point.last + 2, air_bytes(data_frame(12)), 9)
    await node.wait_edge(point.last + 100)
    await clear_irq(node)
    assert (await read_head(node))[0], "no stamp queued before the disable"
    before = await node.snapshot()
    await node.disable()
    await node.enable()
    current = await read_status(node)
    dut._log.info("after the enable toggle: %s", current)
    assert current["ROLE"] == 0 and current["TABLE_POINTS"] == 0 and current["LOCKED"], f"STATUS {current}"
    assert not (await read_head(node))[0], "stamp queue not cleared"
    assert await node.read("IRQ_STATUS") & irq_mask("ROOT_CHANGE"), "no ROOT_CHANGE for the new epoch"

    # Check that the pending fit never applies and the timebase runs on
    await node.wait_edge(point.apply + 5000)
    after = await node.snapshot()
    assert await node.read("RATE") == rate, "rate changed after the toggle"
    assert await node.read("PHASE_ERR") == phase_err, "the dropped fit applied"
    assert await node.read("CMP_CTRL") == 3, "compare channels changed by the toggle"
    assert (await read_status(node))["LOCKED"], "lock lost by the toggle"
    elapsed = after.edge - before.edge
    expected = Fraction(elapsed) * (1 + Fraction(signed32(rate), 1 << 40))
    advance = Fraction((after.nt - before.nt) & AIR_MASK, 1 << 16)
    dut._log.info("network time advanced %.4f ticks in %d cycles, rate predicts %.4f",
                  float(advance), elapsed, float(expected))
    assert abs(advance - expected) < 2, "network time disturbed by the toggle"


@cocotb.test(**TIMEOUT)
async def test_relock_during_fit(dut):
    """A relock while a fit is computed makes that fit step, disarm the channels and lock again."""
    env, node, probe = await start_env(dut, 214, ppm=101.0)
    await configure_follower(node, irq_enable=irq_mask("TIME_STEP"))
    snap = await node.snapshot()
    sender = Sender(node, snap)
    offset = ticks16(Fraction(-3_141_592, 64))
    for _ in range(2):
        point = sender.send(offset)
        await node.wait_edge(point.apply + 10)
    assert (await read_status(node))["LOCKED"]
    await arm_channel(node, 0, 1 << 46)
    await arm_channel(node, 1, 1 << 46, arm=3)
    await clear_irq(node)

    point = sender.send(offset)
    await node.wait_edge(point.last + 150)
    await node.relock()
    assert not (await read_status(node))["LOCKED"], "relock did not clear lock"
    await check_step_edges(node, sender, point, offset, "relocked fit")
    await node.wait_edge(point.apply + 10)
    status = await node.read("IRQ_STATUS")
    assert status & irq_mask("TIME_STEP", "LOCK") == irq_mask("TIME_STEP", "LOCK"), f"IRQ_STATUS {status:#x}"
    rises = probe.rises("irq", since=point.last)
    assert rises == [point.apply + 2], f"TIME_STEP irq at {rises}, apply {point.apply}"
    assert await node.read("CMP_CTRL") == 0, "step left a channel armed"
    assert (await read_status(node))["LOCKED"], "relocked fit with three points did not lock"


# Compare channels and pulse
@cocotb.test(**TIMEOUT)
async def test_compare_nearest_edge(dut):
    """A channel fires at the edge nearest to C for network-time fractions 0.3, 0.5 and 0.7."""
    env, node, probe = await start_env(dut, 215, ppm=-180.0)
    await configure_follower(node, irq_enable=irq_mask("CMP0"), PULSE_WIDTH=2)
    snap = await node.snapshot()
    sender = Sender(node, snap)
    for index, fraction in enumerate((Fraction(3, 10), Fraction(1, 2), Fraction(7, 10))):
        await flush_and_relock(node)
        offset = ticks16(1000 * (index + 1)) + ticks16(fraction)
        point = sender.send(offset)
        await node.wait_edge(point.apply + 10)
        current = await node.snapshot()
        assert current.nt == nt_after_step(current.local, offset), f"NT {current.nt:#x} after the step"
        await clear_irq(node)

        compare = (current.nt >> 16) + 300
        fire = first_fire(node, snap, offset, compare, current.edge)
        nt_fire = Fraction(nt_after_step(sender.local(fire), offset), 1 << 16)
        assert abs(nt_fire - compare) <= Fraction(1, 2), "model fire edge not the nearest"
        await arm_channel(node, 0, compare, arm=1)
        await node.wait_edge(fire + 10)
        pulses = probe.rises("pulse", since=current.edge)
        irqs = probe.rises("irq", since=current.edge)
        dut._log.info("fraction %s: NT at the fire edge %.4f, C %d, pulse at %s, irq at %s (fire %d)",
                      fraction, float(nt_fire), compare, pulses, irqs, fire)
        assert pulses == [fire + 1], f"fraction {fraction}: pulse rises {pulses}, fire edge {fire}"
        assert irqs[:1] == [fire + 2], f"fraction {fraction}: CMP0 irq {irqs}, fire edge {fire}"
        assert await node.read("CMP_CTRL") == 0, "one-shot channel still armed"
        assert await node.read("CMP0_LO") == compare & 0xFFFFFFFF, "one-shot value reloaded"


@cocotb.test(**TIMEOUT)
async def test_compare_period_and_pulse(dut):
    """Period reload, pulse width, restart while high, width zero and a one-shot on channel 1."""
    env, node, probe = await start_env(dut, 216, ppm=7.0)
    snap = await plain_timebase(node)

    async def run(width, period, fires):
        await node.write("PULSE_WIDTH", width)
        compare = node.local_at(node.last_edge() + 300, snap)
        await arm_channel(node, 0, compare, period, arm=1)
        edges = [node.edge_of_local(compare + k * period, snap) for k in range(fires)]
        await access_at(node, edges[-1] + period // 2, "CMP_CTRL", write=True, data=0)
        await node.wait_edge(edges[-1] + width + period + 10)
        window = (edges[0] - 20, edges[-1] + width + period + 5)
        high = probe.high("pulse", *window)
        expected = [edge for edge in range(*window) if any(f < edge <= f + width for f in edges)]
        dut._log.info("width %d, period %d: %d fires from edge %d, pulse high %d cycles",
                      width, period, fires, edges[0], len(high))
        assert high == expected, f"width {width} period {period}: pulse {high}, expected {expected}"
        value = await node.read("CMP0_LO")
        assert value == (compare + fires * period) & 0xFFFFFFFF, f"CMP0_LO {value:#x} after {fires} reloads"

    # Run separate pulses, restarts while high and width zero
    await run(5, 50, 4)
    await run(30, 20, 5)
    await clear_irq(node)
    await run(0, 40, 3)
    assert await node.read("IRQ_STATUS") & irq_mask("CMP0"), "width zero stopped the fire"

    # Fire a one-shot on channel 1, which leaves the pulse alone
    await node.write("PULSE_WIDTH", 4)
    await clear_irq(node)
    compare = node.local_at(node.last_edge() + 300, snap)
    await arm_channel(node, 1, compare, 0, arm=2)
    fire = node.edge_of_local(compare, snap)
    await node.wait_edge(fire + 10)
    assert await node.read("IRQ_STATUS") == irq_mask("CMP1"), "CMP1 not raised alone"
    assert await node.read("CMP_CTRL") == 0, "one-shot channel 1 still armed"
    assert await node.read("CMP1_LO") == compare & 0xFFFFFFFF, "one-shot value reloaded"
    assert not probe.high("pulse", fire - 5, fire + 8), "channel 1 drove the pulse"


@cocotb.test(**TIMEOUT)
async def test_cmp_ctrl_select(dut):
    """A CMP_CTRL write with a SELECT bit changes only the selected channel, one with none sets both."""
    env, node, probe = await start_env(dut, 217, ppm=-41.0)
    snap = await plain_timebase(node)
    width = 3
    period = 250
    select0, select1 = place("SELECT0", 1), place("SELECT1", 1)
    cmp1 = irq_mask("CMP1")
    await node.write("PULSE_WIDTH", width)

    def fires(first, since, until):
        """Fire edges of a periodic channel 0 started at first, after since and up to until."""
        edges = []
        for k in range(1 << 16):
            edge = node.edge_of_local(first + k * period, snap)
            if edge > until:
                return edges
            if edge > since:
                edges.append(edge)
        raise AssertionError("fire window too long")

    # Arm a periodic channel 0 and a one-shot channel 1 with one write, and let channel 1 fire
    start = node.local_at(node.last_edge() + 400, snap)
    one_shot = start + 2 * period + 100
    await arm_channel(node, 0, start, period)
    await arm_channel(node, 1, one_shot, 0, arm=3)
    await node.wait_edge(node.edge_of_local(one_shot, snap) + 10)
    armed = await node.read("CMP_CTRL")
    assert armed == 1, f"CMP_CTRL {armed} after the one-shot fire, expected ARM0 only"
    assert await node.read("IRQ_STATUS") & cmp1, "channel 1 did not fire"
    await clear_irq(node, cmp1)

    # Write channel 0 alone, so the one-shot that fired stays disarmed
    await node.write("CMP_CTRL", select0 | 1)
    await node.cycles(20)
    armed = await node.read("CMP_CTRL")
    dut._log.info("SELECT0 write after the one-shot fire: CMP_CTRL %d", armed)
    assert armed == 1, f"CMP_CTRL {armed} after a SELECT0 write, expected ARM0 only"
    assert not await node.read("IRQ_STATUS") & cmp1, "the SELECT0 write armed channel 1 again"

    # Arm channel 1 alone, then disarm it alone while channel 0 runs
    later = node.local_at(node.last_edge() + 3 * period, snap)
    await arm_channel(node, 1, later, 0)
    mark = node.last_edge()
    await node.write("CMP_CTRL", select1 | 2)
    armed = await node.read("CMP_CTRL")
    assert armed == 3, f"CMP_CTRL {armed} after a SELECT1 arm write, expected both armed"
    await node.write("CMP_CTRL", select1)
    armed = await node.read("CMP_CTRL")
    assert armed == 1, f"CMP_CTRL {armed} after a SELECT1 disarm write, expected ARM0 only"
    end = node.edge_of_local(later, snap) + period
    await node.wait_edge(end + 10)
    assert not await node.read("IRQ_STATUS") & cmp1, "channel 1 fired after the SELECT1 disarm write"
    expected = [edge + 1 for edge in fires(start, mark, end)]
    rises = [edge for edge in probe.rises("pulse", since=mark + 1) if edge <= end + 1]
    dut._log.info("channel 0 pulses while channel 1 was written alone: %s", rises)
    assert expected and rises == expected, f"pulse rises {rises}, channel 0 fires expected at {expected}"

    # Disarm both with both SELECT bits
    await node.write("CMP_CTRL", select0 | select1)
    armed = await node.read("CMP_CTRL")
    assert armed == 0, f"CMP_CTRL {armed} after a write selecting both, expected none armed"

    # Arm channel 1 alone in the fire cycle of a one-shot channel 0, which the fire still disarms
    compare = node.local_at(node.last_edge() + 400, snap)
    await arm_channel(node, 1, compare + (1 << 40), 0)
    await arm_channel(node, 0, compare, 0, arm=select0 | 1)
    fire = node.edge_of_local(compare, snap)
    await access_at(node, fire, "CMP_CTRL", write=True, data=select1 | 2)
    await node.wait_edge(fire + 20)
    armed = await node.read("CMP_CTRL")
    high = probe.high("pulse", fire - 5, fire + 15)
    dut._log.info("SELECT1 write in channel 0's fire cycle: CMP_CTRL %d, pulse high at %s (fire %d)",
                  armed, high, fire)
    assert armed == 2, f"CMP_CTRL {armed}, expected ARM1 only after channel 0's one-shot fire"
    assert high == list(range(fire + 1, fire + width + 1)), f"pulse high at {high}, one fire expected at {fire}"

    # Write both ARM bits without SELECT, which arms the fired one-shot again so it fires at once
    write = node.last_edge() + 10
    await access_at(node, write, "CMP_CTRL", write=True, data=3)
    await node.wait_edge(write + 20)
    armed = await node.read("CMP_CTRL")
    rises = probe.rises("pulse", since=write - 5)
    dut._log.info("write of 3 without SELECT: CMP_CTRL %d, pulse rises %s (write %d)", armed, rises, write)
    assert rises == [write + 2], f"pulse rises {rises}, a fire expected in the cycle after the write {write}"
    assert armed == 2, f"CMP_CTRL {armed}, expected ARM1 only after the one-shot fired again"

    # Write 1 without SELECT, which sets ARM0 and clears ARM1
    write = node.last_edge() + 10
    await access_at(node, write, "CMP_CTRL", write=True, data=1)
    await node.wait_edge(write + 20)
    armed = await node.read("CMP_CTRL")
    rises = probe.rises("pulse", since=write - 5)
    assert rises == [write + 2], f"pulse rises {rises}, a fire expected in the cycle after the write {write}"
    assert armed == 0, f"CMP_CTRL {armed} after a write of 1 without SELECT, expected none armed"
