"""Top-level cocotb tests of cty_tsch."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from dv.model.tsch.frames import DATA, Filter, build_frame, host_air_bytes, verdict, with_fcs
from dv.model.tsch.queue import choose_cell, TxQueue
from dv.model.tsch.regs import (
    DONE,
    IRQ,
    OK,
    RAM_WORDS,
    REGISTERS,
    START_LEAD,
    csma_word,
    irq_mask,
    listed,
    queue_word,
)
from dv.model.tsch.schedule import NT_MASK, Link, Slotframes, reached, signed48
from dv.tb.tsch_env import TschEnv, now_fs, short_template
from dv.tb.tsch_radio import TICK_FS

TIMEOUT = {"timeout_time": 5, "timeout_unit": "ms"}
PAN = 0xABCD
ADDR = [0x0011, 0x0022]
RX_LATENCY = 40
RADIO_LEAD = 200
RADIO_LEAD_CCA = 300
TX_SFD_TOLERANCE = 80


def template():
    return short_template(tx_lead=RADIO_LEAD + 2, tx_lead_cca=RADIO_LEAD_CCA + 2, rx_latency=RX_LATENCY)


async def start_env(dut, seed=1, nodes=1, ppm=None, sync=True):
    rng = random.Random(seed)
    ppm = ppm if ppm is not None else [rng.uniform(-200, 200) for _ in range(nodes)]
    env = TschEnv(dut, nodes=nodes, ppm=ppm, seed=seed)
    for node in env.nodes:
        node.radio.lead, node.radio.lead_cca = RADIO_LEAD, RADIO_LEAD_CCA
        node.rx_latency_true = RX_LATENCY
    await env.start(sync=sync)
    return env


async def configure(node, tmpl=None):
    tmpl = tmpl or template()
    node.radio.byte_periods = tmpl.byte_ticks
    await node.setup(tmpl, pan_id=PAN, short_addr=ADDR[node.index])
    await node.write("IRQ_ENABLE", 0xFFF)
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


async def start_running(node, start_asn, lead=4000):
    """Start the schedule lead ticks ahead; returns START_TIME."""
    start_time = (node.nt_of_fs(now_fs()) + lead) & NT_MASK
    await node.start_schedule(start_asn, start_time)
    return start_time


async def wait_irq(node, name, limit_cycles=100_000, poll=16):
    for _ in range(limit_cycles // poll):
        status = await node.irq_status()
        if status >> IRQ[name] & 1:
            return status
        await node.cycles(poll)
    raise AssertionError(f"node {node.index}: {name} not raised within {limit_cycles} cycles")


class EdgeLog:
    """Records the cycles in which rx_on and tx_valid change, with the channel."""

    def __init__(self, node):
        self.rises, self.falls = [], []
        self.previous = 0
        node.on_edge.append(self)

    def __call__(self, node, edge):
        rx_on = node.radio.rx_on
        if rx_on and not self.previous:
            self.rises.append((edge, node.radio.channel))
        if not rx_on and self.previous:
            self.falls.append(edge)
        self.previous = rx_on


# Reset
@cocotb.test(**TIMEOUT)
async def test_reset_first_cycle(dut):
    """Outputs low in reset, then an access and a TSU offer in the first cycle after reset."""
    seed = cocotb.RANDOM_SEED
    env = await start_env(dut, seed=seed)
    node = env.nodes[0]

    # read in the first cycle after a reset, with a TSU frame held across it
    dut._log.info("reset with a TSU frame offered, then SHORT_ADDR read in the first cycle")
    release = await node.reset(cycles=3 + seed % 4,
                               on_release=lambda edge: node.tsu.offer(bytes([5, 1, 2, 3, 4, 5])))
    value, error, waits = await node.access(REGISTERS["SHORT_ADDR"].offset, now=True)
    assert (value, error, waits) == (0xFFFE, 0, 0), f"first-cycle read gave {value:#x}, {error}, {waits}"
    assert node.access_edge == release + 2
    offer = await node.tsu.wait_done()
    assert offer.abort_edge == release + 2, \
        f"TSU offer in the first cycle after reset refused at edge {offer.abort_edge}, expected {release + 2}"
    assert offer.start_edge is None and offer.taken == 0

    # write in the first cycle after a reset, then read it back
    dut._log.info("reset, then a PAN_ID write in the first cycle")
    release = await node.reset(cycles=2)
    _, error, waits = await node.access(REGISTERS["PAN_ID"].offset, True, 0x1234, now=True)
    assert not error and waits == 0
    assert await node.read("PAN_ID") == 0x1234

    # RAM window access in the first cycle after a reset
    dut._log.info("reset, then a RAM window write in the first cycle")
    await node.reset(cycles=5)
    _, error, write_waits = await node.access(0x800 + 4 * 300, True, 0xA5A55A5A, now=True)
    assert not error
    assert await node.ram_read(300) == 0xA5A55A5A
    assert await node.irq_status() == 0
    env.check_clean()

    # checked last, so that the checks above run whatever the wait
    assert write_waits <= 3, f"RAM write in the first cycle waited {write_waits} cycles, not 0 to 3"
    dut._log.info("reset checks passed")


# Registers
@cocotb.test(**TIMEOUT)
async def test_register_resets_and_access(dut):
    env = await start_env(dut, seed=11)
    node = env.nodes[0]
    rng = random.Random(11)

    # reset values
    dut._log.info("reading every register's reset value")
    for reg in REGISTERS.values():
        expected = reg.reset | (1 << 2 if reg.name == "STATUS" else 0)
        value = await node.read(reg.name)
        assert value == expected, f"{reg.name} reads {value:#010x} after reset, expected {expected:#010x}"

    # unlisted addresses
    dut._log.info("checking PSLVERR on unlisted addresses")
    holes = [offset for offset in range(0, 0x800, 4) if not listed(offset)]
    for offset in rng.sample(holes, 24) + [0x094, 0x0AC, 0x0BC, 0x120, 0x16C, 0x7FC]:
        value, error, waits = await node.access(offset + rng.randrange(4), True, 0xFFFFFFFF)
        assert error == 1 and waits == 0, f"write of {offset:#x}: PSLVERR {error}"
        value, error, waits = await node.access(offset)
        assert error == 1 and value == 0 and waits == 0, f"read of {offset:#x}: {value:#x}, PSLVERR {error}"

    # plain read/write registers, with reserved bits ignored
    dut._log.info("writing and reading back the configuration registers")
    plain = [reg for reg in REGISTERS.values() if reg.writable and not reg.command]
    for _ in range(3):
        for reg in plain:
            value = rng.getrandbits(32)
            await node.write(reg.name, value)
            got = await node.read(reg.name)
            assert got == value & reg.writable, f"{reg.name}: wrote {value:#x}, read {got:#x}"

    # configuration with side effects, while stopped
    for name in ("SF0_SIZE", "SF1_SIZE"):
        await node.write(name, 0x1234)
        assert await node.read(name) == 0x1234
    for name in ("SF0_CTRL", "SF1_CTRL"):
        await node.write(name, 1)
        assert await node.read(name) == 1
        await node.write(name, 0)
    await node.write("HOP_LEN", 0x3F)
    assert await node.read("HOP_LEN") == 0x1F
    await node.write("CSMA", csma_word(min_be=3))
    await node.write("NBR2", 0xFFFF_BEEF)
    nbr = await node.read("NBR2")
    assert nbr == 0xBEEF | 1 << 16 | 3 << 17, f"NBR2 reads {nbr:#x} after a write with MIN_BE 3"
    assert await node.read("NBR_ANY") == 0x00020000

    # read-only registers ignore writes
    for name in ("STATUS", "ASN_LO", "ASN_HI", "DESC0_STATUS"):
        before = await node.read(name)
        await node.write_raw(REGISTERS[name].offset, 0x7FFFFFFF)
        assert await node.read(name) == before, f"{name} changed on a write"

    # a refused QUEUE leaves the last accepted fields and raises DESC_REFUSED
    await node.write("DESC1_QUEUE", queue_word(0, 3))
    assert await node.read("DESC1_QUEUE") == 0
    status = await node.irq_status()
    assert status == irq_mask("DESC_REFUSED"), f"IRQ_STATUS {status:#x} after a refused QUEUE"
    await node.clear_irq(0xFFF)
    assert await node.irq_status() == 0
    assert node.irq_value == 0
    env.check_clean()
    dut._log.info("register checks passed")


# Packet RAM window
@cocotb.test(**TIMEOUT)
async def test_ram_window(dut):
    env = await start_env(dut, seed=12)
    node = env.nodes[0]
    rng = random.Random(12)
    words = [rng.getrandbits(32) for _ in range(RAM_WORDS)]
    dut._log.info("writing all %d RAM words", RAM_WORDS)
    for index in rng.sample(range(RAM_WORDS), RAM_WORDS):
        await node.ram_write(index, words[index])
    dut._log.info("reading them back")
    for index in rng.sample(range(RAM_WORDS), RAM_WORDS):
        value = await node.ram_read(index)
        assert value == words[index], f"RAM word {index}: {value:#x}, expected {words[index]:#x}"

    # bytes and unaligned addresses
    await node.access(0x800 + 4 * 7 + 3, True, 0x01020304)
    assert await node.ram_read(7) == 0x01020304
    for kind in ("write", "read"):
        waits = [wait for offset, wait, write in node.apb_log if offset >= 0x800 and write == (kind == "write")]
        dut._log.info("RAM window %s waits: min %d, max %d over %d accesses", kind, min(waits), max(waits),
                      len(waits))
    for kind, low, high in (("write", 0, 3), ("read", 1, 4)):
        waits = [wait for offset, wait, write in node.apb_log if offset >= 0x800 and write == (kind == "write")]
        assert low <= min(waits) and max(waits) <= high, \
            f"RAM window {kind} waits {min(waits)} to {max(waits)}, not {low} to {high}"
    env.check_clean()


# Register writes leave the packet RAM alone
@cocotb.test(**TIMEOUT)
async def test_ram_kept_by_register_writes(dut):
    env = await start_env(dut, seed=18)
    node = env.nodes[0]
    rng = random.Random(18)
    words = [rng.getrandbits(32) for _ in range(RAM_WORDS)]
    dut._log.info("writing all %d RAM words", RAM_WORDS)
    for index in range(RAM_WORDS):
        await node.ram_write(index, words[index])
    dut._log.info("writing the configuration registers")
    await configure(node)
    await node.write("IRQ_STATUS", 0xFFF)
    dut._log.info("reading the RAM back")
    for index in range(RAM_WORDS):
        value = await node.ram_read(index)
        assert value == words[index], f"RAM word {index}: {value:#x}, expected {words[index]:#x}"
    env.check_clean()


# Access phases of another slave on a shared bus
async def other_slave_transfer(node, rng, addresses):
    """One transfer to another slave: psel stays low, penable is high for one to three cycles."""
    h = node.h
    h["psel"].value = 0
    h["penable"].value = 0
    h["pwrite"].value = rng.getrandbits(1)
    if rng.random() < 0.7:
        h["paddr"].value = rng.choice(addresses) | rng.randrange(4)
    else:
        h["paddr"].value = rng.randrange(0x1000)
    h["pwdata"].value = rng.getrandbits(32)
    await RisingEdge(node.clk)
    h["penable"].value = 1
    # Leave pready unchecked, because the bus takes it only from the selected slave
    for _ in range(rng.randrange(1, 4)):
        await FallingEdge(node.clk)
        await ReadOnly()
        outputs = (int(h["prdata"].value), int(h["pslverr"].value))
        assert outputs == (0, 0), \
            f"prdata, pslverr {outputs} in another slave's access phase at edge {node.last_edge() + 1}"
        await RisingEdge(node.clk)
    h["penable"].value = 0
    h["pwrite"].value = 0


@cocotb.test(**TIMEOUT)
async def test_shared_bus_other_slave(dut):
    """Cycles with psel low and penable high between this block's accesses change nothing and read zero."""
    env = await start_env(dut, seed=19)
    node = env.nodes[0]
    rng = random.Random(19)
    ram_words = rng.sample(range(RAM_WORDS), 16)
    addresses = [reg.offset for reg in REGISTERS.values()] + [0x800 + 4 * word for word in ram_words]
    plain = [name for name, reg in REGISTERS.items() if reg.writable and not reg.command]
    expected = {name: reg.reset | (1 << 2 if name == "STATUS" else 0) for name, reg in REGISTERS.items()}
    ram = {}

    # Write the RAM words first, each after a transfer to the other slave
    await node.cycles(1)
    for word in ram_words:
        await other_slave_transfer(node, rng, addresses)
        ram[word] = rng.getrandbits(32)
        _, error, _ = await node.access(0x800 + 4 * word, True, ram[word], now=True)
        assert not error, f"PSLVERR on a write of RAM word {word}"

    # Interleave own accesses with the other slave's transfers
    counts = {"write": 0, "read": 0, "other": 0}
    for _ in range(400):
        for _ in range(rng.randrange(4)):
            await other_slave_transfer(node, rng, addresses)
            counts["other"] += 1
        kind = rng.random()
        if kind < 0.3:
            name = rng.choice(plain)
            data = rng.getrandbits(32)
            expected[name] = data & REGISTERS[name].writable
            node.values[name] = data
            _, error, _ = await node.access(REGISTERS[name].offset, True, data, now=True)
            assert not error, f"PSLVERR on a write of {name}"
            counts["write"] += 1
        elif kind < 0.4:
            word = rng.choice(ram_words)
            ram[word] = rng.getrandbits(32)
            _, error, _ = await node.access(0x800 + 4 * word, True, ram[word], now=True)
            assert not error, f"PSLVERR on a write of RAM word {word}"
            counts["write"] += 1
        elif kind < 0.5:
            word = rng.choice(ram_words)
            value, error, _ = await node.access(0x800 + 4 * word, now=True)
            assert not error and value == ram[word], f"RAM word {word} reads {value:#x}, expected {ram[word]:#x}"
            counts["read"] += 1
        else:
            name = rng.choice(list(REGISTERS))
            value, error, _ = await node.access(REGISTERS[name].offset, now=True)
            assert not error and value == expected[name], \
                f"{name} reads {value:#x}, expected {expected[name]:#x}"
            counts["read"] += 1
    dut._log.info("%d writes and %d reads among %d transfers to another slave", counts["write"], counts["read"],
                  counts["other"])

    # Check every register and RAM word at the end
    for name, reg in REGISTERS.items():
        value = await node.read_raw(reg.offset)
        assert value == expected[name], f"{name} reads {value:#x} at the end, expected {expected[name]:#x}"
    for word in ram_words:
        value = await node.ram_read(word)
        assert value == ram[word], f"RAM word {word} reads {value:#x} at the end, expected {ram[word]:#x}"
    assert node.irq_value == 0 and not node.radio.attempts
    env.check_clean()
    dut._log.info("registers and RAM unchanged by the other slave's transfers")


# Start
@cocotb.test(**TIMEOUT)
async def test_run_refused_without_sync(dut):
    env = await start_env(dut, seed=13, sync=False)
    node = env.nodes[0]
    await configure(node)
    await node.cycles(4)
    assert await node.read("SYNC") == 0
    dut._log.info("writing RUN with the sync flag low")
    start_time = await start_running(node, 100)
    status = await node.irq_status()
    assert status == irq_mask("RUN_REFUSED"), f"IRQ_STATUS {status:#x}, expected RUN_REFUSED alone"
    assert await node.read("CTRL") & 1 == 0, "CTRL.RUN not returned to 0 after a refusal"
    assert await node.read("STATUS") & 3 == 0
    assert node.irq_value == 1

    # nothing starts at START_TIME
    await node.wait_nt(start_time, 200)
    assert await node.read("STATUS") & 3 == 0
    assert await node.irq_status() == irq_mask("RUN_REFUSED")
    node.set_sync(1)
    await node.cycles(3)
    assert await node.read("SYNC") == 1
    env.check_clean()


async def start_at_lead(node, lead):
    """Write RUN so that START_TIME - NT is lead in the cycle in which the start reaches the block."""
    edge = node.last_edge() + 120
    command_cycle = edge + 3
    start_time = (node.nt_in_cycle(command_cycle) + lead) & NT_MASK
    await node.write("START_ASN_LO", 1000)
    await node.write("START_TIME_LO", start_time & 0xFFFFFFFF)
    await node.write("START_TIME_HI", start_time >> 32)
    await node.wait_edge(edge)
    node.values["CTRL"] |= 1
    _, error, waits = await node.access(REGISTERS["CTRL"].offset, True, node.values["CTRL"], now=True)
    assert not error and waits == 0 and node.access_edge == edge + 2
    return start_time


@cocotb.test(**TIMEOUT)
async def test_start_late_boundary(dut):
    env = await start_env(dut, seed=14)
    node = env.nodes[0]
    await configure(node)

    dut._log.info("start with START_TIME at START_LEAD - 1 ahead")
    await start_at_lead(node, START_LEAD - 1)
    await node.cycles(4)
    status = await node.irq_status()
    assert status == irq_mask("START_LATE"), f"IRQ_STATUS {status:#x}, expected START_LATE"
    assert await node.read("CTRL") & 1 == 0
    assert await node.read("STATUS") & 3 == 0
    await node.clear_irq()
    node.values["CTRL"] &= ~1

    dut._log.info("start with START_TIME at START_LEAD ahead")
    start_time = await start_at_lead(node, START_LEAD)
    await node.cycles(4)
    assert await node.irq_status() == 0
    status = await node.read("STATUS")
    assert status & 3 == 2, f"STATUS {status:#x}, expected PENDING"
    await node.wait_nt(start_time, 16)
    assert await node.read("STATUS") & 3 == 1
    assert await node.irq_status() == irq_mask("STARTED")
    env.check_clean()


# Schedule
@cocotb.test(**TIMEOUT)
async def test_schedule_slot_starts(dut):
    """rx_on rises and falls at each RX cell's instants, on the model's channel."""
    env = await start_env(dut, seed=15)
    node = env.nodes[0]
    tmpl = await configure(node)
    hops = [5, 9, 2, 14]
    links = [Link(0, 0, rx=True), Link(1, 1, rx=True), Link(2, 3, rx=True)]
    start_asn = (1 << 32) + 0x1235
    await node.set_hopping(hops)
    size = 3
    start_index = start_asn % size
    await node.set_slotframe(0, size, links, start_index)
    model = Slotframes.start(start_asn, {0: (size, [link.word() for link in links], start_index)}, hops, len(hops))
    log = EdgeLog(node)
    slots = 7
    dut._log.info("starting at ASN %#x", start_asn)
    start_time = await start_running(node, start_asn)
    await wait_irq(node, "STARTED", 10_000)

    # ASN register in the middle of the first slot
    await node.wait_nt(tmpl.slot_start(start_time, start_asn, start_asn), tmpl.slot_ticks // 2)
    asn_lo = await node.read("ASN_LO")
    asn_hi = await node.read("ASN_HI")
    assert asn_lo | asn_hi << 32 == start_asn, f"ASN {asn_hi:#x}:{asn_lo:#x} in the first slot"
    await node.wait_nt(tmpl.slot_start(start_time, start_asn, start_asn + slots), 50)

    expected = []
    for _ in range(slots):
        asn, candidates = model.next_slot()
        plan = choose_cell(candidates, TxQueue())
        assert plan.kind == "rx"
        begin = tmpl.slot_start(start_time, start_asn, asn)
        rise = first_cycle_reached(node, tmpl.rx_open(begin)) + 2
        fall = first_cycle_reached(node, tmpl.rx_close(begin)) + 2
        expected.append((asn, rise, fall, plan.channel))
    for index, (asn, rise, fall, channel) in enumerate(expected):
        dut._log.info("ASN %#x: rx_on expected %d to %d on channel %d", asn, rise, fall, channel)
        assert index < len(log.rises), f"ASN {asn:#x}: rx_on did not rise"
        assert log.rises[index] == (rise, channel), \
            f"ASN {asn:#x}: rx_on rose at edge {log.rises[index][0]} on channel {log.rises[index][1]}, " \
            f"expected edge {rise} on channel {channel}"
        assert log.falls[index] == fall, f"ASN {asn:#x}: rx_on fell at edge {log.falls[index]}, expected {fall}"
    asn_lo = await node.read("ASN_LO")
    assert asn_lo == (start_asn + slots) & 0xFFFFFFFF
    status = await node.irq_status()
    assert status == irq_mask("STARTED"), f"IRQ_STATUS {status:#x}"
    env.check_clean()


# RX cell
@cocotb.test(**TIMEOUT)
async def test_rx_cell_delivers(dut):
    env = await start_env(dut, seed=16)
    node = env.nodes[0]
    tmpl = await configure(node)
    await node.set_hopping([3])
    await node.set_slotframe(0, 2, [Link(0, rx=True)])
    start_asn = 0x40
    start_time = await start_running(node, start_asn)
    body = build_frame(DATA, dsn=0x21, dst_pan=PAN, dst=ADDR[0], src=0x0077, payload=bytes(range(30)))
    psdu = with_fcs(body)
    assert verdict(psdu, Filter(PAN, ADDR[0])).kept

    # SFD on air 300 ticks after the RX open instant of the second RX slot
    asn = start_asn + 2
    begin = tmpl.slot_start(start_time, start_asn, asn)
    sfd_nt = tmpl.rx_open(begin) + 300
    await node.wait_nt(begin)
    sfd_fs = (sfd_nt - node.offset) * TICK_FS
    frame = env.air.inject(0, psdu, 3, sfd_fs)
    dut._log.info("frame injected for ASN %#x", asn)
    await wait_irq(node, "RX_READY", 20_000)
    reception = next(r for r in node.rx.received if r.frame is frame)
    assert await node.read("RX_FULL") == 1
    meta, data = await node.read_rx(0)
    expected_sfd = (node.nt_in_cycle(reception.sfd_edge) - RX_LATENCY) & NT_MASK
    dut._log.info("metadata %s", {k: hex(v) for k, v in meta.items() if k != "words"})
    assert data == body, f"buffer holds {data.hex()}, expected {body.hex()}"
    assert meta["length"] == len(body) and meta["ack"] == 0 and meta["nack"] == 0
    assert meta["slotframe"] == 0 and meta["channel"] == 3 and meta["scan"] == 0
    assert meta["asn"] == asn, f"metadata ASN {meta['asn']:#x}, expected {asn:#x}"
    assert meta["sfd_time"] == expected_sfd, f"SFD_TIME {meta['sfd_time']:#x}, expected {expected_sfd:#x}"
    assert abs(signed48(meta["sfd_time"] - sfd_nt)) <= 3
    assert meta["words"][0] >> 15 == 0 and meta["words"][2] >> 8 & 0xFF == 0

    # release it
    await node.write_raw(REGISTERS["RX_FULL"].offset, 1)
    assert await node.read("RX_FULL") == 0
    status = await node.irq_status()
    assert status == irq_mask("STARTED", "RX_READY"), f"IRQ_STATUS {status:#x}"
    env.check_clean()


# TX cell
@cocotb.test(**TIMEOUT)
async def test_tx_cell_sends(dut):
    """A broadcast frame from a TX cell, SFD at slot start + TX offset, received by the other node."""
    env = await start_env(dut, seed=17, nodes=2, ppm=[+200, -200])
    sender, receiver = env.nodes
    tmpl = await configure(sender)
    await configure(receiver)
    for node in env.nodes:
        await node.set_hopping([7, 12])
    await sender.set_slotframe(0, 2, [Link(0, tx=True)])
    await receiver.set_slotframe(0, 2, [Link(0, rx=True)])
    body = build_frame(DATA, dsn=0x55, dst_pan=PAN, dst=0xFFFF, src=ADDR[0], payload=bytes(range(40, 60)))
    await sender.write_frame(0, body)
    await sender.write("DESC0_QUEUE", queue_word(len(body), 15))
    start_asn = 0x1000
    start_time = (sender.nt_of_fs(now_fs()) + 5000) & NT_MASK
    for node in env.nodes:
        await node.start_schedule(start_asn, start_time)

    frame = await env.air.wait_frame(tx=0)
    begin = tmpl.slot_start(start_time, start_asn, start_asn)
    expected = tmpl.tx_sfd(begin)
    error = float(sender.ticks_of_fs(frame.sfd_fs) - expected)
    dut._log.info("TX SFD %+.2f ticks from slot start + TX offset", error)
    assert abs(error) <= TX_SFD_TOLERANCE, f"TX SFD {error:+.1f} ticks off"
    assert frame.channel == [7, 12][start_asn % 2] and not frame.cca

    await wait_irq(sender, "TX_DONE", 20_000)
    assert bytes(frame.data) == host_air_bytes(body, len(body)), "frame on air differs from the TX buffer"
    status = await sender.read("DESC0_STATUS")
    assert status & 3 == DONE and status >> 2 & 3 == OK and status >> 4 & 0xF == 0, f"DESC0_STATUS {status:#x}"

    await wait_irq(receiver, "RX_READY", 20_000)
    meta, data = await receiver.read_rx(0)
    assert data == body and meta["asn"] == start_asn and meta["channel"] == frame.channel
    sfd_error = signed48(meta["sfd_time"] - expected)
    dut._log.info("receiver's SFD_TIME %+d ticks from slot start + TX offset", sfd_error)
    assert abs(sfd_error) <= TX_SFD_TOLERANCE
    env.check_clean()
