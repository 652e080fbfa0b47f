"""Radio-side cocotb tests of cty_tsu."""

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db

from dv.model.crc import fcs_ok
from dv.model.frames import SyncFields, Template, air_bytes, build_sync_psdu, corrupt, with_fcs
from dv.model.regmap import BY_OFFSET, EVENTS, REGISTERS, WORD_SPACE, check_header, field, irq_mask, place
from dv.model.stampq import StampQueue
from dv.model.timing import (
    AIR_MASK,
    LOCAL_MASK,
    STAMP_MASK,
    inserted_correction,
    inserted_time,
    rx_stamp,
    tx_capture_local,
    tx_stamp,
    tx_time,
)
from dv.tb.env import AttemptPlan, TsuEnv

TEMPLATE = Template.default()
RX_LATENCY = 130
TX_LATENCY = 200
HOP_COMP = 77
NODE_ID = 0x21
TIMEOUT = {"timeout_time": 20, "timeout_unit": "ms"}


# Coverage
@CoverPoint("radio.abort_phase", xf=lambda phase: phase,
            bins=["first_byte", "mid_header", "time_field", "capture", "with_start", "after_capture"])
def cover_abort(phase):
    pass


@CoverPoint("radio.frame_kind", xf=lambda kind: kind,
            bins=["sync", "other", "fcs_error", "truncated", "short", "hop_limit", "abandoned"])
def cover_frame(kind):
    pass


@CoverPoint("radio.queue_occupancy", xf=lambda count: count, bins=[0, 1, 2, 3, 4])
def cover_queue(count):
    pass


def report_coverage(dut):
    coverage_db.report_coverage(dut._log.info, bins=True)
    coverage_db.export_to_yaml("coverage.yml")


# Setup helpers
async def start_env(dut, seed, ppm=None, nodes=None):
    rng = random.Random(seed)
    count = nodes or (len(ppm) if ppm else 1)
    ppm = ppm if ppm is not None else [rng.uniform(-200, 200) for _ in range(count)]
    env = TsuEnv(dut, nodes=count, ppm=ppm, seed=seed, watchdog_cycles=400_000)
    await env.start()
    dut._log.info("clocks at %s ppm", ", ".join(f"{value:+.1f}" for value in ppm))
    return env


async def configure_rx(node, enable=True):
    await node.configure(node_id=NODE_ID, template=TEMPLATE, tx_latency=TX_LATENCY,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP)
    if enable:
        await node.enable()


async def configure_root(node, tx_latency=TX_LATENCY, sync_period=4000, retries=3):
    await node.configure(node_id=NODE_ID, template=TEMPLATE, tx_latency=tx_latency,
                         rx_latency=RX_LATENCY, hop_comp=HOP_COMP, sync_period=sync_period,
                         root_timeout=1500, backoff=(8, 2, retries))
    await node.enable(root_eligible=True)


def data_frame(rng, length=None):
    """PSDU of a data frame that is not a sync frame."""
    length = length or rng.randrange(4, 40)
    if length == TEMPLATE.sync_length():
        length += 1
    body = bytes([0x41, 0x88]) + bytes(rng.randrange(256) for _ in range(length - 4))
    return with_fcs(body)


def sync_frame(root=0x05, seq=1, hop=1, time=0x1234_0000, corr=0):
    return build_sync_psdu(TEMPLATE, SyncFields(root=root, seq=seq, hop=hop, time=time, corr=corr))


async def read_head(node):
    low = await node.read("STAMP_LO")
    high = await node.read("STAMP_HI")
    stamp = (field(high, "STAMP_HI_BITS") << 32) | low
    return field(high, "STAMP_VALID"), field(high, "STAMP_TX"), field(high, "STAMP_TAG"), stamp


async def drain_queue(node):
    """Pop every ready entry; returns (is_tx, tag, stamp) in pop order."""
    entries = []
    while True:
        valid, is_tx, tag, stamp = await read_head(node)
        if not valid:
            return entries
        entries.append((is_tx, tag, stamp))
        await node.write("STAMP_POP", 0)


async def expect_events(node, what, *names):
    """Check that exactly the named event bits are set, then clear them."""
    status = await node.read("IRQ_STATUS")
    events = irq_mask(*EVENTS)
    seen = [name for name in EVENTS if status & irq_mask(name)]
    assert status & events == irq_mask(*names), f"{what}: event bits {seen}, expected {list(names)}"
    await node.write("IRQ_STATUS", events)


def sfd_ahead(node, rng, cycles=30):
    """A random SFD instant on air some cycles ahead of the node's clock."""
    return node.edge_time(node.last_edge() + cycles) + rng.randrange(node.tick_fs)


def check_rx_stamp(node, snap, stamp, sfd_edge, phase, sfd_fs):
    """Check a stamp by the stamp rule and against the physical SFD instant."""
    local = node.local_at(sfd_edge, snap)
    expected = rx_stamp(local, phase, RX_LATENCY)
    assert stamp == expected, f"stamp {stamp:#x}, expected {expected:#x} (local {local:#x}, p {phase})"
    ticks = ((stamp - snap.local * 64 + (1 << 53)) & STAMP_MASK) - (1 << 53)
    physical = node.edge_time(snap.edge) + ticks * node.tick_fs / 64
    # A phase that rounds to 64 is reported as 63, so it may be off by up to 1/64 tick.
    limit = node.tick_fs / (64 if phase == 63 else 128) + 2
    error = abs(physical - sfd_fs)
    assert error <= limit, f"stamp is {error:.0f} fs off the SFD on air"


async def wait_frame_end(node, last_edge, extra=6):
    await node.wait_edge(last_edge + extra)


# Registers
@cocotb.test(**TIMEOUT)
async def test_reset_values(dut):
    """Every register reads its reset value, RW fields hold exactly their bits."""
    env = await start_env(dut, 11)
    node = env.nodes[0]
    problems = check_header()
    assert not problems, f"register header disagrees: {problems}"

    dut._log.info("checking reset values")
    for name, reg in REGISTERS.items():
        if name == "NT_LO" or reg.access == "WO":
            continue
        value = await node.read(name)
        assert value == reg.reset, f"{name} reads {value:#x}, reset value {reg.reset:#x}"

    identification = await node.read("ID")
    assert (field(identification, "DEVICE"), field(identification, "MAJOR")) == (0x4354, 2)

    dut._log.info("checking writable bits")
    # park both compare values half a wrap away so that arming does not fire
    for name in ("CMP0_HI", "CMP1_HI"):
        await node.write(name, 0x8000)
    for name, reg in REGISTERS.items():
        if reg.access != "RW" or name in ("CTRL", "CMP0_HI", "CMP1_HI"):
            continue
        await node.write(name, 0xFFFFFFFF)
        value = await node.read(name)
        assert value == reg.writable, f"{name} holds {value:#x} after all ones, expected {reg.writable:#x}"
        await node.write(name, reg.reset)
    for name in ("CMP0_HI", "CMP1_HI"):
        assert await node.read(name) == 0x8000
        await node.write(name, 0)

    dut._log.info("checking CTRL fields with ENABLE clear")
    await node.write("CTRL", 0xFFFFFFFE)
    value = await node.read("CTRL")
    assert value == 0xFFFF0002, f"CTRL holds {value:#x}, expected NODE_ID, ROOT_ELIGIBLE and a RELOCK that reads 0"
    await node.write("CTRL", 0)

    dut._log.info("checking read-only and write-only registers")
    for name in ("ID", "STATUS", "RATE", "PHASE_ERR", "LAST_HOP", "LAST_CORR", "STAMP_LO", "STAMP_HI"):
        await node.write_raw(REGISTERS[name].offset, 0xFFFFFFFF)
        assert await node.read(name) == REGISTERS[name].reset, f"{name} changed by a write"
    for name in ("PRESET_HI", "STAMP_POP"):
        assert await node.read(name) == 0, f"write-only {name} does not read zero"
    assert await node.read("CTRL") == 0


@cocotb.test(**TIMEOUT)
async def test_unmapped_pslverr(dut):
    """Unmapped addresses give PSLVERR and read zero; mapped ones never do."""
    env = await start_env(dut, 12)
    node = env.nodes[0]
    rng = random.Random(12)

    # park both compare values half a wrap away so that an aliased arm would not fire
    for name in ("CMP0_HI", "CMP1_HI"):
        await node.write(name, 0x8000)
    before = {name: await node.read(name) for name, reg in REGISTERS.items() if reg.access == "RW"}
    snap = await node.snapshot()

    dut._log.info("words past the map")
    unmapped = [offset for offset in range(0, WORD_SPACE, 4) if offset not in BY_OFFSET]
    assert unmapped[0] == 0x0A0 and len(unmapped) == 24
    for offset in unmapped:
        value = await node.read_raw(offset, error_expected=True)
        assert value == 0, f"unmapped {offset:#05x} reads {value:#x}"
        await node.write_raw(offset, 0xFFFFFFFF, error_expected=True)

    dut._log.info("listed words with PADDR[11:8] set")
    aliases = [(high << 8) | reg.offset for reg in REGISTERS.values() for high in (1, 8, 15)]
    aliases += [rng.randrange(0x100, 0x1000) & ~3 for _ in range(24)]
    for address in aliases:
        value = await node.read_raw(address, error_expected=True)
        assert value == 0, f"aliased {address:#05x} reads {value:#x}"
        await node.write_raw(address, 0xFFFFFFFF, error_expected=True)
    after = {name: await node.read(name) for name in before}
    changed = {name: hex(value) for name, value in after.items() if value != before[name]}
    assert not changed, f"errored writes changed {changed}"
    later = await node.snapshot()
    assert later.local == (snap.local + later.edge - snap.edge) & LOCAL_MASK, "an errored write loaded the counter"
    assert await node.read("IRQ_STATUS") == 0 and await node.read("STATUS") == 0
    assert (await read_head(node))[0] == 0

    dut._log.info("low address bits are ignored")
    assert await node.read_raw(0x003) == REGISTERS["ID"].reset
    await node.write_raw(0x006, place("NODE_ID", 0x1234))
    assert await node.read("NODE_ID") == 0x1234
    await node.write_raw(0x093, 0x2)
    assert await node.read("CMP_CTRL") == 0x2
    await node.write("CMP_CTRL", 0)
    for name, reg in REGISTERS.items():
        await node.read_raw(reg.offset)


@cocotb.test(**TIMEOUT)
async def test_w1c_collision(dut):
    """IRQ_STATUS W1C clears, a W1C in the cycle the bit is set again loses, irq follows enable."""
    env = await start_env(dut, 13, ppm=[17.0])
    node = env.nodes[0]
    period = 64
    snap = await node.snapshot()
    offset = (snap.nt >> 16) - snap.local
    assert snap.nt & 0xFFFF == 0
    first = (snap.local + 400 + offset) & LOCAL_MASK
    await node.write("CMP0_LO", first & 0xFFFFFFFF)
    await node.write("CMP0_HI", first >> 32)
    await node.write("CMP0_PERIOD", period)
    await node.write("CMP_CTRL", 1)

    # fire at the edge whose network time reaches the compare value
    fire_edge = node.edge_of_local((first - offset) & LOCAL_MASK, snap)
    bit = irq_mask("CMP0")
    await node.wait_edge(fire_edge + 8)
    status = await node.read("IRQ_STATUS")
    assert status & bit, "CMP0 not raised"
    assert not node.irq_value, "irq high with IRQ_ENABLE clear"

    dut._log.info("sweeping the W1C around a fire")
    outcomes = {}
    for cycle_offset in range(-2, 4):
        fire_edge += period * 2
        await node.wait_edge(fire_edge - 12)
        await node.apb_direct(REGISTERS["IRQ_STATUS"].offset, write=True, data=bit)
        # the write's access phase ends at edge fire_edge + cycle_offset
        await node.wait_edge(fire_edge + cycle_offset - 2)
        await node.apb_direct(REGISTERS["IRQ_STATUS"].offset, write=True, data=bit)
        await node.wait_edge(fire_edge + 10)
        outcomes[cycle_offset] = (await node.read("IRQ_STATUS")) & bit
        dut._log.info("W1C access ending at fire edge %+d leaves CMP0 %s", cycle_offset, bool(outcomes[cycle_offset]))
    # the fire is in the cycle ending at fire_edge, the bit is set in the next cycle
    expected = {-2: bit, -1: bit, 0: bit, 1: bit, 2: 0, 3: 0}
    assert outcomes == expected, f"W1C outcomes {outcomes}, expected {expected}"

    dut._log.info("checking the interrupt line")
    await node.write("IRQ_ENABLE", bit)
    await node.cycles(period + 3)
    assert node.irq_value
    await node.write("CMP_CTRL", 0)
    await node.write("IRQ_STATUS", bit)
    await node.cycles(3)
    assert not node.irq_value


# RX stamping
@cocotb.test(**TIMEOUT)
async def test_rx_stamp_phase(dut):
    """RX stamps follow N*64 - p - L_rx and the physical SFD instant."""
    env = await start_env(dut, 21)
    node = env.nodes[0]
    rng = random.Random(21)
    await configure_rx(node)
    await node.write("IRQ_ENABLE", irq_mask("STAMP_READY"))
    snap = await node.snapshot()
    tags = []
    for count in range(16):
        sfd_fs = sfd_ahead(node, rng)
        psdu = data_frame(rng)
        sfd_edge, phase, last = env.air.inject(node, air_bytes(psdu), sfd_fs)
        await wait_frame_end(node, last)
        valid, is_tx, tag, stamp = await read_head(node)
        assert valid and not is_tx, "no RX stamp after a good frame"
        check_rx_stamp(node, snap, stamp, sfd_edge, phase, sfd_fs)
        assert node.irq_value, "STAMP_READY not on the interrupt line"
        await node.write("STAMP_POP", 0)
        await node.write("IRQ_STATUS", irq_mask("STAMP_READY"))
        tags.append(tag)
        cover_frame("other")
        dut._log.info("frame %d: p %d stamp %#x tag %d", count, phase, stamp, tag)
    assert all((b - a) % 16 == 1 for a, b in zip(tags, tags[1:])), f"tags {tags} not consecutive"
    assert (await read_head(node))[0] == 0
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_rx_phase_extremes(dut):
    """Phase words 0 and 63 and the edge convention, from directed SFD edges."""
    env = await start_env(dut, 22, ppm=[-150.0])
    node = env.nodes[0]
    rng = random.Random(22)
    await configure_rx(node)
    snap = await node.snapshot()
    for phase in (0, 1, 31, 62, 63):
        edge = node.last_edge() + 10
        # PHR bit 7 is not part of the length
        last = node.rx.send_frame(edge, air_bytes(data_frame(rng), phr_bit7=phase & 1), phase)
        await wait_frame_end(node, last)
        valid, _, _, stamp = await read_head(node)
        assert valid
        expected = rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)
        assert stamp == expected, f"p {phase}: stamp {stamp:#x}, expected {expected:#x}"
        await node.write("STAMP_POP", 0)


@cocotb.test(**TIMEOUT)
async def test_rx_filter_and_fcs(dut):
    """Sync, non-matching header, wrong length, bad FCS, short PHR and hop limit."""
    env = await start_env(dut, 23)
    node = env.nodes[0]
    rng = random.Random(23)
    await configure_rx(node)
    snap = await node.snapshot()

    good = sync_frame(root=0x05, seq=1, hop=0, corr=0x0001_2345)
    header_changed = bytearray(good[:-2])
    header_changed[4] ^= 0x10
    longer = bytearray(good[:-2])
    longer.insert(len(TEMPLATE.header) + 3, 0)
    cases = [
        ("sync", air_bytes(good), True),
        ("other", air_bytes(with_fcs(bytes(header_changed))), True),
        ("other", air_bytes(with_fcs(bytes(longer))), True),
        ("fcs_error", air_bytes(corrupt(good, 12, 3)), False),
        ("fcs_error", air_bytes(corrupt(good, len(good) - 1, 7)), False),
        ("short", bytes([1, 0x55]), False),
        ("hop_limit", air_bytes(sync_frame(root=0x05, seq=2, hop=8)), True),
    ]
    for kind, data, kept in cases:
        sfd_fs = sfd_ahead(node, rng)
        sfd_edge, phase, last = env.air.inject(node, data, sfd_fs)
        await wait_frame_end(node, last)
        entries = await drain_queue(node)
        cover_frame(kind)
        dut._log.info("%s frame: %d stamps", kind, len(entries))
        if kept:
            assert len(entries) == 1, f"{kind}: {len(entries)} stamps, expected one"
            check_rx_stamp(node, snap, entries[0][2], sfd_edge, phase, sfd_fs)
        else:
            assert not entries, f"{kind}: stamp not freed"
        if kind == "sync":
            assert await node.read("IRQ_STATUS") & irq_mask("ROOT_CHANGE"), "adopting the root raised no ROOT_CHANGE"
        events = {"sync": ["SYNC_ACCEPT"], "fcs_error": ["FCS_ERROR"], "short": ["FCS_ERROR"]}
        await expect_events(node, f"{kind} frame", *events.get(kind, []))
    status = await node.read("STATUS")
    assert field(status, "ROOT_ID") == 0x05 and field(status, "ROLE") == 1
    assert await node.read("LAST_HOP") == 0
    assert await node.read("LAST_CORR") == 0x0001_2345
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_fcs_failure_after_stamp(dut):
    """A frame stamped at its SFD and failing its FCS leaves nothing behind; the next is intact."""
    env = await start_env(dut, 24)
    node = env.nodes[0]
    rng = random.Random(24)
    await configure_rx(node)
    snap = await node.snapshot()
    tags = []
    for round_index in range(4):
        psdu = data_frame(rng, 30)
        bad = corrupt(psdu, rng.randrange(len(psdu)), rng.randrange(8))
        env.air.inject(node, air_bytes(bad), sfd_ahead(node, rng))
        sfd_fs = sfd_ahead(node, rng, 90)
        sfd_edge, phase, last = env.air.inject(node, air_bytes(psdu), sfd_fs)
        await wait_frame_end(node, last)
        entries = await drain_queue(node)
        assert len(entries) == 1, f"round {round_index}: {len(entries)} stamps"
        check_rx_stamp(node, snap, entries[0][2], sfd_edge, phase, sfd_fs)
        tags.append(entries[0][1])
        await expect_events(node, f"round {round_index}", "FCS_ERROR")
    assert all((b - a) % 16 == 2 for a, b in zip(tags, tags[1:])), f"tags {tags}"


@cocotb.test(**TIMEOUT)
async def test_rx_truncation_and_back_to_back(dut):
    """An early SFD truncates a frame; SFDs in the cycle after a last byte start clean frames."""
    env = await start_env(dut, 25)
    node = env.nodes[0]
    rng = random.Random(25)
    await configure_rx(node)
    snap = await node.snapshot()

    dut._log.info("truncating SFD with a byte in the same cycle")
    first = air_bytes(data_frame(rng, 20))
    second = air_bytes(data_frame(rng, 12))
    start = node.last_edge() + 10
    node.rx.schedule(start, sfd=True, phase=5)
    for index, byte in enumerate(first[:9]):
        node.rx.schedule(start + 1 + index, data=byte, phr=index == 0)
    cut = start + 9
    last = node.rx.send_frame(cut, second, 40)
    await wait_frame_end(node, last)
    entries = await drain_queue(node)
    assert len(entries) == 1 and entries[0][2] == rx_stamp(node.local_at(cut, snap), 40, RX_LATENCY)
    await expect_events(node, "truncated frame", "FCS_ERROR")
    cover_frame("truncated")

    dut._log.info("back-to-back frames")
    edge = node.last_edge() + 10
    expected = []
    for index in range(3):
        phase = rng.randrange(64)
        frame = air_bytes(data_frame(rng))
        expected.append(rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY))
        edge = node.rx.send_frame(edge, frame, phase) + 1
    await wait_frame_end(node, edge)
    entries = await drain_queue(node)
    assert [entry[2] for entry in entries] == expected, "back-to-back stamps"
    assert [(b[1] - a[1]) % 16 for a, b in zip(entries, entries[1:])] == [1, 1]
    await expect_events(node, "back-to-back frames")

    dut._log.info("bytes without an SFD and before the PHR are ignored")
    edge = node.last_edge() + 10
    for index in range(5):
        node.rx.schedule(edge + index, data=0xA5)
    frame = air_bytes(data_frame(rng, 10))
    sfd = edge + 8
    node.rx.schedule(sfd, sfd=True, phase=9)
    node.rx.schedule(sfd + 1, data=0x33)
    node.rx.schedule(sfd + 2, data=0x44)
    last = sfd + 2
    for index, byte in enumerate(frame):
        last += 1
        node.rx.schedule(last, data=byte, phr=index == 0)
    await wait_frame_end(node, last)
    entries = await drain_queue(node)
    assert [entry[2] for entry in entries] == [rx_stamp(node.local_at(sfd, snap), 9, RX_LATENCY)]
    await expect_events(node, "stray bytes")
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_rx_random_traffic(dut):
    """Random bursts of good, corrupted, truncated and short frames against the queue model."""
    env = await start_env(dut, 27)
    node = env.nodes[0]
    rng = random.Random(27)
    await configure_rx(node)
    snap = await node.snapshot()
    model = StampQueue()
    tag = None
    for burst in range(12):
        fcs_errors = 0
        edge = node.last_edge() + 8
        kinds = [rng.choice(["other", "other", "fcs_error", "truncated", "short"])
                 for _ in range(rng.randrange(1, 6))]
        # only a following SFD truncates, so a burst never ends on a truncated frame
        if kinds[-1] == "truncated":
            kinds[-1] = "other"
        for index, kind in enumerate(kinds):
            phase = rng.randrange(64)
            data = air_bytes(data_frame(rng))
            if kind == "fcs_error":
                data = data[:1] + corrupt(data[1:], rng.randrange(len(data) - 1), rng.randrange(8))
            elif kind == "short":
                data = bytes([rng.randrange(2), rng.randrange(256)])
            stamp = rx_stamp(node.local_at(edge, snap), phase, RX_LATENCY)
            node.rx.schedule(edge, sfd=True, phase=phase)
            sent = rng.randrange(1, len(data) - 1) if kind == "truncated" else len(data)
            for position, byte in enumerate(data[:sent]):
                node.rx.schedule(edge + 1 + position, data=byte, phr=position == 0)
            tag = 0 if tag is None else (tag + 1) % 16
            model.cycle(rx_alloc=(tag, stamp))
            if kind == "other":
                model.cycle(ready=[(False, tag)])
            else:
                model.cycle(free=[(False, tag)])
                fcs_errors += 1
            cover_frame(kind)
            # the next SFD may share the cycle of the last byte only after a truncation
            overlap = 0 if kind == "truncated" and rng.random() < 0.5 else 1
            edge += sent + overlap + (rng.randrange(3) if rng.random() < 0.5 else 0)
        await node.wait_edge(edge + 6)
        cover_queue(model.occupancy())
        entries = await drain_queue(node)
        expected = [entry.stamp for entry in model.entries if entry.state == "ready"]
        assert [entry[2] for entry in entries] == expected, f"burst {burst} {kinds}: queue differs"
        overflowed = bool(await node.read("IRQ_STATUS") & irq_mask("STAMP_OVERFLOW"))
        assert overflowed == (model.overflows > 0), f"burst {burst}: STAMP_OVERFLOW {overflowed}"
        await node.write("IRQ_STATUS", irq_mask("STAMP_OVERFLOW"))
        model.overflows = 0
        model.clear()
        # frames of a burst are too close to count, so check the bit per burst
        await expect_events(node, f"burst {burst} {kinds}", *(["FCS_ERROR"] if fcs_errors else []))
        dut._log.info("burst %d: %s ok", burst, " ".join(kinds))
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_enable_toggled_during_rx(dut):
    """Clearing enable abandons a frame being received: no verdict, no stamp."""
    env = await start_env(dut, 26)
    node = env.nodes[0]
    rng = random.Random(26)
    await configure_rx(node)
    psdu = air_bytes(data_frame(rng, 40))
    sfd_edge, _, last = env.air.inject(node, psdu, sfd_ahead(node, rng, 20))
    await node.wait_edge(sfd_edge + 8)
    await node.disable()
    await node.enable()
    await wait_frame_end(node, last)
    assert not (await drain_queue(node)), "abandoned frame left a stamp"
    await expect_events(node, "abandoned frame")
    cover_frame("abandoned")

    dut._log.info("SFDs while disabled are ignored")
    await node.disable()
    _, _, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_ahead(node, rng))
    await wait_frame_end(node, last)
    await node.enable()
    assert not (await drain_queue(node))
    sfd_fs = sfd_ahead(node, rng)
    snap = await node.snapshot()
    sfd_edge, phase, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_fs + 400 * node.tick_fs)
    await wait_frame_end(node, last)
    entries = await drain_queue(node)
    assert len(entries) == 1
    check_rx_stamp(node, snap, entries[0][2], sfd_edge, phase, sfd_fs + 400 * node.tick_fs)
    report_coverage(dut)


# Stamp queue
@cocotb.test(**TIMEOUT)
async def test_queue_overflow_and_pop(dut):
    """Allocation order, overflow of the oldest ready entry, pops, empty pops."""
    env = await start_env(dut, 31)
    node = env.nodes[0]
    rng = random.Random(31)
    await configure_rx(node)
    snap = await node.snapshot()
    model = StampQueue()

    dut._log.info("empty pop does nothing")
    await node.write("STAMP_POP", 0)
    assert (await read_head(node))[0] == 0

    for count in range(6):
        sfd_fs = sfd_ahead(node, rng)
        sfd_edge, phase, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_fs)
        await wait_frame_end(node, last)
        stamp = rx_stamp(node.local_at(sfd_edge, snap), phase, RX_LATENCY)
        model.cycle(rx_alloc=(count, stamp))
        model.cycle(ready=[(False, count)])
        cover_queue(model.occupancy())
        status = await node.read("IRQ_STATUS")
        overflow = bool(status & irq_mask("STAMP_OVERFLOW"))
        assert overflow == (model.overflows > 0), f"after {count + 1} frames overflow {overflow}"
        head = (await read_head(node))[3]
        assert head == model.head().stamp, f"head {head:#x}, model {model.head().stamp:#x}"
    entries = await drain_queue(node)
    assert [entry[2] for entry in entries] == [entry.stamp for entry in model.entries]
    assert len(entries) == 4
    cover_queue(0)
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_pop_meets_ready(dut):
    """A pop in the cycles around an entry becoming ready removes only the old head."""
    env = await start_env(dut, 32)
    node = env.nodes[0]
    rng = random.Random(32)
    await configure_rx(node)
    snap = await node.snapshot()
    pop_offset = REGISTERS["STAMP_POP"].offset
    for with_old in (True, False):
        outcomes = []
        for offset in range(-1, 6):
            old_stamp = None
            if with_old:
                sfd_edge, phase, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_ahead(node, rng))
                await wait_frame_end(node, last)
                old_stamp = rx_stamp(node.local_at(sfd_edge, snap), phase, RX_LATENCY)
            sfd_edge, phase, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_ahead(node, rng))
            new_stamp = rx_stamp(node.local_at(sfd_edge, snap), phase, RX_LATENCY)
            # the pop's access phase ends at edge last + offset
            await node.wait_edge(last + offset - 2)
            await node.apb_direct(pop_offset, write=True)
            await node.wait_edge(last + 10)
            entries = [entry[2] for entry in await drain_queue(node)]
            outcomes.append(entries)
            if with_old:
                assert entries == [new_stamp], f"pop at +{offset}: queue {entries}, expected only the new entry"
            else:
                assert entries in ([new_stamp], []), f"pop at +{offset}: queue {entries}"
        dut._log.info("pop sweep with old head %s: %s", with_old, [len(entry) for entry in outcomes])
        if not with_old:
            kept = [len(entry) for entry in outcomes]
            assert kept == sorted(kept, reverse=True), f"pop outcomes not monotonic {kept}"
            assert kept[-1] == 0 and kept[-2] == 0, "entry not ready three cycles after the last byte"


# TX
async def root_frames(env, count, node_index=0):
    frames = []
    for _ in range(count):
        frames.append(await env.air.wait_frame(tx=node_index, timeout_cycles=30_000))
    return frames


def check_sync_tx(node, frame, snap, seq=None, tx_latency=TX_LATENCY, hop_comp=HOP_COMP):
    """Check a sent sync frame against the model of the root."""
    attempt = frame.attempt
    data = frame.data
    assert data[0] == TEMPLATE.sync_length(), f"PHR {data[0]}"
    psdu = data[1:]
    assert fcs_ok(psdu), "bad FCS on a sent frame"
    fields = SyncFields.from_payload(psdu[TEMPLATE.length : TEMPLATE.length + 17])
    if seq is not None:
        assert fields.seq == seq, f"sequence {fields.seq}, expected {seq}"
    start_local = node.local_at(attempt.start_edge, snap)
    capture_local = tx_capture_local(start_local, tx_latency)
    nt_capture = (snap.nt + ((capture_local - snap.local) << 16)) & AIR_MASK
    expected = SyncFields(root=NODE_ID, seq=fields.seq, hop=0,
                          time=inserted_time(tx_time(nt_capture, tx_latency), hop_comp),
                          corr=inserted_correction(0, hop_comp))
    assert psdu == build_sync_psdu(TEMPLATE, expected), (
        f"sent {psdu.hex()}\nexpected {build_sync_psdu(TEMPLATE, expected).hex()}"
    )
    return fields, tx_stamp(start_local, tx_latency)


@cocotb.test(**TIMEOUT)
async def test_tx_root_frames(dut):
    """A root sends template, sequence, time at its TX SFD plus HOP_COMP, correction and FCS."""
    env = await start_env(dut, 41)
    node = env.nodes[0]
    node.count_events()
    await configure_root(node)
    await node.write("IRQ_ENABLE", irq_mask("LOCK", "STAMP_READY"))
    frames = await root_frames(env, 3)
    snap = await node.snapshot()
    assert snap.nt & 0xFFFF == 0 and ((snap.nt >> 16) - snap.local) & LOCAL_MASK == 0, "root network time"
    status = await node.read("STATUS")
    assert field(status, "ROLE") == 2 and field(status, "LOCKED") == 1 and field(status, "ROOT_ID") == NODE_ID
    expected_irq = irq_mask("LOCK", "ROOT_CHANGE", "STAMP_READY")
    assert await node.read("IRQ_STATUS") & expected_irq == expected_irq
    assert node.irq_value
    stamps = []
    for index, frame in enumerate(frames):
        fields, stamp = check_sync_tx(node, frame, snap, seq=index + 1)
        stamps.append(stamp)
        dut._log.info("frame seq %d time %#x ok", fields.seq, fields.time)
    entries = await drain_queue(node)
    assert [(entry[0], entry[2]) for entry in entries][-3:] == [(1, stamp) for stamp in stamps][-3:]
    counts = await node.event_counts()
    dut._log.info("events counted by the host: %s", counts)
    assert counts["TX_DONE"] == 3, f"TX_DONE counted {counts['TX_DONE']} times for 3 frames"
    assert sum(counts.values()) == 3, f"other events {counts}"


@cocotb.test(**TIMEOUT)
async def test_tx_to_receiver(dut):
    """The second node stamps the root's frames at the root's SFD instant."""
    env = await start_env(dut, 42, nodes=2)
    root, receiver = env.nodes
    env.air.connect(0, 1)
    receiver.count_events()
    await configure_rx(receiver)
    await receiver.write("NODE_ID", 0x40)
    await configure_root(root)
    snap = await receiver.snapshot()
    frame = await env.air.wait_frame(tx=0, timeout_cycles=30_000)
    _, edge, phase = frame.deliveries[0]
    await receiver.cycles(60)
    entries = await drain_queue(receiver)
    assert entries and not entries[0][0]
    check_rx_stamp(receiver, snap, entries[0][2], edge, phase, frame.sfd_fs)
    counts = await receiver.event_counts()
    assert counts["SYNC_ACCEPT"] == 1 and sum(counts.values()) == 1, f"receiver events {counts}"


@cocotb.test(**TIMEOUT)
async def test_cca_abort_phases(dut):
    """CCA abort at every phase of the window, each retried and restamped."""
    env = await start_env(dut, 43)
    node = env.nodes[0]
    latency = 40 * 64 + 13
    node.count_events()
    await configure_root(node, tx_latency=latency, sync_period=6000, retries=7)
    phases = ["first_byte", "mid_header", "time_field", "capture", "with_start"]
    aborts = 0
    for phase in phases:
        node.radio.plan(AttemptPlan(abort=phase))
        attempts_before = len(node.radio.attempts)
        frame = await env.air.wait_frame(tx=0, timeout_cycles=30_000)
        snap = await node.snapshot()
        aborted = node.radio.attempts[attempts_before]
        assert aborted.aborted, f"{phase}: attempt not aborted"
        assert frame.attempt is not aborted
        aborts += 1
        cover_abort(phase)
        check_sync_tx(node, frame, snap, tx_latency=latency)
        entries = await drain_queue(node)
        tx_entries = [entry for entry in entries if entry[0]]
        start_local = node.local_at(frame.attempt.start_edge, snap)
        assert [entry[2] for entry in tx_entries] == [tx_stamp(start_local, latency)], (
            f"{phase}: TX stamps {tx_entries}"
        )
        counts = await node.event_counts()
        assert counts["CCA_ABORT"] == aborts, f"{phase}: CCA_ABORT counted {counts['CCA_ABORT']} times"
        dut._log.info("abort at %s: retry sent and restamped", phase)

    dut._log.info("abort after the capture is a radio error")
    node.radio.plan(AttemptPlan(abort="after_capture"))
    frame = await env.air.wait_frame(tx=0, timeout_cycles=30_000)
    snap = await node.snapshot()
    assert not frame.attempt.aborted
    check_sync_tx(node, frame, snap, tx_latency=latency)
    cover_abort("after_capture")
    counts = await node.event_counts()
    assert counts["CCA_ABORT"] == aborts and counts["RADIO_ERROR"] == 1, f"events {counts}"
    assert counts["TX_DONE"] == len(node.radio.frames), f"TX_DONE {counts['TX_DONE']}, frames {len(node.radio.frames)}"
    report_coverage(dut)


@cocotb.test(**TIMEOUT)
async def test_tx_fail_after_retries(dut):
    """MAX_RETRIES aborts in a row drop the frame and raise TX_FAIL."""
    env = await start_env(dut, 44)
    node = env.nodes[0]
    await configure_root(node, sync_period=8000, retries=2)
    for _ in range(3):
        node.radio.plan(AttemptPlan(abort="first_byte"))
    while len(node.radio.attempts) < 3:
        await node.cycles(50)
    await node.cycles(400)
    # retries can follow an abort within a few cycles, so the bit stands for all three
    assert await node.read("IRQ_STATUS") & irq_mask("TX_FAIL"), "TX_FAIL not raised"
    assert all(attempt.aborted for attempt in node.radio.attempts[:3])
    await expect_events(node, "three aborts", "CCA_ABORT")
    assert len(node.radio.attempts) == 3, "frame retried past MAX_RETRIES"
    frame = await env.air.wait_frame(tx=0, timeout_cycles=30_000)
    snap = await node.snapshot()
    check_sync_tx(node, frame, snap)


@cocotb.test(**TIMEOUT)
async def test_tx_ready_toggling(dut):
    """Random tx_ready: frames stay intact and data holds while not taken."""
    env = await start_env(dut, 45)
    node = env.nodes[0]
    node.radio.ready_mode = "toggle"
    node.radio.ready_probability = 0.4
    await configure_root(node)
    frames = await root_frames(env, 3)
    snap = await node.snapshot()
    for frame in frames:
        check_sync_tx(node, frame, snap)


@cocotb.test(**TIMEOUT)
async def test_radio_errors(dut):
    """tx_start and cca_abort with no frame, and a second tx_start, are counted."""
    env = await start_env(dut, 46)
    node = env.nodes[0]
    await configure_rx(node)
    for strobe in ("tx_start", "cca_abort", "tx_start"):
        edge = node.last_edge() + 5
        node.radio.pulse(edge, **{strobe: True})
        await node.wait_edge(edge + 8)
        await expect_events(node, f"{strobe} with no frame", "RADIO_ERROR")
    assert not (await drain_queue(node)), "stamp allocated with no frame"

    dut._log.info("strobes three cycles apart")
    edge = node.last_edge() + 5
    node.radio.pulse(edge, tx_start=True)
    node.radio.pulse(edge + 3, cca_abort=True)
    node.radio.pulse(edge + 6, tx_start=True)
    await node.wait_edge(edge + 20)
    await expect_events(node, "three strobes", "RADIO_ERROR")
    assert not (await drain_queue(node)), "stamp allocated with no frame"

    dut._log.info("second tx_start of one attempt")
    await node.disable()
    await configure_root(node)
    node.radio.plan(AttemptPlan(start_delay=1))
    while not node.radio.attempts or node.radio.attempts[-1].start_edge is None:
        await node.cycles(1)
    node.radio.pulse(node.last_edge() + 3, tx_start=True)
    frame = await env.air.wait_frame(tx=0, timeout_cycles=30_000)
    snap = await node.snapshot()
    check_sync_tx(node, frame, snap)
    await expect_events(node, "second tx_start", "RADIO_ERROR", "TX_DONE")


@cocotb.test(**TIMEOUT)
async def test_enable_cleared_tx(dut):
    """Clearing enable before tx_start, at the time field and mid-payload lets the frame complete."""
    env = await start_env(dut, 47)
    node = env.nodes[0]
    latency = 30 * 64 + 5
    for phase in ("before_start", "time_field", "mid_payload"):
        await configure_root(node, tx_latency=latency, sync_period=5000)
        delay = 12 if phase == "before_start" else 1
        node.radio.plan(AttemptPlan(start_delay=delay))
        count = len(node.radio.attempts)
        while len(node.radio.attempts) == count:
            await node.cycles(1)
        attempt = node.radio.attempts[-1]
        if phase == "time_field":
            while not attempt.stalled_at_time:
                await node.cycles(1)
        elif phase == "mid_payload":
            while len(attempt.taken) < 20:
                await node.cycles(1)
        await node.disable()
        dut._log.info("enable cleared at %s, %d bytes taken", phase, len(attempt.taken))
        while not (attempt.completed or attempt.aborted):
            await node.cycles(1)
        assert attempt.completed, f"{phase}: frame did not complete"
        snap = await node.snapshot()
        check_sync_tx(node, attempt.frame, snap, tx_latency=latency)
        assert not (await drain_queue(node)), f"{phase}: queue not empty after disable"
        await node.cycles(6000)
        assert len(node.radio.attempts) == count + 1, f"{phase}: a frame followed while disabled"


# Reset
@cocotb.test(**TIMEOUT)
async def test_reset_first_cycle(dut):
    """APB access, SFD and tx_ready in the first cycle after reset."""
    env = await start_env(dut, 51)
    node = env.nodes[0]
    rng = random.Random(51)
    await configure_rx(node)

    def on_release(release_edge):
        node.rx.send_frame(release_edge + 1, air_bytes(data_frame(rng)), 7)
        node.dut.radio_tsu_tx_ready[node.index].value = 1

    release = await node.reset(on_release=on_release)
    prdata, error = await node.apb_direct(REGISTERS["ID"].offset)
    assert (prdata, error) == (REGISTERS["ID"].reset, 0), f"first access read {prdata:#x}"
    await node.apb_direct(REGISTERS["CTRL"].offset, write=True, data=place("NODE_ID", 0x77))
    assert await node.read("NODE_ID") == 0x77
    snap = await node.snapshot()
    assert snap.local == (snap.edge - release - 1) & LOCAL_MASK, (
        f"local {snap.local} at edge {snap.edge}, released at {release}"
    )
    assert snap.nt == snap.local << 16
    assert not (await drain_queue(node))
    await expect_events(node, "frame at the first cycle after reset")


@cocotb.test(**TIMEOUT)
async def test_reset_mid_traffic(dut):
    """Reset with an RX frame in flight, a TX frame at the time field and mid-payload."""
    env = await start_env(dut, 52)
    node = env.nodes[0]
    rng = random.Random(52)
    latency = 30 * 64
    for phase in ("rx", "time_field", "mid_payload"):
        if phase == "rx":
            await configure_rx(node)
            sfd_edge, _, last = env.air.inject(node, air_bytes(data_frame(rng, 40)), sfd_ahead(node, rng))
            await node.wait_edge(sfd_edge + 10)
        else:
            await configure_root(node, tx_latency=latency)
            count = len(node.radio.attempts)
            while len(node.radio.attempts) == count:
                await node.cycles(1)
            attempt = node.radio.attempts[-1]
            while not (attempt.stalled_at_time if phase == "time_field" else len(attempt.taken) >= 20):
                await node.cycles(1)
        dut._log.info("reset during %s", phase)
        await node.reset()
        for name, reg in REGISTERS.items():
            if name in ("NT_LO", "NT_HI", "LOCAL_LO", "LOCAL_HI") or reg.access == "WO":
                continue
            value = await node.read(name)
            assert value == reg.reset, f"after reset in {phase}: {name} reads {value:#x}"
        await node.cycles(100)
        assert not node.radio.attempt, "TX frame offered after reset"

        dut._log.info("block works after the reset")
        await configure_rx(node)
        snap = await node.snapshot()
        sfd_fs = sfd_ahead(node, rng)
        sfd_edge, phase_word, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_fs)
        await wait_frame_end(node, last)
        entries = await drain_queue(node)
        assert len(entries) == 1
        check_rx_stamp(node, snap, entries[0][2], sfd_edge, phase_word, sfd_fs)
        await node.disable()


# Local counter preset
@cocotb.test(**TIMEOUT)
async def test_local_preset(dut):
    """PRESET_HI loads the local counter only while disabled; network time runs on."""
    env = await start_env(dut, 55)
    node = env.nodes[0]
    preset = 0xFFFF_FFFF_F000
    before = await node.snapshot()
    await node.write("PRESET_LO", preset & 0xFFFFFFFF)
    await node.write("PRESET_HI", preset >> 32)
    # the write's access phase ends at the next edge, the counter reads the preset one cycle later
    loaded_edge = node.last_edge() + 2
    snap = await node.snapshot()
    expected = (preset + snap.edge - loaded_edge) & LOCAL_MASK
    assert snap.local == expected, f"local {snap.local:#x}, expected {expected:#x}"
    assert snap.nt == (before.nt + ((snap.edge - before.edge) << 16)) & AIR_MASK, "network time disturbed"

    dut._log.info("counter wraps and keeps stamping")
    await configure_rx(node)
    rng = random.Random(55)
    await node.wait_edge(node.edge_of_local(0, snap) - 12)
    sfd_fs = sfd_ahead(node, rng, 10)
    sfd_edge, phase, last = env.air.inject(node, air_bytes(data_frame(rng)), sfd_fs)
    await wait_frame_end(node, last)
    entries = await drain_queue(node)
    assert len(entries) == 1
    check_rx_stamp(node, snap, entries[0][2], sfd_edge, phase, sfd_fs)

    dut._log.info("PRESET_HI while enabled is ignored")
    await node.write("PRESET_HI", 0x1234)
    later = await node.snapshot()
    assert later.local == (snap.local + later.edge - snap.edge) & LOCAL_MASK
    assert await node.read("PRESET_HI") == 0, "write-only PRESET_HI does not read zero"


# Event bits
@cocotb.test(**TIMEOUT)
async def test_event_bits(dut):
    """Former counter events set their bits, a W1C meeting an event loses, irq follows IRQ_ENABLE, bits stay set."""
    env = await start_env(dut, 61)
    node = env.nodes[0]
    rng = random.Random(61)
    await configure_rx(node)
    for _ in range(3):
        _, _, last = env.air.inject(node, air_bytes(corrupt(data_frame(rng), 3)), sfd_ahead(node, rng))
        await wait_frame_end(node, last)
        await expect_events(node, "corrupted frame", "FCS_ERROR")
    edge = node.last_edge() + 4
    node.radio.pulse(edge, tx_start=True)
    await node.wait_edge(edge + 8)
    await expect_events(node, "tx_start with no frame", "RADIO_ERROR")

    dut._log.info("counting events with the host")
    events = node.count_events()
    for index in range(5):
        edge = node.last_edge() + 40
        node.radio.pulse(edge, tx_start=True)
        await node.wait_edge(edge)
    for _ in range(2):
        _, _, last = env.air.inject(node, air_bytes(corrupt(data_frame(rng), 3)), sfd_ahead(node, rng))
        await wait_frame_end(node, last)
    counts = await node.event_counts()
    dut._log.info("host counts %s after %d polls", counts, events.polls)
    assert counts["RADIO_ERROR"] == 5 and counts["FCS_ERROR"] == 2 and sum(counts.values()) == 7, f"counts {counts}"
    await events.stop()

    dut._log.info("sweeping a W1C around a radio error")
    bit = irq_mask("RADIO_ERROR")
    outcomes = []
    for offset in range(-2, 8):
        await node.write("IRQ_STATUS", bit)
        edge = node.last_edge() + 20
        node.radio.pulse(edge, tx_start=True)
        # the W1C's access phase ends at edge + offset
        await node.wait_edge(edge + offset - 2)
        await node.apb_direct(REGISTERS["IRQ_STATUS"].offset, write=True, data=bit)
        await node.wait_edge(edge + 12)
        outcomes.append((await node.read("IRQ_STATUS")) & bit)
    dut._log.info("RADIO_ERROR after a W1C at strobe %+d..: %s", -2, [int(bool(o)) for o in outcomes])
    assert outcomes == sorted(outcomes, reverse=True), f"W1C sweep {outcomes}"
    assert outcomes[0] == bit and outcomes[-1] == 0, f"W1C sweep {outcomes}"

    dut._log.info("IRQ_ENABLE write meeting the bit")
    levels = {}
    node.on_edge.append(lambda node, edge: levels.__setitem__(edge, node.irq_value))
    edge = node.last_edge() + 4
    node.radio.pulse(edge, tx_start=True)
    await node.wait_edge(edge + 10)
    assert not node.irq_value, "irq high with the bit disabled"
    await node.apb_direct(REGISTERS["IRQ_ENABLE"].offset, write=True, data=bit)
    enabled = node.last_edge()
    await node.cycles(4)
    assert not levels[enabled] and levels[enabled + 1], (
        f"irq around the IRQ_ENABLE access ending at edge {enabled}: "
        f"{[levels.get(enabled + k) for k in range(-1, 3)]}")
    node.model.write("IRQ_ENABLE", bit)
    await node.write("IRQ_STATUS", bit)
    await node.cycles(3)
    assert not node.irq_value, "irq high after the W1C"

    dut._log.info("an event in the cycle of an IRQ_ENABLE write")
    await node.write("IRQ_ENABLE", 0)
    edge = node.last_edge() + 20
    node.radio.pulse(edge, tx_start=True)
    await node.wait_edge(edge - 2)
    await node.apb_direct(REGISTERS["IRQ_ENABLE"].offset, write=True, data=bit)
    node.model.write("IRQ_ENABLE", bit)
    await node.wait_edge(edge + 10)
    assert (await node.read("IRQ_STATUS")) & bit and node.irq_value, "event lost or irq low after the enable"
    await node.write("IRQ_ENABLE", 0)
    await node.write("IRQ_STATUS", bit)

    dut._log.info("many events leave the bit set, one W1C clears it")
    edge = node.last_edge() + 4
    for index in range(0x10004):
        node.radio.pulse(edge + index, tx_start=True)
    await node.wait_edge(edge + 0x10010)
    await expect_events(node, "65540 radio errors", "RADIO_ERROR")
    await node.cycles(4)
    await expect_events(node, "after the W1C")
